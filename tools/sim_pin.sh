#!/usr/bin/env bash
# Poppy keeps two threads busy even with --threads 1, and they spend less
# processor time on one core than spread over cores that other runs share.
# Runs side by side therefore take a core each here: the first core that
# this process may use and no other run holds. The lock is held until the
# run ends, and a run that finds every core taken runs unpinned.
set -u

locks=${TMPDIR:-/tmp}/lam-sim-cores-$(id -u)
mkdir -p "$locks" 2>/dev/null

# CORES ALLOWED
allowed=$(taskset -pc $$ 2>/dev/null | sed 's/.*: //')
cores=()
for range in ${allowed//,/ }; do
  first=${range%-*}
  last=${range#*-}
  for ((core = first; core <= last; core++)); do cores+=("$core"); done
done

# FIRST FREE CORE
for core in "${cores[@]}"; do
  # The braces keep the redirection of stderr to the open alone, as an
  # exec without a command would keep it for the simulator too.
  { exec {lock}>>"$locks/core$core"; } 2>/dev/null || continue
  if flock -n "$lock"; then
    exec taskset -c "$core" "$@"
  fi
  exec {lock}>&-
done

exec "$@"
