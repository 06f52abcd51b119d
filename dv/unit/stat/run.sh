#!/usr/bin/env bash
set -u
HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
ROOT="$(cd "$HERE/../../.." && pwd)"
BUILD="${1:?build directory}"
SEED="${2:-1}"
mkdir -p "$BUILD"

command -v verilator >/dev/null || { echo "FAIL unit_stat: verilator not found"; exit 1; }

RTL=(
  "$ROOT/rtl/common/pk_ram_tile_1r1w.v"
  "$ROOT/rtl/common/pk_ram_1r1w.v"
  "$ROOT/rtl/common/pk_fifo.v"
  "$ROOT/rtl/common/pk_rmw.v"
  "$ROOT"/rtl/common/macros/*.v
  "$ROOT/rtl/units/pk_stat_gnt.v"
  "$ROOT/rtl/units/pk_stat_rx.v"
  "$ROOT/rtl/units/pk_stat.v"
)

# LINT
if ! verilator --lint-only -Wall -I"$ROOT/rtl/include" --top-module pk_stat "${RTL[@]}" \
    >"$BUILD/lint.log" 2>&1; then
  cat "$BUILD/lint.log"
  echo "FAIL unit_stat: verilator -Wall lint of pk_stat"
  exit 1
fi

# BUILD
JOBS="$(nproc 2>/dev/null || echo 2)"
if ! verilator --binary --timing --assert -Wno-fatal -j "$JOBS" -Wno-lint -Wno-style \
    -I"$ROOT/rtl/include" --top-module tb_stat -Mdir "$BUILD/obj" -o tb_stat \
    "${RTL[@]}" "$ROOT/dv/checkers/pk_stat_chk.sv" "$HERE/tb_stat.sv" >"$BUILD/build.log" 2>&1; then
  tail -n 40 "$BUILD/build.log"
  echo "FAIL unit_stat: build"
  exit 1
fi

# RUN
"$BUILD/obj/tb_stat" +verilator+rand+reset+2 +verilator+seed+"$SEED" +seed="$SEED" \
  | tee "$BUILD/run.log"
rc=${PIPESTATUS[0]}
if [ "$rc" -ne 0 ]; then
  echo "FAIL unit_stat: simulator exit $rc"
  exit 1
fi
if grep -q "%Error\|Assertion failed" "$BUILD/run.log"; then
  echo "FAIL unit_stat: assertion failed"
  exit 1
fi
if ! grep -q "^PASS tb_stat" "$BUILD/run.log"; then
  echo "FAIL unit_stat: no PASS line"
  exit 1
fi
echo "PASS unit_stat"
