#!/usr/bin/env bash
# Usage: run.sh <build dir> <seed>
set -u
test=range
build=${1:?build directory}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
obj="$build/unit_$test"
mkdir -p "$obj"

if ! verilator --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -I"$root/rtl/include" --top-module tb_range -Mdir "$obj" -o sim \
  "$root"/rtl/common/pk_ram_1r1w.v "$root"/rtl/common/pk_ram_tile_1r1w.v \
  "$root"/rtl/common/macros/fakeregfile_*.v \
  "$root/rtl/common/pk_fifo.v" "$root/rtl/units/pk_range.v" "$root/rtl/units/pk_range_upd.v" "$root/rtl/units/pk_range_win.v" "$root/dv/checkers/pk_range_chk.sv" \
  "$here/tb_range.sv" >"$obj/build.log" 2>&1; then
  echo "FAIL $test: build failed, see $obj/build.log"
  exit 1
fi

"$obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" >"$obj/sim.log" 2>&1
rc=$?
if [ $rc -eq 0 ] && tail -n 5 "$obj/sim.log" | grep -q "^PASS $test$"; then
  grep "^$test:" "$obj/sim.log"
  echo "PASS $test"
  exit 0
fi
reason=$(grep -m1 -E "^FAIL $test:|Assertion failed|%Error" "$obj/sim.log" | sed "s/^FAIL $test: //")
echo "FAIL $test: ${reason:-simulation ended without a result (rc $rc)}"
exit 1
