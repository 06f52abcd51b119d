#!/usr/bin/env bash
# Usage: xcheck.sh <rtl|gate> <output dir> <clk cycles after reset>
# Start-from-X check in Icarus: every control output of pk_top known in every cycle after reset.
set -uo pipefail

kind=${1:?rtl or gate}
out=${2:?output directory}
cycles=${3:?cycles}
repo=$(cd "$(dirname "$0")/.." && pwd)
cd "$repo" || exit 1
mkdir -p "$out"

fail() {
  echo "FAIL xcheck $kind: $1"
  exit 1
}

# TOOLS
for tool in iverilog vvp; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
version=$(iverilog -V 2>&1 | sed -n 's/^Icarus Verilog version \([0-9]*\)\..*/\1/p' | head -1)
[ -n "$version" ] && [ "$version" -ge 13 ] || fail "Icarus Verilog 13 or later needed, $(command -v iverilog) is version ${version:-unknown}"

# Nothing may set a value at time 0, so that the run starts from X.
if grep -rnE --include='*.v' --include='*.vh' '^\s*initial\b|^\s*(output\s+)?(reg|integer)\b[^;]*=|\$readmem' rtl; then
  fail "initial value in the RTL or a macro model"
fi

# SOURCES
case "$kind" in
  rtl) sources="-f rtl/pk_full.f" ;;
  gate)
    netlist=${NETLIST:-build/synth/flow/results/asap7/pk_top/base/1_2_yosys.v}
    [ -s "$netlist" ] || fail "no netlist at $netlist (run make synth)"
    cells=$(scripts/gate_cells.sh icarus "$netlist" "$out/cells") || {
      echo "$cells"
      fail "cell models"
    }
    if grep -nE '^\s*initial\b' "$netlist" "$cells" | head -3 | grep .; then
      fail "initial statement in the netlist or the cell models"
    fi
    sources="$cells $netlist rtl/common/macros/*.v"
    ;;
  *) fail "unknown kind $kind" ;;
esac

# BUILD
start=$(date +%s)
# shellcheck disable=SC2086
if ! iverilog -g2005 -o "$out/xcheck.vvp" -s tb_xcheck $sources dv/xcheck/tb_xcheck.v >"$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  fail "build failed (see $out/build.log)"
fi
built=$(date +%s)

# RUN
timeout "${XCHECK_TIMEOUT:-7200}" vvp -n "$out/xcheck.vvp" +CYCLES="$cycles" >"$out/run.log" 2>&1
status=$?
done_at=$(date +%s)
grep -v -E '^(PASS|FAIL) |cycles checked at' "$out/run.log" | tail -20
run_time=$((done_at - built))
echo "build ${kind}: $((built - start)) s, run: ${run_time} s for ${cycles} clk cycles"
result=$(grep -E '^(PASS|FAIL) xcheck' "$out/run.log" | head -1)
[ -n "$result" ] || fail "simulation ended without a result (exit $status)"
case "$result" in
  PASS*)
    [ "$status" -eq 0 ] || fail "exit status $status after PASS"
    echo "${result/PASS xcheck/PASS xcheck $kind}"
    ;;
  *)
    echo "${result/FAIL xcheck/FAIL xcheck $kind}"
    exit 1
    ;;
esac
