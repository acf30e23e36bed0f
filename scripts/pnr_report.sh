#!/usr/bin/env bash
# Read the final reports of the layout runs into the README table: scripts/pnr_report.sh [UNIT...]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
units=${*:-$(sed -n 's/^LAYOUT_UNITS = //p' "$root/syn/config.mk")}
[ -n "$units" ] || { echo "FAIL pnr_report: no units named"; exit 1; }

fail() { echo "FAIL pnr_report $1: $2"; exit 1; }

metric() {  # json file, key
  python3 -c 'import json,sys; v=json.load(open(sys.argv[1])).get(sys.argv[2]); print("" if v is None else v)' "$1" "$2"
}

rows=""
for unit in $units; do
  work=$root/build/pnr/$unit
  logs=$work/logs/ihp-sg13g2/dbd_$unit/base
  results=$work/results/ihp-sg13g2/dbd_$unit/base
  reports=$work/reports/ihp-sg13g2/dbd_$unit/base
  for file in "$results/6_final.odb" "$results/6_final.spef" "$logs/5_2_route.json" "$logs/6_report.json"; do
    [ -f "$file" ] || fail "$unit" "missing $file"
  done

  # per-corner slack and unrouted nets, in the flow's environment
  make -s -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/src/syn/config.mk" \
    SRC_ROOT="$work/src" UNIT="$unit" RUN_SCRIPT="$root/syn/layout_check.tcl" \
    RUN_LOG_NAME_STEM=layout_check run >/dev/null 2>&1 || fail "$unit" "layout_check.tcl stopped"
  check=$reports/6_layout_check.txt
  declare -A value=()
  for key in slow_setup slow_hold fast_setup fast_hold unrouted_nets; do
    value[$key]=$(awk -v k="$key" '$1 == k { print $2 }' "$check")
    [ -n "${value[$key]}" ] || fail "$unit" "no $key in $check"
  done

  drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
  cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell)
  area=$(metric "$logs/6_report.json" finish__design__instance__area__stdcell)
  [ -n "$drc" ] || fail "$unit" "no DRC count in 5_2_route.json"
  [ -n "$cells" ] && [ -n "$area" ] || fail "$unit" "no cell count or area in 6_report.json"
  size=$(sed -n "s/^LAYOUT_DEFINES_$unit = //p" "$work/src/syn/config.mk" | sed 's/-D DBD_LAYOUT_//g')
  rows+="| $unit | ${size:-full} | $cells | $(printf '%.3f' "$(echo "$area / 1000000" | bc -l)") | $drc | ${value[unrouted_nets]} | ${value[slow_setup]} | ${value[slow_hold]} | ${value[fast_setup]} | ${value[fast_hold]} |"$'\n'
  unset value
done

# README TABLE
# The rows replace everything between the two marker lines.
readme=$root/README.md
grep -q '^<!-- pnr table begin -->$' "$readme" && grep -q '^<!-- pnr table end -->$' "$readme" ||
  fail README "no pnr table markers"
table="| Unit | Size | Cells | Std-cell area (mm2) | Router DRC | Unrouted nets | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) |"$'\n'
table+="|---|---|---|---|---|---|---|---|---|---|"$'\n'"$rows"
TABLE="$table" python3 - "$readme" <<'PY'
import os, re, sys
path = sys.argv[1]
text = open(path).read()
begin, end = "<!-- pnr table begin -->\n", "<!-- pnr table end -->"
head, rest = text.split(begin, 1)
_, tail = rest.split(end, 1)
open(path, "w").write(head + begin + os.environ["TABLE"] + end + tail)
PY
echo "PASS pnr_report: $(echo $units | wc -w) units written to README.md"
