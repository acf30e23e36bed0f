# Sourced by scripts/gl_reset.sh and scripts/gl_test.sh, which set root, unit, netlist, out and step.
# It leaves the wrapped netlist in $out, or ends the run with a FAIL line.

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
  echo "FAIL $step $unit: $digest is missing or names other sources than $list, run make synth first"
  exit 1
fi

# With GL_BUFFERS=0 the buffers are removed first. They pass every value unchanged in a zero-delay
# run, and they are about half of the cells of the larger units.
if [ "${GL_BUFFERS:-1}" = 0 ]; then
  scripts/gl_unbuffer.sh "$unit" || { echo "FAIL $step $unit: buffer removal"; exit 1; }
  netlist=$root/build/gl/unbuffered/$unit.v
fi

rm -rf "$out"
scripts/gl_wrap.sh "$netlist" "dbd_$unit" "$out" || { echo "FAIL $step $unit: netlist"; exit 1; }
