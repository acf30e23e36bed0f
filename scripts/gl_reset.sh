#!/usr/bin/env bash
# Gate-level reset from unknown state in Icarus: scripts/gl_reset.sh NETLIST [UNIT]
# UNIT=top runs the whole netlist, another unit runs its netlist inside the RTL top.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath -m "$1")
unit=${2:-top}

# Two hours unless GL_TIME_LIMIT gives seconds, against about 30 minutes for the whole block with its build
check=gl_reset default_limit=7200
. "$root/scripts/gl_time_limit.sh"

cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
out=$root/build/gl/reset_$unit
cd "$root"

step=gl_reset
. scripts/gl_netlist.sh

rtl=()
[ "$unit" = top ] || rtl=($(grep -v "^rtl/$unit/" rtl/dbd_top.f))

# The PDK models start every flop unknown (no initial block in the cells or UDPs), as do the SRAM
# models, and the RTL has no initial values either. The cells' specify blocks are ignored, and
# Icarus then ties the delayed timing-check nets to the cell pins.
start=$SECONDS
iverilog -g2012 -Irtl/include -o "$out/sim.vvp" -s tb_gl_reset \
  "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" dv/models/*.sv \
  "$out/wrapper.v" "$out/netlist.v" "${rtl[@]}" dv/gl/tb_gl_reset.v >"$out/build.log" 2>&1 \
  || { grep -v "sorry: ifnone" "$out/build.log" | tail -20; echo "FAIL gl_reset $unit: build (memory limit ${mem_gb} GB)"; exit 1; }
echo "gl_reset $unit: built in $((SECONDS - start)) s"

start=$SECONDS
vvp -n "$out/sim.vvp" >"$out/run.log" 2>&1
status=$?
echo "gl_reset $unit: ran in $((SECONDS - start)) s"
tail -5 "$out/run.log"
if [ $status -ne 0 ] || ! grep -q "^PASS" "$out/run.log" || grep -q "^ERROR\|^FATAL\|^FAIL" "$out/run.log"; then
  echo "FAIL gl_reset $unit: see $out/run.log"
  exit 1
fi
