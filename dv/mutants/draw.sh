#!/usr/bin/env bash
# Draw mutant lines from the unit RTL and append rows to the mutant table.
#
# Usage: dv/mutants/draw.sh COUNT SEED FILE...
# Half of the rows come from control lines and half from data lines. Each row
# takes the first operator of the fixed list below that applies to its line.
# The covering test is left as "-" for the engineer to fill in before any run.
set -euo pipefail

count=$1
seed=$2
shift 2
table=dv/mutants/mutants.tsv

# OPERATORS: name, pattern, replacement (sed -E), separated by tabs
operators=(
  $'eq-to-ne\t==\t!='
  $'ne-to-eq\t!=\t=='
  $'and-to-or\t&&\t||'
  $'or-to-and\t\\|\\|\t\\&\\&'
  $'inc-to-dec\t \\+ 1\t - 1'
  $'dec-to-inc\t - 1\t + 1'
  $'lt-to-le\t < \t <= '
  $'ge-to-gt\t >= \t > '
  $'one-to-zero\t1\'b1\t1\'b0'
  $'zero-to-one\t1\'b0\t1\'b1'
  $'drop-not\t= !\t= '
  $'drop-invert\t= ~\t= '
  $'band-to-bor\t & \t | '
  $'bor-to-band\t \\| \t \\& '
  $'xor-to-and\t \\^ \t \\& '
)

control_re='valid|ready|state|_en\b|enable|grant|free|full|empty|hold|stall|owner|lock|busy|pending|credit|pointer|count|head|tail|if \(|case'

candidates() {
  local file n text
  for file in "$@"; do
    n=0
    while IFS= read -r text; do
      n=$((n + 1))
      case "$text" in
        *//*|*assert*|*import*|*parameter*|*localparam*|*input*|*output*|*genvar*|*": gen_"*) continue ;;
      esac
      for op in "${operators[@]}"; do
        IFS=$'\t' read -r name pat rep <<<"$op"
        if printf '%s\n' "$text" | grep -Eq -- "$pat"; then
          new=$(printf '%s\n' "$text" | sed -E "0,/$pat/s//$rep/")
          if printf '%s\n' "$text" | grep -Eq -- "$control_re"; then kind=control; else kind=data; fi
          printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$file" "$n" "$kind" "$name" "$text" "$new"
          break
        fi
      done
    done <"$file"
  done
}

random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

all=$(candidates "$@")
half=$((count / 2))
# A draw of one row takes no control row, and shuf -n 0 would end the pipe
# early and stop the script under pipefail.
pick() { [ "$2" -gt 0 ] || return 0; grep -P "^[^\t]*\t[^\t]*\t$1\t" <<<"$all" | shuf -n "$2" --random-source=<(random_source); }

[ -f "$table" ] || printf '%s\n' \
  '# Deliberate test bugs. Each row is applied to a copy of the tree by run.sh, never to the design.' \
  $'id\tunit_file\tline\tclass\toperator\told\tnew\ttest\tnote' >"$table"
# Rows that did not build leave the table, so new rows are numbered past the
# highest id rather than the row count.
next=$(($(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > top) top = n } END { print top + 0 }' "$table") + 1))
{ pick control "$half"; pick data "$((count - half))"; } | while IFS=$'\t' read -r file line kind name old new; do
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t-\t-\n' "$next" "$file" "$line" "$kind" "$name" "$old" "$new"
  next=$((next + 1))
done >>"$table"
