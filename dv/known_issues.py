#!/usr/bin/env python3
import re
import sys


class EntryError(Exception):
    pass


def read(path):
    entries = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            key, bar, reason = text.partition("|")
            words = key.split(None, 3)
            if not bar or not reason.strip() or len(words) < 4 or not words[2].isdigit():
                raise EntryError(f"{path}:{number}: an entry needs a run, a build, a seed, a message and | before its reason")
            run, build, seed, message = words
            message = message.strip()
            try:
                pattern = re.compile(message)
            except re.error as error:
                raise EntryError(f"{path}:{number}: bad message pattern: {error}")
            entries.append({"run": run, "build": build, "seed": int(seed), "pattern": pattern})
    return entries


# "known" when an entry names the run, build and seed and its message is in
# the log, "listed" when an entry names them but no message matches, and
# None otherwise. A missing log matches no message.
def match(entries, run, build, seed, log):
    named = [entry for entry in entries if (entry["run"], entry["build"], entry["seed"]) == (run, build, int(seed))]
    if not named:
        return None
    try:
        with open(log, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        lines = []
    for entry in named:
        if any(entry["pattern"].search(line) for line in lines):
            return "known"
    return "listed"


# With the file alone the entries are only checked. With a run, build, seed
# and log it prints known, listed or none.
def main(args):
    if len(args) not in (1, 5) or (len(args) == 5 and not args[3].isdigit()):
        print("usage: known_issues.py FILE [RUN BUILD SEED LOG]", file=sys.stderr)
        return 2
    try:
        entries = read(args[0])
    except (OSError, EntryError) as error:
        print(f"known issues: {error}", file=sys.stderr)
        return 2
    if len(args) == 5:
        print(match(entries, *args[1:]) or "none")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
