#!/usr/bin/env bash
# Build and run one unit testbench: scripts/run_unit.sh UNIT [SEED_NAME [+PLUSARG ...]]
set -euo pipefail
unit=$1
seed_name=${2:-default}
shift $(( $# < 2 ? $# : 2 ))
plusargs=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
run_name=$seed_name$(printf "_%s" "${plusargs[@]}" | tr -c "A-Za-z0-9_\n" "_")
[ ${#plusargs[@]} -eq 0 ] && run_name=$seed_name
build=$root/build/$unit/$run_name
obj=$root/build/$unit/obj
lock=$root/build/$unit/.lock
build_log=$root/build/$unit/build.log
cov_build=()
cov_run=()

# COVERAGE=1 builds with line, branch and cover-property counters into obj_cov and runs under build/coverage
if [ "${COVERAGE:-}" = 1 ]; then
  build=$root/build/coverage/$unit/$run_name
  obj=$root/build/$unit/obj_cov
  lock=$obj/.lock
  build_log=$obj/build.log
  cov_build=(--coverage-line --coverage-user)
  cov_run=(+verilator+coverage+file+"$build/coverage.dat")
  mkdir -p "$obj"
fi
mkdir -p "$build"
cd "$root"

# vectors from the reference model
if [ -f "dv/unit/$unit/vectors.py" ]; then
  PYTHONPATH=$root/dv/model python3 "dv/unit/$unit/vectors.py" --out "$build" --seed "$seed_name"
fi

# verilator binary, assertions on, random initial state; one build serves every seed
seed=$(( $(printf "%s" "$seed_name" | cksum | cut -d" " -f1) % 2147483647 + 1 ))
# Functions are split at 200 statements, because gcc takes minutes on the long evaluation functions of
# some benches (250 CPU seconds for the RAM wrapper bench, nearly all in one file, and 44 split); the
# model, its assertions and its coverage counters are the same.
# BUILD_JOBS make jobs compile the C++ (default one per core; scripts/mutants.py runs builds side by side).
# Lint and style warnings are left to make lint, which checks the RTL with its waivers. Any other
# warning of the build fails make test, and dv/dbd_sim.vlt holds the build settings that avoid them.
build_jobs=${BUILD_JOBS:-$(nproc)}
. scripts/ccache_env.sh
# a meet_<unit> bench builds against the RTL list of <unit>
rtl_list=rtl/$unit.f
case $unit in meet_*) rtl_list=rtl/${unit#meet_}.f ;; esac
(
  flock 9
  sources=$(cat "$rtl_list" "dv/unit/$unit/tb.f")
  # rebuild when the sources, the bench includes, the build settings or this script change, whatever the file times say
  digest=$(cat $sources rtl/include/*.vh dv/common/*.svh dv/dbd_sim.vlt scripts/run_unit.sh | md5sum | cut -d" " -f1)
  if [ ! -x "$obj/Vtb_$unit" ] || [ "$(cat "$obj/sources.md5" 2>/dev/null)" != "$digest" ]; then
    rm -f "$obj/sources.md5"
    verilator --binary --timing --assert -j "$build_jobs" -O2 \
      -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
      --x-assign unique --x-initial unique "${cov_build[@]}" --output-split-cfuncs 200 \
      -Irtl/include -Idv/common dv/dbd_sim.vlt \
      --top-module "tb_$unit" -Mdir "$obj" \
      -f "$rtl_list" -f "dv/unit/$unit/tb.f" \
      >"$build_log" 2>&1 || { tail -40 "$build_log"; echo "FAIL $unit: build"; exit 1; }
    echo "$digest" >"$obj/sources.md5"
  fi
) 9>"$lock"

cd "$build"
sim_status=0
"$obj/Vtb_$unit" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$build" "${plusargs[@]}" "${cov_run[@]}" >run.log 2>&1 ||
  sim_status=$?
tail -5 run.log
# warnings of the run into the test log, where make test looks for them
grep -E '%Warning|[Ww]arning:' run.log || true
[ "${COVERAGE:-}" = 1 ] && echo "coverage data: $build/coverage.dat"
[ "$sim_status" = 0 ] || { echo "FAIL $unit ($seed_name): simulator exit $sim_status"; exit 1; }
grep -q "^PASS" run.log || { echo "FAIL $unit ($seed_name)"; exit 1; }
if grep -q "^FAIL\|%Error\|Assertion failed" run.log; then echo "FAIL $unit ($seed_name)"; exit 1; fi
