#!/usr/bin/env bash
# Netlist of a unit or of the block without buffers: scripts/gl_unbuffer.sh UNIT
# Writes build/gl/unbuffered/UNIT.v. The block is the top level netlist of make synth linked to
# every unit netlist, each with its buffers removed on its own.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=/tmp
unit=$1
out=build/gl/unbuffered
mkdir -p "$out"

# One unit, redone only when its netlist is newer than the last result
unbuffer() {
  local name=$1 netlist=build/synth/$1/netlist_buffered.v
  if [ ! -s "$netlist" ]; then
    echo "FAIL gl: netlist $netlist not found, run make synth first"
    return 1
  fi
  [ "$out/$name.v" -nt "$netlist" ] && return 0
  rm -f "$out/$name.v"
  GL_IN=$netlist GL_TOP=dbd_$name GL_OUT=$out/$name.v \
    openroad -no_init -exit syn/unbuffer.tcl >"$out/$name.log" 2>&1
  if [ ! -s "$out/$name.v" ]; then
    tail -5 "$out/$name.log"
    echo "FAIL gl: buffer removal of $name, see $out/$name.log"
    return 1
  fi
}

if [ "$unit" != top ]; then
  unbuffer "$unit"
  exit
fi

# BLOCK
top=build/synth/top/netlist.v
if [ ! -s "$top" ]; then
  echo "FAIL gl: top level netlist $top not found, run make synth first"
  exit 1
fi
parts=("$top")
for unit in ddc mf btp det lre hdr trk dmp sch ldpc out; do
  unbuffer "$unit" || exit 1
  parts+=("$out/$unit.v")
done
cat "${parts[@]}" >"$out/top.v"
