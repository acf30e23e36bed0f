#!/usr/bin/env bash
# Build the top level once and run one model scenario: scripts/run_top.sh SCENARIO
set -euo pipefail
scenario=$1
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/top
out=$build/$scenario
obj=$build/obj
lock=$build/.lock
build_log=$build/build.log
cov_build=()
cov_run=()

# COVERAGE=1 builds with line, branch and cover-property counters into obj_cov and runs under build/coverage
if [ "${COVERAGE:-}" = 1 ]; then
  out=$root/build/coverage/top/$scenario
  obj=$build/obj_cov
  lock=$obj/.lock
  build_log=$obj/build.log
  # Split functions and keep C++ optimization light, because the instrumented top otherwise compiles for half an hour.
  cov_build=(--coverage-line --coverage-user --output-split-cfuncs 100 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")
  cov_run=(+verilator+coverage+file+"$out/coverage.dat")
  mkdir -p "$obj"
fi
mkdir -p "$out"
cd "$root"
rm -f "$out/check.json"

PYTHONPATH=$root/dv/model python3 -m dbd_model.scenario --name "$scenario" --out "$out" >"$out/model.log" 2>&1 \
  || { tail -20 "$out/model.log"; echo "FAIL top $scenario: model"; exit 1; }

# one build shared by every scenario, guarded against parallel runs, with BUILD_JOBS jobs (default one per core)
# Lint and style warnings are left to make lint, and any other build warning fails make test.
. scripts/ccache_env.sh
(
  flock 9
  # rebuild when the sources or this script differ from the last build, whatever the file times say
  digest=$(cat $(cat rtl/dbd_top.f dv/top/tb.f) rtl/include/*.vh dv/common/*.svh dv/dbd_sim.vlt scripts/run_top.sh | md5sum | cut -d" " -f1)
  if [ ! -x "$obj/Vtb_top" ] || [ "$(cat "$obj/sources.md5" 2>/dev/null)" != "$digest" ]; then
    rm -f "$obj/sources.md5"
    verilator --binary --timing --assert -j "${BUILD_JOBS:-$(nproc)}" -O2 \
      -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
      --x-assign unique --x-initial unique "${cov_build[@]}" \
      -Irtl/include -Idv/common dv/dbd_sim.vlt \
      --top-module tb_top -Mdir "$obj" \
      -f rtl/dbd_top.f -f dv/top/tb.f \
      >"$build_log" 2>&1 || { tail -40 "$build_log"; echo "FAIL top: build"; exit 1; }
    echo "$digest" >"$obj/sources.md5"
  fi
) 9>"$lock"

# a scenario in checking mode logs its ports and is checked after the run
port_log=()
[ -f "$out/check.json" ] && port_log=(+portlog="$out/ports.txt")

seed=$(( $(printf "%s" "$scenario" | cksum | cut -d" " -f1) % 2147483647 + 1 ))
cd "$out"
sim_status=0
"$obj/Vtb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +vectors="$out" "${cov_run[@]}" "${port_log[@]}" \
  >run.log 2>&1 || sim_status=$?
tail -5 run.log
# warnings of the model and the run into the test log, where make test looks for them
grep -h -E '%Warning|[Ww]arning:' model.log run.log || true
[ "${COVERAGE:-}" = 1 ] && echo "coverage data: $out/coverage.dat"
[ "$sim_status" = 0 ] || { echo "FAIL top $scenario: simulator exit $sim_status"; exit 1; }
grep -q "^PASS" run.log || { echo "FAIL top $scenario"; exit 1; }
if grep -q "^FAIL\|%Error\|Assertion failed" run.log; then echo "FAIL top $scenario"; exit 1; fi
if [ ${#port_log[@]} -ne 0 ]; then
  PYTHONPATH=$root/dv/model python3 -m dbd_model.check --out "$out" >"$out/check.log" 2>&1 ||
    { tail -20 "$out/check.log"; echo "FAIL top $scenario: check exit"; exit 1; }
  tail -3 "$out/check.log"
  grep -E '%Warning|[Ww]arning:' "$out/check.log" || true
  grep -q "^PASS check" "$out/check.log" || { echo "FAIL top $scenario: check"; exit 1; }
fi
