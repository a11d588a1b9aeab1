#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
self=$root/dv/mutants/run.sh
table=dv/mutants/mutants.tsv
proofs=dv/mutants/proofs
out=build/mutants
jobs=${MUTANT_JOBS:-$(nproc 2>/dev/null || echo 2)}
limit=${MUTANT_TIMEOUT:-900}
proof_limit=${MUTANT_PROOF_TIMEOUT:-1800}
seed=${SEED:-1}
max_waivers=2

# A caller's make settings must not leak into the runs in the copies.
unset MAKEFLAGS MFLAGS MAKELEVEL

# TABLE ACCESS
row_of() { awk -F'\t' -v id="$1" '$1 == id' "$table"; }
field() { cut -f"$2" <<<"$1"; }

copy_tree() {
  mkdir -p "$1"
  rsync -a --delete --exclude /build/ --exclude /.git "$root/" "$1/"
}

# ONE TEST IN ONE TREE
# Prints pass, fail, timeout or no-build, then the seconds taken. A run
# whose testbench printed none of its own lines did not build. A run cut off
# by the wall clock is a timeout and never a kill.
run_test() {
  local dir=$1 test=$2 begin rc log started
  begin=$(date +%s)
  if [ "$test" = alu-test ]; then
    local files=""
    grep -q 'dv/alu/alu.mk' "$dir/Makefile" || files="-f Makefile -f dv/alu/alu.mk"
    # shellcheck disable=SC2086
    timeout "$limit" make -C "$dir" --no-print-directory $files alu-test ALU_BUILDS=default \
      ALU_SEED="$seed" >"$dir/alu-test.out" 2>&1
    rc=$?
    log=$dir/build/alu/default/sim.log
    started=no
    grep -qE '^alu: |watchdog: no end' "$log" 2>/dev/null && started=yes
    if [ $rc -eq 124 ]; then
      echo timeout
    elif [ $started = no ]; then
      echo no-build
    elif [ $rc -eq 0 ]; then
      echo pass
    else
      echo fail
    fi
  else
    rm -f "$dir/build/dv/default/$test.result"
    timeout "$limit" make -C "$dir" --no-print-directory "build/dv/default/$test.result" BUILD=default \
      SEED="$seed" DV_TIMEOUT=$((limit + 60)) >"$dir/$test.out" 2>&1
    rc=$?
    log=$dir/build/dv/default/$test.log
    started=no
    grep -q "^test $test, seed" "$log" 2>/dev/null && started=yes
    if [ $rc -eq 124 ]; then
      echo timeout
    elif [ $started = no ]; then
      echo no-build
    elif [ "$(cut -d' ' -f1 "$dir/build/dv/default/$test.result" 2>/dev/null)" = PASS ]; then
      echo pass
    else
      echo fail
    fi
  fi
  echo $(($(date +%s) - begin))
}

# ONE PROOF IN ONE TREE
# Prints proved, unproved or timeout, then the seconds taken. A proof reads
# the unmutated design from gold/ and the mutated copy from gate/. A Yosys
# script passes if it leaves no equivalence unproven, and a SymbiYosys file
# if every one of its tasks passes.
run_proof() {
  local dir=$1 name=$2 begin rc tasks passed work=$1/proof
  begin=$(date +%s)
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$root/$out/base/rtl" "$work/gold"
  ln -s "$dir/rtl" "$work/gate"
  ln -s "$root/$proofs" "$work/proofs"
  if [ -f "$proofs/$name.sby" ]; then
    tasks=$(sby --dumptasks "$proofs/$name.sby" | wc -l)
    # Two processes at a time, since the runner already runs one row per core.
    (cd "$work" && timeout "$proof_limit" sby -f -j 2 --prefix run "proofs/$name.sby") >"$work/proof.log" 2>&1
    rc=$?
    passed=$(grep -c 'DONE (PASS, rc=0)' "$work/proof.log")
    if [ "$tasks" -eq 0 ] || [ "$passed" -ne "$tasks" ]; then
      [ "$rc" -ne 0 ] || rc=1
    fi
  else
    (cd "$work" && timeout "$proof_limit" yosys -q -l proof.log -s "proofs/$name.ys") >"$work/yosys.out" 2>&1
    rc=$?
    if ! grep -qE 'Of those cells [1-9][0-9]* are proven and 0 are unproven' "$work/proof.log"; then
      [ "$rc" -ne 0 ] || rc=1
    fi
  fi
  if [ "$rc" -eq 124 ]; then
    echo timeout
  elif [ "$rc" -eq 0 ]; then
    echo proved
  else
    echo unproved
  fi
  echo $(($(date +%s) - begin))
}

# ONE MUTANT
# The line is looked for at its recorded number first, then as the only
# line of the file with exactly that text. A text found on several lines
# away from the recorded number needs the table updated.
run_mutant() {
  local id=$1 row file line old new test dir at matches outcome seconds moved=""
  row=$(row_of "$id")
  file=$(field "$row" 2)
  line=$(field "$row" 3)
  old=$(field "$row" 6)
  new=$(field "$row" 7)
  test=$(field "$row" 8)
  dir=$out/$id
  rm -rf "$dir"
  copy_tree "$dir"

  if [ "$(sed -n "${line}p" "$dir/$file" 2>/dev/null)" = "$old" ]; then
    at=$line
  else
    mapfile -t matches < <(grep -nxF -- "$old" "$dir/$file" 2>/dev/null | cut -d: -f1)
    if [ ${#matches[@]} -ne 1 ]; then
      echo "gone 0 ${#matches[@]} lines match away from line $line" >"$out/$id.status"
      return
    fi
    at=${matches[0]}
    moved=" moved to line $at"
  fi

  NEW_TEXT=$new awk -v at="$at" 'NR == at { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
  if [ "$(sed -n "${at}p" "$dir/$file")" != "$new" ]; then
    echo "no-build 0 the new text could not be placed" >"$out/$id.status"
    return
  fi

  if [[ $test == proof:* ]]; then
    { read -r outcome; read -r seconds; } < <(run_proof "$root/$dir" "${test#proof:}")
  else
    { read -r outcome; read -r seconds; } < <(run_test "$dir" "$test")
  fi
  case $outcome in
    pass) outcome=survived ;;
    fail) outcome=killed ;;
  esac
  echo "$outcome $seconds$moved" >"$out/$id.status"
}

# A caller that has just run the test suite on the default build of this
# same tree names its result folder in MUTANT_BASE_RESULTS. A test that
# passed there at this seed is not run again unmutated.
run_base() {
  local test=$1 outcome seconds given=${MUTANT_BASE_RESULTS:-}
  if [ -n "$given" ] && [ "$test" != alu-test ] \
     && [ "$(cut -d' ' -f1 "$given/$test.result" 2>/dev/null)" = PASS ] \
     && grep -q "^test $test, seed $seed," "$given/$test.log" 2>/dev/null \
     && grep -q "^PASS $test\$" "$given/$test.log"; then
    echo "pass 0 given" >"$out/base/$test.status"
    return
  fi
  { read -r outcome; read -r seconds; } < <(run_test "$out/base" "$test")
  echo "$outcome $seconds" >"$out/base/$test.status"
}

case ${1:-} in
  --one) run_mutant "$2"; exit 0 ;;
  --base) run_base "$2"; exit 0 ;;
esac

# SELECTION
[ -f "$table" ] || { echo "mutants: $table is missing" >&2; exit 1; }
command -v rsync >/dev/null || { echo "mutants: rsync not found" >&2; exit 1; }
for tool in yosys sby bitwuzla; do
  command -v $tool >/dev/null || { echo "mutants: $tool not found, so no proof can run" >&2; exit 1; }
done
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' "$table")
fi
[ ${#ids[@]} -gt 0 ] || { echo "mutants: no rows in $table" >&2; exit 1; }
for id in "${ids[@]}"; do
  row=$(row_of "$id")
  [ -n "$row" ] || { echo "mutants: no row $id in $table" >&2; exit 1; }
  [ "$(awk -F'\t' '{ print NF }' <<<"$row")" -eq 9 ] || { echo "mutants: row $id has not 9 fields" >&2; exit 1; }
  test=$(field "$row" 8)
  [ "$test" != - ] || { echo "mutants: row $id names no test" >&2; exit 1; }
  if [[ $test == proof:* ]] && [ ! -f "$proofs/${test#proof:}.ys" ] && [ ! -f "$proofs/${test#proof:}.sby" ]; then
    echo "mutants: row $id names $test, but $proofs has no script of that name" >&2
    exit 1
  fi
done
waivers=$(awk -F'\t' '$1 ~ /^M/ && $9 ~ /^waived:/' "$table" | wc -l)
if [ "$waivers" -gt $max_waivers ]; then
  echo "mutants: $waivers rows are waived, at most $max_waivers may be" >&2
  exit 1
fi

# RUNS
# The tests also run on an unmutated copy, so that a kill is only counted
# against a test that passes without the mutant.
start=$(date +%s)
rm -rf "$out"
copy_tree "$out/base"
mapfile -t tests < <(for id in "${ids[@]}"; do field "$(row_of "$id")" 8; done | grep -v '^proof:' | sort -u)
{
  for test in "${tests[@]}"; do echo "--base $test"; done
  for id in "${ids[@]}"; do echo "--one $id"; done
} | xargs -P "$jobs" -L 1 "$self"

# RESULTS
# A row passes if its test kills the mutant, its proof shows the copy equal
# to the design, or its note waives it. Every other outcome fails the run.
declare -A total=([killed]=0 [equivalent]=0 [waived]=0 [survived]=0 [failed]=0)
failed=0
for id in "${ids[@]}"; do
  row=$(row_of "$id")
  file=$(field "$row" 2)
  line=$(field "$row" 3)
  test=$(field "$row" 8)
  note=$(field "$row" 9)
  read -r outcome seconds detail <"$out/$id.status" 2>/dev/null || outcome=missing
  if [[ $outcome =~ ^(unproved|timeout)$ ]] && [[ $test == proof:* ]]; then
    detail="log $out/$id/proof/proof.log"
  fi
  if [[ $test != proof:* ]] && [[ $outcome =~ ^(killed|survived)$ ]]; then
    base=$(cut -d' ' -f1 "$out/base/$test.status" 2>/dev/null || echo missing)
    if [ "$base" != pass ]; then
      detail="$test gives $base without the mutant"
      outcome=untested
    fi
  fi
  case $outcome:$note in
    killed:equivalent:*) verdict=failed detail="killed, but noted as equivalent" ;;
    killed:*) verdict=killed ;;
    proved:equivalent:*) verdict=equivalent ;;
    proved:*) verdict=failed detail="proved, but not noted as equivalent" ;;
    survived:waived:*) verdict=waived ;;
    survived:*) verdict=survived ;;
    *) verdict=failed detail="$outcome${detail:+, $detail}" ;;
  esac
  [[ $verdict =~ ^(killed|equivalent|waived)$ ]] || failed=1
  total[$verdict]=$((total[$verdict] + 1))
  printf '%s %-10s %-22s %s:%s %ss%s\n' "$id" "$verdict" "$test" "$file" "$line" "${seconds:-0}" \
    "${detail:+, $detail}"
done

given=$(cat "$out"/base/*.status 2>/dev/null | grep -c ' given$')
echo "mutants: ${#ids[@]} mutants and ${#tests[@]} unmutated tests in $(($(date +%s) - start)) s on $jobs jobs"
if [ "$given" -gt 0 ]; then
  echo "mutants: $given unmutated results taken from the passing runs in $MUTANT_BASE_RESULTS at seed $seed"
fi
echo "mutants: ${total[killed]} killed, ${total[equivalent]} equivalent (proved), ${total[waived]} waived," \
  "${total[survived]} survived, ${total[failed]} failed to run"
exit $failed
