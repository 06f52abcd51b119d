#!/usr/bin/env bash
# Build and run the pk_plan unit test: run.sh <build dir> [seed]
set -u
build=${1:?build directory}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
obj="$build/plan_obj"
mkdir -p "$obj"

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_plan -Mdir "$obj" -o tb_plan \
    -I"$root/rtl/include" \
    "$root/rtl/common/pk_ram_1r1w.v" \
    "$root/rtl/common/pk_ram_tile_1r1w.v" \
    "$root"/rtl/common/macros/fakeregfile_*.v \
    "$root/rtl/common/pk_fifo.v" \
    "$root/rtl/units/pk_plan_obs.v" \
    "$root/rtl/units/pk_plan_desc.v" \
    "$root/rtl/units/pk_plan.v" \
    "$root/dv/checkers/pk_plan_chk.sv" \
    "$root/dv/unit/plan/tb_plan.sv" > "$build/plan_build.log" 2>&1; then
  tail -20 "$build/plan_build.log"
  echo "FAIL unit_plan: build failed"
  exit 1
fi

"$obj/tb_plan" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  > "$build/plan_run.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^PASS unit_plan$' "$build/plan_run.log"; then
  echo "PASS unit_plan"
  exit 0
fi
grep -m5 -E 'ERROR|Assertion|%Error' "$build/plan_run.log"
result=$(grep -m1 '^FAIL unit_plan' "$build/plan_run.log")
echo "${result:-FAIL unit_plan: no verdict (exit $status), see $build/plan_run.log}"
exit 1
