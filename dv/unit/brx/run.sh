#!/usr/bin/env bash
# Builds and runs the pk_brx unit test: run.sh BUILD_DIR SEED
set -euo pipefail
out=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$out"

command -v verilator >/dev/null || { echo "FAIL unit_brx: verilator not found"; exit 1; }

if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_brx -Mdir "$out/obj" -I"$root/rtl/include" \
    "$root/rtl/common/pk_ram_1r1w.v" \
    "$root/rtl/common/pk_fifo.v" \
    "$root/rtl/units/pk_tbase.v" \
    "$root/rtl/units/pk_brx_queue.v" \
    "$root/rtl/units/pk_brx.v" \
    "$root/dv/checkers/pk_common_chk.sv" \
    "$root/dv/checkers/pk_common_bind.sv" \
    "$root/dv/checkers/pk_tbase_chk.sv" \
    "$root/dv/checkers/pk_brx_chk.sv" \
    "$root/dv/unit/brx/tb_brx.sv" >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "FAIL unit_brx: build"
  exit 1
fi

status=0
"$out/obj/Vtb_brx" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  >"$out/run.log" 2>&1 || status=$?
grep -vE '^(PASS|FAIL) ' "$out/run.log" | tail -n 20
if [ $status -eq 0 ] && grep -q '^PASS unit_brx$' "$out/run.log"; then
  echo "PASS unit_brx"
  exit 0
fi
reason=$(grep -m1 '^FAIL unit_brx' "$out/run.log" | sed 's/^FAIL unit_brx: //' || true)
echo "FAIL unit_brx: ${reason:-simulation stopped with status $status (assertion)}"
exit 1
