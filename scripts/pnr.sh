#!/usr/bin/env bash
# Take one unit through the OpenROAD flow from a snapshot of the sources: scripts/pnr.sh UNIT [TARGET]
# PNR_RESUME=1 keeps the run folder and its snapshot, so a stopped run goes on from its last
# finished stage.
set -euo pipefail
unit=$1
target=${2:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr/$unit
[ -f "$root/rtl/$unit.f" ] || grep -q "^LAYOUT_LIST_$unit " "$root/syn/config.mk" ||
  { echo "FAIL pnr: no file list rtl/$unit.f and no LAYOUT_LIST_$unit in syn/config.mk"; exit 1; }

# snapshot, so edits made during the run do not reach it
if [ "${PNR_RESUME:-0}" = 1 ]; then
  [ -d "$work/src/rtl" ] || { echo "FAIL pnr $unit: PNR_RESUME=1 and no snapshot in $work/src"; exit 1; }
  [ -f "$work/flow.log" ] && mv "$work/flow.log" "$work/flow.$(date +%s).log"
else
  rm -rf "$work"
  mkdir -p "$work/src"
  cp -r "$root/rtl" "$root/syn" "$work/src/"
fi

cd "$work"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/src/syn/config.mk" SRC_ROOT="$work/src" \
  UNIT="$unit" NUM_CORES="${PNR_CORES:-$(nproc)}" "$target" >"$work/flow.log" 2>&1 || {
  tail -30 "$work/flow.log"
  echo "FAIL pnr $unit: flow stopped, see $work/flow.log"
  exit 1
}
echo "PASS pnr $unit: $target reached, reports in $work/reports"
