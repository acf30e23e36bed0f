#!/usr/bin/env bash
# Synthesize and time units and the block: scripts/synth.sh [UNIT ... | top]
# With no argument every unit runs, then the block (top) is built from the unit netlists.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=/tmp
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
lef=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef
export SYNTH_CELL_LIB=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export SYNTH_MACRO_LIBS="$sram/lib/RM_IHPSG13_1P_2048x64_c2_bm_bist_slow_1p08V_125C.lib
  $sram/lib/RM_IHPSG13_1P_4096x16_c3_bm_bist_slow_1p08V_125C.lib
  $sram/lib/RM_IHPSG13_1P_8192x32_c4_slow_1p08V_125C.lib
  $sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib
  $sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib
  $sram/lib/RM_IHPSG13_2P_1024x32_c2_bm_bist_slow_1p08V_125C.lib"
export SYNTH_LEFS="$lef/sg13g2_tech.lef $lef/sg13g2_stdcell.lef $(ls "$sram"/lef/RM_IHPSG13_*.lef | tr '\n' ' ')"
export SYNTH_PERIOD_NS=12.5
jobs_max=${SYNTH_JOBS:-3}
all_units=(ddc mf btp det lre hdr trk dmp sch ldpc out)
# Largest units start first, so the run ends soon after ddc.
launch_order=(ddc det mf hdr btp trk lre ldpc dmp out sch)

units=()
block=0
if [ $# -eq 0 ]; then
  for unit in "${launch_order[@]}"; do
    [ -f "rtl/$unit.f" ] && units+=("$unit")
  done
  [ -f rtl/dbd_top.f ] && block=1
else
  for unit in "$@"; do
    if [ "$unit" = top ]; then block=1; else units+=("$unit"); fi
  done
fi

# A run with nothing to build has nothing to pass.
if [ ${#units[@]} -eq 0 ] && [ $block = 0 ]; then
  echo "FAIL synth: no unit file list rtl/<unit>.f and no rtl/dbd_top.f to build"
  exit 1
fi

# The block step gets an address-space limit, so it stops with an allocation error of its own
# instead of being killed by the kernel with the machine's other jobs.
block_memory_gb=${SYNTH_BLOCK_MEM_GB:-18}
limited() {
  if [ "$SYNTH_TOP" = dbd_top ]; then
    (ulimit -v $((block_memory_gb * 1024 * 1024)) && exec "$@")
  else
    "$@"
  fi
}

# Run one step, log its time, and fail the run on a non-zero exit.
step() {
  local out=$1 name=$2 start=$SECONDS rc
  shift 2
  "$@"
  rc=$?
  echo "$name $((SECONDS - start)) s exit $rc" >>"$out/times.txt"
  return $rc
}

# Buffering in OpenROAD, then OpenSTA, after the netlist of a unit is written. The block is
# timed inside its buffering run (syn/buffer.tcl sources syn/timing.tcl), so it has no sta step.
# Writes the summary line of the run, or a FAIL line naming the missing step or report.
repair_and_time() {
  local name=$1 out=$2 log=$2/sta.log line hold area report
  if ! step "$out" buffer limited openroad -no_init -exit syn/buffer.tcl >"$out/buffer.log" 2>&1; then
    echo "FAIL $name: buffering, see $out/buffer.log" >"$out/summary.txt"
    return
  fi
  if [ "$name" = top ]; then
    log=$out/buffer.log
  elif ! step "$out" sta sta -no_init -exit syn/sta.tcl >"$out/sta.log" 2>&1; then
    echo "FAIL $name: timing, see $out/sta.log" >"$out/summary.txt"
    return
  fi
  for report in area.txt setup.rpt hold.rpt tns.rpt; do
    if [ ! -s "$out/$report" ]; then
      echo "FAIL $name: no $report, see $log" >"$out/summary.txt"
      return
    fi
  done
  area=$(grep '^AREA ' "$out/area.txt")
  line=$(grep '^SETUP ' "$log")
  hold=$(grep '^HOLD ' "$log")
  if [ -z "$area" ] || [ -z "$line" ] || [ -z "$hold" ]; then
    echo "FAIL $name: no area, setup or hold summary, see $log" >"$out/summary.txt"
    return
  fi
  echo "$name ${area#AREA } ${line#SETUP } ${hold#HOLD }" >"$out/summary.txt"
  if [ "$name" != top ] && ! grep -qx 'PORTS outputs through logic without a budget: none' "$log"; then
    echo "FAIL $name: $(grep '^PORTS ' "$log" || echo "no output port check, see $log")" >>"$out/summary.txt"
  fi
}

# Digest of the RTL a netlist is made from, so the block and the gate-level runs refuse a netlist
# older than its sources
sources_digest() {
  scripts/sources_digest.sh "rtl/$1.f"
}

# Yosys warnings without a waiver fail the unit or the block after its timing, so its netlists
# and figures are still written.
checked() {
  local name=$1 out=build/synth/$1
  shift
  "$@"
  scripts/check_warnings.sh syn/elab_waivers.txt syn/flow_waivers.txt -- "$out/yosys.log" >"$out/warnings.txt" ||
    echo "FAIL $name: Yosys warnings without a waiver or no Yosys log, see $out/warnings.txt" >>"$out/summary.txt"
}

# UNITS
synth_unit() {
  local unit=$1 out=build/synth/$1
  rm -rf "$out"
  mkdir -p "$out"
  sources_digest "$unit" >"$out/sources.md5"
  export SYNTH_TOP=dbd_$unit SYNTH_FILELIST=rtl/$unit.f SYNTH_OUT=$out DESIGN_NAME=dbd_$unit
  export SYNTH_NETLISTS=$out/netlist.v
  if ! step "$out" yosys yosys -q -l "$out/yosys.log" -c syn/synth.tcl >/dev/null 2>&1; then
    echo "FAIL $unit: synthesis, see $out/yosys.log" >"$out/summary.txt"
    return
  fi
  repair_and_time "$unit" "$out"
}

# BLOCK
# The top level logic is synthesized with the units as black boxes and linked to the buffered
# unit netlists. Repair and timing then run on the whole block, so paths between units are
# timed through the top level wiring instead of against the port budgets.
synth_block() {
  local out=build/synth/top unit stubs="" netlists="" instances="" lists=() instance
  rm -rf "$out"
  mkdir -p "$out"
  for unit in "${all_units[@]}"; do
    if [ ! -s "build/synth/$unit/netlist_buffered.v" ] || [ ! -s "build/synth/$unit/ports.v" ]; then
      echo "FAIL top: no buffered netlist of $unit, run the unit first" >"$out/summary.txt"
      return
    fi
    if [ "$(cat "build/synth/$unit/sources.md5" 2>/dev/null)" != "$(sources_digest "$unit")" ]; then
      echo "FAIL top: the netlist of $unit is older than its sources, run make synth SYNTH_UNITS=$unit" >"$out/summary.txt"
      return
    fi
    instance=$(awk -v module="dbd_$unit" '$1 == module && $2 ~ /^u_/ {print $2}' rtl/dbd_top.v)
    if [ -z "$instance" ]; then
      echo "FAIL top: no instance of dbd_$unit in rtl/dbd_top.v" >"$out/summary.txt"
      return
    fi
    stubs+=" build/synth/$unit/ports.v"
    netlists+=" build/synth/$unit/netlist_buffered.v"
    instances+=" $instance"
    lists+=("rtl/$unit.f")
  done

  # The top level files are those of the block list that no unit list holds.
  cat "${lists[@]}" | grep -vxF -f - rtl/dbd_top.f >"$out/top.f"
  export SYNTH_TOP=dbd_top SYNTH_FILELIST=$out/top.f SYNTH_OUT=$out DESIGN_NAME=dbd_top
  export SYNTH_BLACKBOXES=$stubs
  if ! step "$out" yosys yosys -q -l "$out/yosys.log" -c syn/synth.tcl >/dev/null 2>&1; then
    echo "FAIL top: synthesis, see $out/yosys.log" >"$out/summary.txt"
    return
  fi
  unset SYNTH_BLACKBOXES

  # Paths between units against the unit timing models first, because the whole netlist may not
  # fit in memory.
  local models=""
  for unit in "${all_units[@]}"; do
    if [ ! -s "build/synth/$unit/model.lib" ]; then
      echo "FAIL top: no timing model of $unit, run the unit first" >"$out/summary.txt"
      return
    fi
    models+=" build/synth/$unit/model.lib"
  done
  if ! SYNTH_UNIT_MODELS=$models step "$out" models sta -no_init -exit syn/block_models.tcl >"$out/models.log" 2>&1 ||
    ! grep -q '^MODELS_SETUP ' "$out/models.log" || ! grep -q '^MODELS_HOLD ' "$out/models.log" ||
    ! grep -q '^MODELS_RESET ' "$out/models.log"; then
    echo "FAIL top: timing against the unit models, see $out/models.log" >"$out/summary.txt"
    return
  fi
  grep '^MODELS_' "$out/models.log" | sed 's/^/top /' >"$out/models.txt"

  # The top-level netlist is current from here on, which is all that GL_BUFFERS=0 links.
  scripts/sources_digest.sh rtl/dbd_top.f >"$out/sources.md5"
  if [ "${SYNTH_BLOCK:-full}" = models ]; then
    cp "$out/models.txt" "$out/summary.txt"
    return
  fi

  export SYNTH_NETLISTS="$netlists $out/netlist.v" SYNTH_UNIT_INSTANCES=$instances
  repair_and_time top "$out"
  if grep -q '^FAIL' "$out/summary.txt"; then
    cat "$out/models.txt" >>"$out/summary.txt"
    return
  fi
  if [ ! -s "$out/units.txt" ] || [ ! -f "$out/failing.txt" ]; then
    echo "FAIL top: no timing per unit or no failing path list, see $out/buffer.log" >"$out/summary.txt"
    return
  fi
  cat "$out/units.txt" "$out/models.txt" >>"$out/summary.txt"
}

mkdir -p build/synth
rm -f build/synth/times.txt
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  checked "$unit" synth_unit "$unit" &
done
wait
# The block summary also lists the unit runs it was built from.
if [ $block = 1 ]; then
  [ ${#units[@]} -eq 0 ] && units=("${all_units[@]}")
  checked top synth_block
  units+=(top)
fi

# SUMMARY
status=0
summary=build/synth/summary.txt
: >"$summary"
for unit in "${units[@]}"; do
  lines=$(cat "build/synth/$unit/summary.txt" 2>/dev/null || echo "FAIL $unit: no result")
  echo "$lines" | tee -a "$summary"
  # Hold is timed before clock-tree synthesis and hold repair, so only setup fails the run here.
  case $lines in *FAIL* | *"setup_slack -"* | *"MODELS_SETUP slack -"* | *"MODELS_RESET slack -"*) status=1 ;; esac
done
# Worst failing setup paths of the block, one per endpoint: slack, start and end
if [ $block = 1 ] && [ -s build/synth/top/failing.txt ]; then
  sed 's/^/top failing /' build/synth/top/failing.txt | tee -a "$summary"
fi
for unit in "${units[@]}"; do
  echo "$unit $(tr '\n' ' ' 2>/dev/null <"build/synth/$unit/times.txt")" >>build/synth/times.txt
done
exit $status
