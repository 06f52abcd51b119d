#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "FAIL synth: usage scripts/synth.sh <build dir>"
  exit 1
fi

build=$(mkdir -p "$1" && cd "$1" && pwd)
repo=$(cd "$(dirname "$0")/.." && pwd)
config=$repo/syn/config.mk
cores=$(nproc)
if [ "$cores" -gt 4 ]; then
  cores=4
fi

fail() {
  echo "FAIL synth: $1"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point at OpenROAD-flow-scripts"
for tool in yosys openroad sta; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$build/flow" NUM_CORES="$cores")
# SYNTH_HIERARCHICAL=1 keeps the units apart, for cells per unit.
if [ "${SYNTH_HIERARCHICAL:-0}" = 1 ]; then
  flow+=(SYNTH_HIERARCHICAL=1)
fi
results=$build/flow/results/asap7/pk_top/base
reports=$build/flow/reports/asap7/pk_top/base

# SYNTHESIS
# The flow skips a step whose outputs are newer than its inputs, so the
# results are cleared to synthesize the tree as it is now.
rm -rf "$build/flow/results" "$build/flow/reports" "$build/flow/logs" "$build/flow/objects"
echo "Synthesis of pk_top on asap7 with $cores cores, log in $build/synth.log"
if ! "${flow[@]}" synth >"$build/synth.log" 2>&1; then
  tail -n 40 "$build/synth.log"
  grep -h -A12 "Rows | Width" "$build/synth.log" | head -n 40 || true
  fail "flow synthesis step failed"
fi
[ -s "$results/1_2_yosys.v" ] || fail "no netlist from synthesis"

# STATIC TIMING
wc_libs=$("${flow[@]}" print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" print-BC_LIB_FILES 2>/dev/null | sed -n 's/^BC_LIB_FILES: //p')
[ -n "$wc_libs" ] || fail "no WC liberty files from the flow configuration"
[ -n "$bc_libs" ] || fail "no BC liberty files from the flow configuration"
mkdir -p "$build/sta"
if ! STA_WC_LIBS="$wc_libs" STA_BC_LIBS="$bc_libs" STA_NETLIST="$results/1_2_yosys.v" STA_TOP=pk_top \
  STA_SDC="$repo/syn/constraint.sdc" STA_REPORT_DIR="$build/sta" \
  sta -no_init -no_splash -exit "$repo/syn/sta.tcl" >"$build/sta.log" 2>&1; then
  tail -n 40 "$build/sta.log"
  fail "timing analysis failed"
fi
if grep -q "^Error" "$build/sta.log"; then
  grep "^Error" "$build/sta.log"
  fail "timing analysis reported errors"
fi
sed -n '/^Design pk_top/,$p' "$build/sta.log"
echo
echo "Yosys statistics in $reports/synth_stat.txt, timing reports in $build/sta"

# CELLS PER UNIT
if [ "${SYNTH_HIERARCHICAL:-0}" = 1 ]; then
  echo
  python3 "$repo/scripts/synth_units.py" "$reports/synth_stat.txt" >"$build/units.md" || {
    cat "$build/units.md"
    fail "no cell totals per unit"
  }
  cat "$build/units.md"
fi

# SUMMARY
# The worst slack into each clock at each corner, setup and hold, must be
# present. Hold is only reported here, because the ideal clocks and missing
# wires of an unplaced netlist leave flop to macro paths a few picoseconds
# short, and the layout adds the hold buffers (make pnr fails on any hold
# violation).
awk '/^slack (WC|BC) (setup|hold) / { key = $4 " " $2 " " $3; rows = 0; next }
  /^-+$/ { rows = 1; next }
  /^$/ { rows = 0; key = "" }
  rows && key != "" && (!(key in worst) || $NF + 0 < worst[key]) { worst[key] = $NF + 0 }
  END { for (key in worst) printf "%s %.1f\n", key, worst[key] }' "$build/sta.log" | sort >"$build/slack.txt"
cat "$build/slack.txt"
rows=$(awk '$1 == "clk" || $1 == "s_axil_aclk"' "$build/slack.txt" | wc -l)
[ "$rows" -eq 8 ] || fail "expected 8 slack rows (2 clocks, 2 corners, setup and hold), found $rows"
wns=$(awk '$1 == "clk" && $2 == "WC" && $3 == "setup" { print $4 }' "$build/slack.txt")
whs=$(awk '$1 == "clk" && $2 == "BC" && $3 == "hold" { print $4 }' "$build/slack.txt")
negative=$(awk '$3 == "setup" && $4 < 0' "$build/slack.txt" | wc -l)
[ "$negative" -eq 0 ] || fail "negative setup slack in $negative of the 4 setup rows (clk worst $wns ps at WC)"
echo "PASS synth: clk worst setup slack $wns ps at WC, worst hold slack before placement $whs ps at BC"
