#!/usr/bin/env bash
set -u
HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
ROOT="$(cd "$HERE/../../.." && pwd)"
BUILD="${1:?build directory}"
SEED="${2:-1}"
mkdir -p "$BUILD"

command -v verilator >/dev/null || { echo "FAIL unit_csr: verilator not found"; exit 1; }

RTL=(
  "$ROOT/rtl/common/pk_sync_bit.v"
  "$ROOT/rtl/common/pk_hs_src.v"
  "$ROOT/rtl/common/pk_hs_dst.v"
  "$ROOT/rtl/common/pk_ram_tile_1p.v"
  "$ROOT/rtl/common/pk_ram_tile_1r1w.v"
  "$ROOT/rtl/common/pk_ram_1p.v"
  "$ROOT/rtl/common/pk_ram_1r1w.v"
  "$ROOT"/rtl/common/macros/*.v
  "$ROOT/rtl/units/pk_csr_axil.v"
  "$ROOT/rtl/units/pk_csr_bank.v"
  "$ROOT/rtl/units/pk_csr_check.v"
  "$ROOT/rtl/units/pk_csr_event.v"
  "$ROOT/rtl/units/pk_csr.v"
)

# LINT
if ! verilator --lint-only -Wall -I"$ROOT/rtl/include" --top-module pk_csr "${RTL[@]}" \
    >"$BUILD/lint.log" 2>&1; then
  cat "$BUILD/lint.log"
  echo "FAIL unit_csr: verilator -Wall lint of pk_csr"
  exit 1
fi

# BUILD
JOBS="$(nproc 2>/dev/null || echo 2)"
if ! verilator --binary --timing --assert -Wno-fatal -j "$JOBS" -Wno-lint -Wno-style \
    -I"$ROOT/rtl/include" --top-module tb_csr -Mdir "$BUILD/obj" -o tb_csr \
    "${RTL[@]}" "$ROOT/dv/checkers/pk_csr_chk.sv" "$ROOT/dv/checkers/pk_csr_event_chk.sv" "$HERE/tb_csr.sv" >"$BUILD/build.log" 2>&1; then
  tail -n 40 "$BUILD/build.log"
  echo "FAIL unit_csr: build"
  exit 1
fi

# RUN
"$BUILD/obj/tb_csr" +verilator+rand+reset+2 +verilator+seed+"$SEED" +seed="$SEED" \
  | tee "$BUILD/run.log"
rc=${PIPESTATUS[0]}
if [ "$rc" -ne 0 ]; then
  echo "FAIL unit_csr: simulator exit $rc"
  exit 1
fi
if grep -q "%Error\|Assertion failed" "$BUILD/run.log"; then
  echo "FAIL unit_csr: assertion failed"
  exit 1
fi
if ! grep -q "^PASS tb_csr" "$BUILD/run.log"; then
  echo "FAIL unit_csr: no PASS line"
  exit 1
fi
echo "PASS unit_csr"
