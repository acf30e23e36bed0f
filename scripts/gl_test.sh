#!/usr/bin/env bash
# One top-level test on the synthesized netlist in Verilator: scripts/gl_test.sh NETLIST [UNIT]
# UNIT=top runs the whole netlist, another unit runs its netlist inside the RTL top.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath -m "$1")
unit=${2:-top}

# Four hours unless GL_TIME_LIMIT gives seconds, against about 95 minutes for the whole block with its builds
check=gl_test default_limit=14400
. "$root/scripts/gl_time_limit.sh"

scenario=${GL_SCENARIO:-one_carrier_qpsk}
out=$root/build/gl/test_$unit
obj=$out/obj
cd "$root"

step=gl_test
. scripts/gl_netlist.sh
mkdir -p "$out/$scenario"

# every cell of the netlist needs a model
missing=$(grep -o '^ *sg13g2_[a-z0-9_]* ' "$out/netlist.v" | awk '{print $1}' | sort -u \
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

flags=(-j "${GL_JOBS:-2}" -O2 -Wno-fatal -Wno-lint -Wno-style --assert
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl/include -Idv/common)
cells=(dv/gl/sg13g2_cells.v dv/models/*.sv)
design=("$out/netlist.v")
start=$SECONDS

# UNIT LIBRARIES
# A flat Verilator build of the whole block runs out of a 9 GB limit, and --hierarchical first
# elaborates the whole design as well. Each unit of the block is therefore verilated on its own
# into a library, and the top level links the libraries through their generated wrappers, as
# --hierarchical does. The C++ is compiled lightly, because the models are large and run once.
if [ "$unit" = top ]; then
  # Verilator's module inlining counts the instances of a cell again for each instance, which is
  # quadratic and held the ddc build in one loop for over 15 minutes. Each instance therefore
  # names one of 256 identical copies of its cell, taken in turn.
  copies=256
  awk -v copies=$copies '
    /^module / { name = $2; sub(/ *\(.*/, "", name); block = ""; inside = 1 }
    inside { block = block $0 "\n" }
    inside && /^endmodule/ {
      for (c = 0; c < copies; c++) {
        text = block
        sub("^module " name " ", "module " name "__" c " ", text)
        printf "%s\n", text
      }
      inside = 0
    }
  ' dv/gl/sg13g2_cells.v >"$out/cells.v"
  cells=("$out/cells.v" dv/models/*.sv)

  # One file per module of the netlist. The copies are counted from zero in each module, so a
  # unit's library depends on its own netlist alone and outlives a change to another unit.
  mkdir -p "$out/parts"
  awk -v dir="$out/parts" -v copies=$copies '
    /^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v"; split("", count) }
    match($0, /^ *sg13g2_[a-z0-9_]+ /) {
      cell = substr($0, 1, RSTART + RLENGTH - 2)
      $0 = cell "__" (count[cell]++ % copies) substr($0, RSTART + RLENGTH - 1)
    }
    file != "" { print > file }
    /^endmodule/ && file != "" { close(file); file = "" }
  ' "$out/netlist.v"
  [ -s "$out/parts/dbd_${unit}_netlist.v" ] || { echo "FAIL gl_test $unit: no top level in the netlist"; exit 1; }
  design=("$out/parts/dbd_${unit}_netlist.v")
  flags+=(-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")
  # A library is kept in build/gl/lib and made again only when its netlist, models or flags change.
  for part in ddc det mf lre trk sch hdr btp dmp ldpc out; do
    module=dbd_$part
    lib=$root/build/gl/lib/$part
    [ -s "$out/parts/$module.v" ] || { echo "FAIL gl_test $unit: no $module in the netlist"; exit 1; }
    key=$(cat "${cells[@]}" "$out/parts/$module.v" <(echo "${flags[*]}") | md5sum | cut -d" " -f1)
    if [ "$(cat "$lib/key.txt" 2>/dev/null)" != "$key" ]; then
      rm -rf "$lib"
      mkdir -p "$lib"
      verilator --cc --build --lib-create "$module" "${flags[@]}" --top-module "$module" -Mdir "$lib" \
        "${cells[@]}" "$out/parts/$module.v" >"$out/build_$part.log" 2>&1 \
        || { tail -40 "$out/build_$part.log"; echo "FAIL gl_test $unit: build of $module (memory limit ${mem_gb} GB)"; exit 1; }
      [ -s "$lib/$module.sv" ] && [ -s "$lib/lib$module.a" ] \
        || { echo "FAIL gl_test $unit: no library of $module, see $out/build_$part.log"; exit 1; }
      echo "$key" >"$lib/key.txt"
      echo "gl_test $unit: $module built at $((SECONDS - start)) s"
    fi
    design+=("$lib/$module.sv" "$lib/lib$module.a")
  done
fi

verilator --binary --timing "${flags[@]}" --top-module tb_top -Mdir "$obj" \
  "${cells[@]}" "$out/wrapper.v" "${design[@]}" "${rtl[@]}" "${tb[@]}" \
  >"$out/build.log" 2>&1 || { tail -40 "$out/build.log"; echo "FAIL gl_test $unit: build (memory limit ${mem_gb} GB)"; exit 1; }
echo "gl_test $unit: built in $((SECONDS - start)) s"

start=$SECONDS
seed=$(( $(printf "%s" "$scenario" | cksum | cut -d" " -f1) % 2147483647 + 1 ))
cd "$out/$scenario"
"$obj/Vtb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$out/$scenario" >run.log 2>&1
status=$?
echo "gl_test $unit: ran in $((SECONDS - start)) s, exit $status"
tail -5 run.log
# a run that stops with an error or a crash fails, whatever it printed before
if [ $status -ne 0 ] || ! grep -q "^PASS" run.log || grep -q "^FAIL\|%Error\|%Fatal\|Assertion failed" run.log; then
  echo "FAIL gl_test $unit $scenario"
  exit 1
fi
