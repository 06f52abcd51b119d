#!/usr/bin/env bash
# Build and run the pk_notice unit test: run.sh <build dir> [seed]
set -u
build=${1:?build directory}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
obj="$build/notice_obj"
mkdir -p "$obj"

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_notice -Wno-UNOPTFLAT -Mdir "$obj" -o tb_notice \
    -I"$root/rtl/include" \
    "$root/rtl/common/pk_ram_1r1w.v" \
    "$root/rtl/common/pk_ram_tile_1r1w.v" \
    "$root"/rtl/common/macros/fakeregfile_*.v \
    "$root/rtl/common/pk_fifo.v" \
    "$root/rtl/units/pk_notice.v" \
    "$root/dv/checkers/pk_notice_chk.sv" \
    "$root/dv/unit/notice/tb_notice.sv" > "$build/notice_build.log" 2>&1; then
  tail -20 "$build/notice_build.log"
  echo "FAIL unit_notice: build failed"
  exit 1
fi

"$obj/tb_notice" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  > "$build/notice_run.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^PASS unit_notice$' "$build/notice_run.log"; then
  echo "PASS unit_notice"
  exit 0
fi
grep -m5 -E 'ERROR|Assertion|%Error' "$build/notice_run.log"
result=$(grep -m1 '^FAIL unit_notice' "$build/notice_run.log")
echo "${result:-FAIL unit_notice: no verdict (exit $status), see $build/notice_run.log}"
exit 1
