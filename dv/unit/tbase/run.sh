#!/usr/bin/env bash
# Builds and runs the pk_tbase unit test: run.sh BUILD_DIR SEED
set -euo pipefail
out=$1
seed=$2
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$out"

command -v verilator >/dev/null || { echo "FAIL unit_tbase: verilator not found"; exit 1; }

if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_tbase -Mdir "$out/obj" -I"$root/rtl/include" \
    "$root/rtl/units/pk_tbase.v" \
    "$root/dv/checkers/pk_tbase_chk.sv" \
    "$root/dv/unit/tbase/tb_tbase.sv" >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "FAIL unit_tbase: build"
  exit 1
fi

status=0
"$out/obj/Vtb_tbase" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  >"$out/run.log" 2>&1 || status=$?
grep -vE '^(PASS|FAIL) ' "$out/run.log" | tail -n 20
if [ $status -eq 0 ] && grep -q '^PASS unit_tbase$' "$out/run.log"; then
  echo "PASS unit_tbase"
  exit 0
fi
reason=$(grep -m1 '^FAIL unit_tbase' "$out/run.log" | sed 's/^FAIL unit_tbase: //' || true)
echo "FAIL unit_tbase: ${reason:-simulation stopped with status $status (assertion)}"
exit 1
