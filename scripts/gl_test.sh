#!/usr/bin/env bash
# One top-level test on the synthesized netlist in Verilator: scripts/gl_test.sh NETLIST [UNIT]
# UNIT=top runs the whole netlist, another unit runs its netlist inside the RTL top.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath -m "$1")
unit=${2:-top}
scenario=${GL_SCENARIO:-one_carrier_qpsk}
out=$root/build/gl/test_$unit
obj=$out/obj
cd "$root"

# A memory limit, so a netlist too large for this machine fails its build instead of starving others
mem_gb=${GL_MEM_GB:-16}
ulimit -v $((mem_gb * 1024 * 1024))

# With GL_BUFFERS=0 the buffers are removed first. They pass every value unchanged in a zero-delay
# run, and they are about half of the cells of the larger units.
if [ "${GL_BUFFERS:-1}" = 0 ]; then
  scripts/gl_unbuffer.sh "$unit" || { echo "FAIL gl_test $unit: buffer removal"; exit 1; }
  netlist=$root/build/gl/unbuffered/$unit.v
fi

rm -rf "$out"
mkdir -p "$out/$scenario"
scripts/gl_wrap.sh "$netlist" "dbd_$unit" "$out" || { echo "FAIL gl_test $unit: netlist"; exit 1; }

# every cell of the netlist needs a model
missing=$(grep -o '^  sg13g2_[a-z0-9_]* ' "$out/netlist.v" | sort -u | awk '{print $1}' \
  | grep -vxF -f <(grep -o '^module sg13g2_[a-z0-9_]*' dv/gl/sg13g2_cells.v | awk '{print $2}'))
[ -z "$missing" ] || { echo "FAIL gl_test $unit: no model for $missing"; exit 1; }

PYTHONPATH=$root/dv/model python3 -m dbd_model.scenario --name "$scenario" --out "$out/$scenario" \
  >"$out/$scenario/model.log" 2>&1 || { tail -20 "$out/$scenario/model.log"; echo "FAIL gl_test $unit: model"; exit 1; }
# a scenario in checking mode is judged from a port log bound inside the RTL top, which is left out here
[ ! -f "$out/$scenario/check.json" ] || { echo "FAIL gl_test $unit: $scenario runs in checking mode"; exit 1; }

# Bound modules look at RTL signals inside the units, so those bound into the netlist part are
# left out. The whole netlist gets stand-ins for the top checker and bus monitor instead.
rtl=()
bound="^bind dbd_${unit}[ _]"
if [ "$unit" = top ]; then
  bound="^bind "
else
  rtl=($(grep -v "^rtl/$unit/" rtl/dbd_top.f))
fi
tb=()
for file in $(cat dv/top/tb.f); do
  grep -q "$bound" "$file" || tb+=("$file")
done
[ "$unit" = top ] && tb+=(dv/gl/dbd_gl_stubs.sv)
echo "gl_test $unit: testbench ${tb[*]}" >"$out/files.txt"

start=$SECONDS
verilator --binary --timing --assert -j "${GL_JOBS:-2}" -O2 \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  -Irtl/include -Idv/common \
  --top-module tb_top -Mdir "$obj" \
  dv/gl/sg13g2_cells.v dv/models/*.sv "$out/wrapper.v" "$out/netlist.v" "${rtl[@]}" "${tb[@]}" \
  >"$out/build.log" 2>&1 || { tail -40 "$out/build.log"; echo "FAIL gl_test $unit: build (memory limit ${mem_gb} GB)"; exit 1; }
echo "gl_test $unit: built in $((SECONDS - start)) s"

start=$SECONDS
seed=$(( $(printf "%s" "$scenario" | cksum | cut -d" " -f1) % 2147483647 + 1 ))
cd "$out/$scenario"
"$obj/Vtb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$out/$scenario" >run.log 2>&1
echo "gl_test $unit: ran in $((SECONDS - start)) s"
tail -5 run.log
if ! grep -q "^PASS" run.log || grep -q "^FAIL\|%Error\|Assertion failed" run.log; then
  echo "FAIL gl_test $unit $scenario"
  exit 1
fi
