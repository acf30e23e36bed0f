#!/usr/bin/env bash
# Run one scenario with the bus monitor on and compare every bus with the model: dv/top/run_buses.sh SCENARIO
set -euo pipefail
scenario=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/top
out=$build/buses_$scenario
# files of an earlier run would stand in for any that this run fails to write
rm -rf "$out/stages" "$out/rtl"
mkdir -p "$out/stages" "$out/rtl"
cd "$root"

# the shared binary is built by run_top.sh, under its lock
[ -x "$build/obj/Vtb_top" ] || { echo "FAIL buses $scenario: run scripts/run_top.sh first"; exit 1; }

PYTHONPATH=$root/dv/model python3 -m dbd_model.scenario --name "$scenario" --out "$out" --stages "$out/stages" \
  >"$out/model.log" 2>&1 || { tail -20 "$out/model.log"; echo "FAIL buses $scenario: model"; exit 1; }

seed=$(( $(printf "%s" "$scenario" | cksum | cut -d" " -f1) % 2147483647 + 1 ))
# The buses are compared even when the run fails its own checks, since the first departure is what
# this script is for, but a run that crashed or failed still fails the script.
sim=0
(cd "$out" && "$build/obj/Vtb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$out" \
  +buses="$out/rtl" >run.log 2>&1) || sim=$?
tail -3 "$out/run.log"
if [ $sim -ne 0 ] || ! grep -q "^PASS" "$out/run.log" || grep -q "^FAIL\|%Error\|%Fatal\|Assertion failed" "$out/run.log"; then
  sim=1
fi

compare=0
PYTHONPATH=$root/dv/model python3 dv/model/compare_buses.py --model "$out/stages" --rtl "$out/rtl" \
  --scenario "$scenario" --cases "$build/cases_raw.txt" | tee "$out/compare.log" || compare=1
[ $sim -eq 0 ] || echo "FAIL buses $scenario: the run itself failed or stopped, see $out/run.log"
[ $sim -eq 0 ] && [ $compare -eq 0 ]
