#!/usr/bin/env bash
# Builds and runs the pk_mon unit test, with and without the rogue counter: run.sh BUILD_DIR SEED
set -euo pipefail
out=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$out"

command -v verilator >/dev/null || { echo "FAIL unit_mon: verilator not found"; exit 1; }

for rogue in 1 0; do
  obj="$out/obj_rogue$rogue"
  if ! verilator --binary -j 2 --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
      --top-module tb_mon -GROGUE_EN="$rogue" -Mdir "$obj" -I"$root/rtl/include" \
      "$root/rtl/common/pk_fifo.v" \
      "$root/rtl/units/pk_mon_queue.v" \
      "$root/rtl/units/pk_mon_list.v" \
      "$root/rtl/units/pk_mon_op.v" \
      "$root/rtl/units/pk_mon.v" \
      "$root/rtl/units/pk_ctx_arb.v" \
      "$root/dv/checkers/pk_common_chk.sv" \
      "$root/dv/checkers/pk_common_bind.sv" \
      "$root/dv/checkers/pk_mon_chk.sv" \
      "$root/dv/unit/mon/tb_mon.sv" >"$out/build_rogue$rogue.log" 2>&1; then
    tail -n 30 "$out/build_rogue$rogue.log"
    echo "FAIL unit_mon: build (ROGUE_EN=$rogue)"
    exit 1
  fi

  status=0
  "$obj/Vtb_mon" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    >"$out/run_rogue$rogue.log" 2>&1 || status=$?
  grep -vE '^(PASS|FAIL) ' "$out/run_rogue$rogue.log" | tail -n 20
  if [ $status -ne 0 ] || ! grep -q '^PASS unit_mon$' "$out/run_rogue$rogue.log"; then
    reason=$(grep -m1 '^FAIL unit_mon' "$out/run_rogue$rogue.log" | sed 's/^FAIL unit_mon: //' || true)
    echo "FAIL unit_mon: ${reason:-simulation stopped with status $status (assertion)} (ROGUE_EN=$rogue)"
    exit 1
  fi
done
echo "PASS unit_mon"
