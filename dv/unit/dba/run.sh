#!/usr/bin/env bash
# Usage: run.sh <build dir> <seed> [test ...]
set -u
test=dba
build=${1:?build directory}
seed=${2:-1}
shift $(($# < 2 ? $# : 2))
cases=("$@")
if [ ${#cases[@]} -eq 0 ]; then
  cases=(random sat64 ovh_exceed zero_div rec512 zero_est_poll stale capped cap_edges)
fi
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
obj="$build/unit_$test"
mkdir -p "$obj"

if ! verilator --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -I"$root/rtl/include" --top-module tb_pk_dba -Mdir "$obj" -o sim \
  "$root"/rtl/common/pk_ram_1r1w.v "$root"/rtl/common/pk_ram_tile_1r1w.v \
  "$root"/rtl/common/macros/fakeregfile_*.v "$root/rtl/common/pk_fifo.v" \
  "$root"/rtl/units/pk_dba_*.v "$root/rtl/units/pk_dba.v" \
  "$root/dv/checkers/pk_dba_chk.sv" "$root/dv/checkers/pk_dba_pin_chk.sv" \
  "$here/pk_dba_model_pkg.sv" "$here/tb_pk_dba.sv" >"$obj/build.log" 2>&1; then
  echo "FAIL $test: build failed, see $obj/build.log"
  exit 1
fi

failed=()
for name in "${cases[@]}"; do
  log="$obj/$name.log"
  "$obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +SEED="$seed" +TEST="$name" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "^PASS $name$"; then
    grep -E "^(payload|run length|words per weight|neighbour|longest)" "$log" | sed "s/^/$test $name: /"
    echo "$test $name: passed"
  else
    reason=$(grep -m1 -E "^FAIL $name:|^ERROR|Assertion failed|%Error" "$log")
    echo "$test $name: failed: ${reason:-simulation ended without a result (rc $rc)}"
    failed+=("$name")
  fi
done

if [ ${#failed[@]} -eq 0 ]; then
  echo "PASS $test"
  exit 0
fi
echo "FAIL $test: ${failed[*]}"
exit 1
