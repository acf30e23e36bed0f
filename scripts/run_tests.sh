#!/usr/bin/env bash
# Run every test of dv/tests.txt; a test marked known-failing is reported but does not fail the run.
# JOBS tests run at once (default: one per core); builds of one unit are shared and locked.
# COVERAGE=1 (the default of make test) builds with coverage counters, and make coverage reports the data.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
rm -rf build/results build/coverage
mkdir -p build/results
summary=build/test_summary.txt
jobs=${JOBS:-$(nproc)}
export COVERAGE=${COVERAGE:-0}

run_one() {
  local kind=$1 name=$2 seed=$3
  shift 3
  case $kind in
    unit) scripts/run_unit.sh "$name" "$seed" "$@" ;;
    top) scripts/run_top.sh "$name" ;;
    py) PYTHONPATH=$root/dv/model python3 "$name" ;;
    *) echo "unknown test kind $kind"; return 1 ;;
  esac
}
export -f run_one
export root

# Start order: first the first test of every build (the top level's first), so that no test waits on
# the lock of a build that another test is running while a core could work; then the other top-level
# runs, because they are the longest; then the rest in list order. The summary keeps list order.
start_order() {
  awk '{
    key = $2 == "unit" ? "unit " $3 : $2 == "top" ? "top" : "line " $1
    if (!(key in seen)) {
      seen[key] = 1
      if ($2 == "top") builders = $0 "\n" builders; else builders = builders $0 "\n"
    } else if ($2 == "top") tops = tops $0 "\n"; else rest = rest $0 "\n"
  } END { printf "%s%s%s", builders, tops, rest }'
}
grep -v -E '^\s*(#|$)' dv/tests.txt | nl -ba -w4 -s' ' | start_order | xargs -d '\n' -n 1 -P "$jobs" bash -c '
  set -f
  set -- $1
  index=$1 kind=$2 name=$3 seed=$4
  shift 4
  plusargs=()
  for word in "$@"; do [[ $word == +* ]] && plusargs+=("$word") || break; done
  log=build/results/$index.log
  start=$(date +%s)
  if run_one "$kind" "$name" "$seed" "${plusargs[@]}" >"$log" 2>&1; then result=pass; else result=fail; fi
  echo "$result $(( $(date +%s) - start ))" >build/results/$index.result
' _

status=0
: >"$summary"
while read -r index kind name seed rest; do
  read -r result seconds < <(cat "build/results/$index.result" 2>/dev/null || echo "fail -")
  plusargs=${rest%%known:*}
  rest=${rest#"${rest%%known:*}"}
  if [[ $rest == known:* ]]; then
    [ "$result" = pass ] && result="pass (listed as known issue)" || result="fail (known issue: ${rest#known: })"
  elif [ "$result" != pass ]; then
    status=1
    tail -15 "build/results/$index.log"
  fi
  printf '%-5s %-28s %-16s %-22s %5s s  %s\n' "$kind" "$name" "$seed" "${plusargs% }" "$seconds" "$result" | tee -a "$summary"
done < <(grep -v -E '^\s*(#|$)' dv/tests.txt | nl -ba -w4 -s' ')

# WARNINGS
# Every Verilator build of this run and every test log, which carries the warnings of its
# simulation and model runs. None is waived, and dv/dbd_sim.vlt holds the build settings that avoid them.
logs=(build/results/*.log)
for build in $(grep -v -E '^\s*(#|$)' dv/tests.txt | awk '$1 == "unit" { print $2 } $1 == "top" { print "top" }' | sort -u); do
  if [ "$COVERAGE" = 1 ]; then logs+=("build/$build/obj_cov/build.log"); else logs+=("build/$build/build.log"); fi
done
scripts/check_warnings.sh -- "${logs[@]}" || { echo "FAIL test: warnings"; status=1; }

# The coverage report reuses this run's data only while the sources are unchanged.
if [ "$COVERAGE" = 1 ]; then
  mkdir -p build/coverage
  scripts/coverage.sh --digest >build/coverage/digest.txt
fi
exit $status
