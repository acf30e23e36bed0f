#!/usr/bin/env bash
# Read the final reports of the layout runs into the README table: scripts/pnr_report.sh [UNIT...]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
order=$(sed -n 's/^LAYOUT_UNITS = //p' "$root/syn/config.mk")
units=${*:-$order}
[ -n "$units" ] || { echo "FAIL pnr_report: no units named"; exit 1; }

fail() { echo "FAIL pnr_report $1: $2"; exit 1; }

metric() {  # json file, key
  python3 -c 'import json,sys; v=json.load(open(sys.argv[1])).get(sys.argv[2]); print("" if v is None else v)' "$1" "$2"
}

rows=""
misses=""
for unit in $units; do
  work=$root/build/pnr/$unit
  logs=$work/logs/ihp-sg13g2/dbd_$unit/base
  results=$work/results/ihp-sg13g2/dbd_$unit/base
  reports=$work/reports/ihp-sg13g2/dbd_$unit/base

  # Yosys warnings of the flow's synthesis logs. The flow runs Yosys at -v 3, which keeps the
  # read_slang messages out of those logs, so the run's sources are read again here with the
  # flow's read_slang options, the SRAM macros as boxes, and that log is checked as well.
  flow() { make -s -f "$work/src/syn/config.mk" --eval "print: ; @echo \$($1)" UNIT="$unit" SRC_ROOT="$work/src" print; }
  (cd "$work/src" && yosys -q -l "$work/read_slang.log" -p "read_slang -D SYNTHESIS --keep-hierarchy \
    --compat=vcs --ignore-assertions $(printf -- '--blackboxed-module %s ' $(flow SRAM_MACROS)) \
    --top dbd_$unit $(printf -- '-I%s ' $(flow VERILOG_INCLUDE_DIRS)) $(flow VERILOG_DEFINES) \
    $(printf "%s " "$root"/dv/models/*.sv) $(flow VERILOG_FILES)") >"$work/read_slang.out" 2>&1 ||
    fail "$unit" "read_slang could not read dbd_$unit from the run's sources, see $work/read_slang.log"
  grep -q '^Build succeeded: 0 errors, ' "$work/read_slang.log" ||
    fail "$unit" "no read_slang summary in $work/read_slang.log"
  "$root/scripts/check_warnings.sh" "$root/syn/elab_waivers.txt" "$root/syn/flow_waivers.txt" -- \
    "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log" "$work/read_slang.log" >"$work/warnings.txt" ||
    fail "$unit" "Yosys or read_slang warnings without a waiver, or a missing log, see $work/warnings.txt"

  for file in "$results/6_final.odb" "$results/6_final.spef" "$logs/5_2_route.json" "$logs/6_report.json"; do
    [ -f "$file" ] || fail "$unit" "missing $file"
  done

  # The run must be of this revision: every source and include file that slang reads when it
  # elaborates the unit from the run's own file list, and the flow settings that apply to it.
  deps=$work/source_deps.txt
  log=$work/source_deps.log
  rm -f "$deps"
  # The SRAM macros come to the flow as library cells, so slang must pass over them as unknown
  # modules, and any other unknown name or message fails the check.
  (cd "$work/src" && slang -q -Wnone --ignore-unknown-modules $(printf -- '-I%s ' $(flow VERILOG_INCLUDE_DIRS)) \
    $(flow VERILOG_DEFINES) --top "dbd_$unit" $(flow VERILOG_FILES) --depfile-trim --Mall "$deps") >"$log" 2>&1 ||
    fail "$unit" "slang could not elaborate dbd_$unit from the run's file list, see $log"
  if grep -vxF "$(printf "warning: '%s' not found in any source file\n" $(flow SRAM_MACROS))" "$log" |
    grep -v "^  note: referenced in file "; then
    fail "$unit" "slang reported the lines above on dbd_$unit, see $log"
  fi
  [ -s "$deps" ] || fail "$unit" "slang listed no file for dbd_$unit"
  while read -r file; do
    [[ $file == rtl/* ]] || fail "$unit" "dbd_$unit uses $file, outside the run's rtl/"
    cmp -s "$root/$file" "$work/src/$file" || fail "$unit" "run made from another version of $file"
  done <"$deps"

  # Every variable that either syn/config.mk exports, as the flow sees it for this unit, with the
  # source folder written as @, so a setting that changes for other units only keeps the run.
  # VERILOG_FILES is left out, because the check above compares every file the unit elaborates, and
  # a file added to the unit's list for another sub-unit does not change this one.
  names="$(sed -n 's/^ *export \([A-Z0-9_]*\) .*/\1/p' "$root/syn/config.mk" "$work/src/syn/config.mk" |
    grep -v '^VERILOG_FILES$' | sort -u)"
  settings() {
    make -s -f "$1/syn/config.mk" --eval 'print: ; $(foreach v,$(NAMES),$(info $(v)=$($(v))))@:' \
      NAMES="$names" UNIT="$unit" SRC_ROOT="$1" print | sed "s|$1|@|g"
  }
  cmp -s <(settings "$root") <(settings "$work/src") ||
    fail "$unit" "run made with other flow settings in syn/config.mk"

  # per-corner slack and unrouted nets, in the flow's environment, against this revision's constraints;
  # the report of an earlier check is removed first, so a run that writes none cannot pass with old figures
  check=$reports/6_layout_check.txt
  rm -f "$check"
  make -s -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/src/syn/config.mk" \
    SRC_ROOT="$work/src" UNIT="$unit" RUN_SCRIPT="$root/syn/layout_check.tcl" \
    CHECK_SDC="$root/syn/constraint.sdc" \
    RUN_LOG_NAME_STEM=layout_check run >/dev/null 2>&1 || fail "$unit" "layout_check.tcl stopped"
  [ -s "$check" ] || fail "$unit" "layout_check.tcl wrote no $check"
  declare -A value=()
  for key in slow_setup slow_hold fast_setup fast_hold unrouted_nets; do
    value[$key]=$(awk -v k="$key" '$1 == k { print $2 }' "$check")
    [ -n "${value[$key]}" ] || fail "$unit" "no $key in $check"
    # one number per figure, so a repeated or non-numeric line fails instead of reaching the table
    [[ ${value[$key]} =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "$unit" "$key is '${value[$key]}' in $check"
  done

  drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
  cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell)
  area=$(metric "$logs/6_report.json" finish__design__instance__area__stdcell)
  [[ $drc =~ ^[0-9]+$ ]] || fail "$unit" "no DRC count in 5_2_route.json ('$drc')"
  [[ $cells =~ ^[0-9]+$ ]] && [[ $area =~ ^[0-9.e+-]+$ ]] || fail "$unit" "no cell count or area in 6_report.json"
  # a figure that misses its target is written to the table and fails the run
  for key in slow_setup slow_hold fast_setup fast_hold; do
    if [[ ${value[$key]} == -* ]]; then misses+="$unit: $key slack ${value[$key]} ns"$'\n'; fi
  done
  if [ "$drc" != 0 ]; then misses+="$unit: $drc router DRC errors"$'\n'; fi
  if [ "${value[unrouted_nets]}" != 0 ]; then misses+="$unit: ${value[unrouted_nets]} unrouted nets"$'\n'; fi
  size=$(sed -n "s/^LAYOUT_DEFINES_$unit = //p" "$work/src/syn/config.mk" | sed 's/-D DBD_LAYOUT_//g')
  rows+="| $unit | ${size:-full} | $cells | $(printf '%.3f' "$(echo "$area / 1000000" | bc -l)") | $drc | ${value[unrouted_nets]} | ${value[slow_setup]} | ${value[slow_hold]} | ${value[fast_setup]} | ${value[fast_hold]} |"$'\n'
  unset value
done

# README TABLE
# The rows of the units read replace their earlier rows, and the rows of units not named stay,
# so runs made on another machine keep their figures. Rows follow the order of LAYOUT_UNITS.
readme=$root/README.md
grep -q '^<!-- pnr table begin -->$' "$readme" && grep -q '^<!-- pnr table end -->$' "$readme" ||
  fail README "no pnr table markers"
ROWS="$rows" ORDER="$order" python3 - "$readme" <<'PY'
import os, sys
path = sys.argv[1]
text = open(path).read()
begin, end = "<!-- pnr table begin -->\n", "<!-- pnr table end -->"
head, rest = text.split(begin, 1)
old, tail = rest.split(end, 1)
lines = [line for line in old.splitlines() if line.startswith("|")]
header, rows = lines[:2], {}
for line in lines[2:] + os.environ["ROWS"].splitlines():
    rows[line.split("|")[1].strip()] = line
order = os.environ["ORDER"].split()
names = sorted(rows, key=lambda n: (order.index(n) if n in order else len(order), n))
header = header or ["| Unit | Size | Cells | Std-cell area (mm2) | Router DRC | Unrouted nets | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) |",
                    "|---|---|---|---|---|---|---|---|---|---|"]
open(path, "w").write(head + begin + "\n".join(header + [rows[n] for n in names]) + "\n" + end + tail)
PY
if [ -n "$misses" ]; then
  printf '%s' "$misses" | sed 's/^/FAIL pnr_report /'
  echo "FAIL pnr_report: $(echo $units | wc -w) units written to README.md, figures above miss their targets"
  exit 1
fi
echo "PASS pnr_report: $(echo $units | wc -w) units written to README.md, no DRC error, unrouted net or negative slack"
