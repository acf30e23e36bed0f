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

# A memory limit, so a netlist too large for this machine fails its build instead of starving others
mem_gb=${GL_MEM_GB:-16}
ulimit -v $((mem_gb * 1024 * 1024))

# The netlist must be made from the sources of this revision, or the run would check another design.
list=rtl/$unit.f
[ "$unit" = top ] && list=rtl/dbd_top.f
digest=$(dirname "$netlist")/sources.md5
[ "${GL_BUFFERS:-1}" = 0 ] && digest=$root/build/synth/$unit/sources.md5
sources=$(scripts/sources_digest.sh "$list")
if [ -z "$sources" ] || [ "$(cat "$digest" 2>/dev/null)" != "$sources" ]; then
  echo "FAIL gl_reset $unit: $digest is missing or names other sources than $list, run make synth first"
  exit 1
fi

# With GL_BUFFERS=0 the buffers are removed first. They pass every value unchanged in a zero-delay
# run, and they are about half of the cells of the larger units.
if [ "${GL_BUFFERS:-1}" = 0 ]; then
  scripts/gl_unbuffer.sh "$unit" || { echo "FAIL gl_reset $unit: buffer removal"; exit 1; }
  netlist=$root/build/gl/unbuffered/$unit.v
fi

rm -rf "$out"
scripts/gl_wrap.sh "$netlist" "dbd_$unit" "$out" || { echo "FAIL gl_reset $unit: netlist"; exit 1; }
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
