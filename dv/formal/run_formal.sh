#!/usr/bin/env bash
# Run every SymbiYosys task of dv/formal, two at a time, and fail unless each one passes.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/formal
jobs=${FORMAL_JOBS:-2}
mkdir -p "$out"
cd "$root"
export TMPDIR=/tmp

# TASK LIST
# Every file names its tasks; a file without a task list would otherwise run nothing and pass.
tasks=()
for sby in dv/formal/*.sby; do
  [ -f "$sby" ] || continue
  name=$(basename "$sby" .sby)
  count=0
  for task in $(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -v '^\[' | grep -v '^$'); do
    tasks+=("$sby $name $task")
    count=$((count + 1))
  done
  if [ $count = 0 ]; then
    echo "FAIL formal: $sby names no task"
    exit 1
  fi
done
if [ ${#tasks[@]} = 0 ]; then
  echo "FAIL formal: no SymbiYosys task in dv/formal"
  exit 1
fi

# RUN ORDER
# The longest tasks start first, so that none starts last and runs alone: in one run on two cores
# sby gave 247 process seconds for dbd_sch_order order, 150 for dbd_out reach, 108 for dbd_sch pages
# and under 70 for each other task. The others follow in file order; the summary keeps file order.
first=("dbd_sch_order order" "dbd_out reach" "dbd_sch pages")
order=()
for name in "${first[@]}"; do
  for entry in "${tasks[@]}"; do
    [ "${entry#* }" = "$name" ] && order+=("$entry")
  done
done
is_first() {
  local name
  for name in "${first[@]}"; do [ "$1" = "$name" ] && return 0; done
  return 1
}
for entry in "${tasks[@]}"; do
  is_first "${entry#* }" || order+=("$entry")
done

# RUN
start=$(date +%s)
# sby returns 0 only when a task ends as its file expects, which for a reach task is a failed
# check that shows the trace.
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -L 1 bash -c \
  'sby -f "$0" -d "build/formal/$1_$2" "$2" >"build/formal/$1_$2.log" 2>&1; echo $? >"build/formal/$1_$2.rc"'
elapsed=$(( $(date +%s) - start ))

# SUMMARY
failed=0
{
  for entry in "${tasks[@]}"; do
    set -- $entry
    status=$(cat "build/formal/$2_$3/status" 2>/dev/null | cut -d" " -f1)
    rc=$(cat "build/formal/$2_$3.rc" 2>/dev/null)
    [ -n "$status" ] || status=ERROR
    if [ "$rc" = 0 ]; then
      [ "$status" = PASS ] || status="PASS ($status as expected)"
    else
      status="FAIL ($status)"
      failed=1
    fi
    printf '%-28s %s\n' "$2 $3" "$status"
  done
  printf 'elapsed %d s on %d jobs\n' "$elapsed" "$jobs"
} | tee "$out/summary.txt"
grep -q -v '^[^ ]* [^ ]* *PASS\|^elapsed' "$out/summary.txt" && failed=1

# WARNINGS
# sby logs and the yosys logs of every task, against the waivers of dv/formal/waivers.txt
logs=()
for entry in "${tasks[@]}"; do
  set -- $entry
  logs+=("build/formal/$2_$3.log" build/formal/"$2_$3"/model/*.log)
done
scripts/check_warnings.sh dv/formal/waivers.txt -- "${logs[@]}" || { echo "FAIL formal: warnings"; failed=1; }
exit $failed
