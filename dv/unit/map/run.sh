#!/usr/bin/env bash
# Build and run the pk_map unit test: run.sh <build dir> [seed]
set -u
build=${1:?build directory}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
obj="$build/map_obj"
mkdir -p "$obj"

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_map -Mdir "$obj" -o tb_map \
    -I"$root/rtl/include" \
    "$root/rtl/common/pk_ram_1r1w.v" \
    "$root/rtl/common/pk_ram_tile_1r1w.v" \
    "$root"/rtl/common/macros/fakeregfile_*.v \
    "$root/rtl/units/pk_map_crc.v" \
    "$root/rtl/units/pk_map.v" \
    "$root/dv/checkers/pk_map_chk.sv" \
    "$root/dv/unit/map/tb_map.sv" > "$build/map_build.log" 2>&1; then
  tail -20 "$build/map_build.log"
  echo "FAIL unit_map: build failed"
  exit 1
fi

"$obj/tb_map" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  > "$build/map_run.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^PASS unit_map$' "$build/map_run.log"; then
  echo "PASS unit_map"
  exit 0
fi
grep -m5 -E 'ERROR|Assertion|%Error' "$build/map_run.log"
result=$(grep -m1 '^FAIL unit_map' "$build/map_run.log")
echo "${result:-FAIL unit_map: no verdict (exit $status), see $build/map_run.log}"
exit 1
