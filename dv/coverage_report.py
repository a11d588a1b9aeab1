#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

import known_issues

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Verilator marks each arm of an if, else or case as a line point with one of
# these comments, and a ternary arm as a branch point.
ARM_COMMENTS = {"if", "else", "elsif", "case"}

POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")

# The cover files whose groups are built only in a build with the option.
OPTION_FILES = {"tb/lam_cov_pair.sv": "LAM_PAIR"}

GROUP = re.compile(r"^\s*covergroup\s+(\w+)")
OPTION = re.compile(r"^\s*localparam\s+bit\s+(\w+)\s*=\s*1'b([01])\s*;")


class ReportError(Exception):
    pass


# Returns the problems, the runs that passed and notes on listed runs. A
# failed run that matches an entry of the known-issue list, as
# coverage/<test> with its build, seed and message, is left out of the counts.
def read_results(result_files, known, seed):
    failed = []
    passed = []
    notes = []
    for path in result_files:
        build = os.path.basename(os.path.dirname(path))
        test = os.path.basename(path)[: -len(".result")]
        run = f"{build}/{test}"
        listed = known_issues.match(known, f"coverage/{test}", build, seed, path[: -len(".result")] + ".log")
        try:
            with open(path) as handle:
                words = handle.read().split()
        except OSError:
            failed.append(f"{run}: no result (the build or the run did not finish)")
            continue
        if not words or words[0] not in ("PASS", "FAIL"):
            failed.append(f"{run}: unreadable result file {path}")
        elif words[0] == "PASS":
            passed.append(path)
            if listed:
                notes.append(f"{run}: listed as a known issue, now passes")
        elif listed == "known":
            notes.append(f"{run}: failed, a known issue, left out of the counts")
        else:
            failed.append(f"{run}: failed, see {path[: -len('.result')]}.log")
    return failed, passed, notes


def merge(tool, out, result_files):
    data_files = [path[: -len(".result")] + ".dat" for path in result_files]
    missing = [path for path in data_files if not os.path.isfile(path)]
    if missing:
        raise ReportError("no coverage data from " + ", ".join(missing))
    merged = os.path.join(out, "merged.dat")
    steps = [
        [tool, "--write", merged] + data_files,
        [tool, "--annotate", os.path.join(out, "annotated"), "--annotate-min", "1", merged],
        [tool, "--write-info", os.path.join(out, "coverage.info"), merged],
    ]
    for command in steps:
        done = subprocess.run(command, capture_output=True, text=True)
        if done.returncode != 0:
            raise ReportError(f"{' '.join(command[:2])} failed: {done.stderr.strip()}")
    return merged


def parse_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {text[:80]}")
            keys = {}
            for field in match["keys"].split("\x01")[1:]:
                name, _, value = field.partition("\x02")
                keys[name] = value
            for needed in ("t", "f", "l"):
                if needed not in keys:
                    raise ReportError(f"{path}:{number}: point without '{needed}': {text[:80]}")
            keys["count"] = int(match["count"])
            keys["f"] = os.path.normpath(keys["f"])
            points.append(keys)
    if not points:
        raise ReportError(f"{path} holds no coverage points")
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            file_name, _, span = where.partition(":")
            if not reason.strip() or not span:
                raise ReportError(f"{path}:{number}: each exclusion needs FILE:LINE[-LINE] and a reason")
            first, _, last = span.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise ReportError(f"{path}:{number}: bad line range {span}")
            exclusions.append(
                {"file": file_name, "first": int(first), "last": int(last or first), "used": False, "text": where}
            )
    return exclusions


def lines_of(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def rtl_points(points, exclusions):
    kept = []
    for point in points:
        name = point["f"]
        if not name.startswith("rtl/") or name.startswith("rtl/chk/"):
            continue
        if point["t"] not in ("line", "branch"):
            continue
        line = int(point["l"])
        hit = [e for e in exclusions if e["file"] == name and e["first"] <= line <= e["last"]]
        for exclusion in hit:
            exclusion["used"] = True
        if not hit:
            kept.append(point)
    return kept


def measure(points):
    line_hits = defaultdict(int)
    arm_hits = defaultdict(int)
    for point in points:
        for line in lines_of(point):
            line_hits[(point["f"], line)] = max(line_hits[(point["f"], line)], point["count"])
        is_arm = point["t"] == "branch" or point.get("o") in ARM_COMMENTS
        if is_arm:
            # One source arm, summed over the builds and parameter sets that elaborate it.
            key = (point["f"], point["l"], point.get("n", ""), point.get("o", ""))
            arm_hits[key] += point["count"]
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        per_file[name][1] += 1
        per_file[name][0] += count > 0
    for (name, *_), count in arm_hits.items():
        per_file[name][3] += 1
        per_file[name][2] += count > 0
    return per_file, line_hits, arm_hits


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cover_groups(points):
    bins = defaultdict(list)
    for point in points:
        if point["t"] != "covergroup":
            continue
        group, _, rest = point.get("h", "").partition(".")
        item, _, name = rest.partition(".")
        bins[(group, item)].append((name, point["count"]))
    return bins


# The cover groups declared by the files of the cover-point list, each with
# the option it needs or None.
def declared_groups(points_list):
    groups = {}
    base = os.path.dirname(points_list)
    with open(points_list) as handle:
        names = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    for name in names:
        found = False
        with open(os.path.join(base, name)) as handle:
            for text in handle:
                match = GROUP.match(text)
                if match:
                    groups[match[1]] = OPTION_FILES.get(name)
                    found = True
        if not found:
            raise ReportError(f"{points_list}: {name} declares no cover group")
    return groups


# The bit options of a build, from the configuration package its file list
# names first.
def build_options(build):
    list_file = os.path.join("rtl", "build", f"{build}.f")
    with open(list_file) as handle:
        first = handle.readline().strip()
    options = {}
    with open(os.path.normpath(os.path.join(os.path.dirname(list_file), first))) as handle:
        for text in handle:
            match = OPTION.match(text)
            if match:
                options[match[1]] = match[2] == "1"
    if not options:
        raise ReportError(f"{list_file}: no build options found in {first}")
    return options


# Every group must be recorded that some measured build builds, and no other.
def check_groups(declared, recorded, builds):
    options = [build_options(build) for build in builds]
    problems = []
    notes = []
    for group, option in sorted(declared.items()):
        if option is not None and any(option not in found for found in options):
            raise ReportError(f"a measured build does not set {option}")
        built = option is None or any(found[option] for found in options)
        if built and group not in recorded:
            problems.append(f"cover group {group} recorded no bins")
        if not built and group in recorded:
            problems.append(f"cover group {group} recorded bins in a build without {option}")
        if not built:
            notes.append(f"{group} not built, no measured build has {option}")
    for group in sorted(recorded - set(declared)):
        problems.append(f"cover group {group} is not declared in the cover-point list")
    return problems, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--merge", default="verilator_coverage")
    parser.add_argument("--seconds", type=int, default=0)
    parser.add_argument("--known", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    report = []
    problems = []
    notes = []
    try:
        problems, passed, notes = read_results(args.results, known_issues.read(args.known), args.seed)
        exclusions = read_exclusions(args.exclusions)
        if problems:
            raise ReportError("runs did not pass, so the counts are incomplete")
        points = parse_points(merge(args.merge, args.out, passed))
        per_file, line_hits, arm_hits = measure(rtl_points(points, exclusions))
        groups = cover_groups(points)
        group_problems, group_notes = check_groups(
            declared_groups(args.points), {group for group, _ in groups}, args.builds.split()
        )
    except (OSError, ReportError, ValueError, known_issues.EntryError) as error:
        for problem in problems:
            print(f"coverage: {problem}", file=sys.stderr)
        print(f"coverage: {error}", file=sys.stderr)
        print(f"coverage: FAIL after {args.seconds} s")
        return 1

    # RTL LINES AND BRANCHES
    report.append(f"{'file':44} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name in sorted(per_file):
        line_hit, line_all, arm_hit, arm_all = per_file[name]
        totals = [a + b for a, b in zip(totals, per_file[name])]
        report.append(
            f"{name:44} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}"
            f" {arm_hit:5}/{arm_all:<5} {percent(arm_hit, arm_all):5.1f}"
        )
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(
        f"{'total':44} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f} {totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}"
    )

    # UNHIT
    report.append("")
    report.append("Lines never run:")
    for name, line in sorted(key for key, count in line_hits.items() if count == 0):
        report.append(f"  {name}:{line}")
    report.append("Branch arms never taken:")
    for name, line, column, comment in sorted(
        (key for key, count in arm_hits.items() if count == 0), key=lambda key: (key[0], int(key[1]), key[2])
    ):
        report.append(f"  {name}:{line}:{column} {comment}")

    # COVER POINTS
    report.append("")
    report.append("Cover points (bins hit of bins):")
    bins_hit = bins_all = 0
    missed = []
    for (group, item), entries in sorted(groups.items()):
        hit = sum(1 for _, count in entries if count > 0)
        bins_hit += hit
        bins_all += len(entries)
        report.append(f"  {group}.{item:32} {hit:4}/{len(entries)}")
        missed += [f"{group}.{item}.{name}" for name, count in entries if count == 0]
    for name in missed:
        report.append(f"  missed: {name}")
    for note in group_notes:
        report.append(f"  {note}")

    # An exclusion of a file that no measured build elaborates is noted, and
    # one that misses the points of an elaborated file fails.
    measured_files = {point["f"] for point in points}
    unused = [
        e["text"]
        for e in exclusions
        if not e["used"] and (e["file"] in measured_files or not os.path.isfile(e["file"]))
    ]
    group_notes += [
        f"exclusion {e['text']} not applied, no measured build has the file"
        for e in exclusions
        if e["file"] not in measured_files and os.path.isfile(e["file"])
    ]
    failures = []
    if line_percent < LINE_TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_TARGET:.0f}%")
    if not groups:
        failures.append("no cover points were recorded")
    if missed:
        failures.append(f"{len(missed)} cover-point bins were never hit")
    failures += group_problems
    if unused:
        failures.append("exclusions match no coverage point: " + ", ".join(unused))

    report += [f"  {note}" for note in group_notes if note.startswith("exclusion ")]
    summary = [
        f"line coverage {line_percent:.1f}% ({totals[0]} of {totals[1]})",
        f"branch coverage {branch_percent:.1f}% ({totals[2]} of {totals[3]})",
        f"exclusions {len(exclusions)}",
        f"cover-point bins {bins_hit} of {bins_all}",
        f"runs {len(args.results)}, {len(args.results) - len(passed)} of them known issues, wall time {args.seconds} s",
    ]
    report = summary + [""] + report
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    for text in summary:
        print(f"coverage: {text}")
    for note in notes + group_notes:
        print(f"coverage: {note}")
    for failure in failures:
        print(f"coverage: {failure}", file=sys.stderr)
    print(f"coverage: report in {args.out}/summary.txt, annotated sources in {args.out}/annotated")
    print(f"coverage: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
