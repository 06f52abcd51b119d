#!/usr/bin/env bash
# Usage: gate_cells.sh <verilator|icarus> <netlist>
# Prints the cell model files and defines that a simulator needs for the netlist,
# after checking that every cell and macro of the netlist has a model.
set -euo pipefail

sim=${1:?simulator}
netlist=${2:?netlist}
repo=$(cd "$(dirname "$0")/.." && pwd)

fail() {
  echo "FAIL gate cells: $1"
  exit 1
}

[ -s "$netlist" ] || fail "no netlist at $netlist"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
models=$FLOW_HOME/platforms/asap7/verilog/stdcell

# CELLS OF THE NETLIST
# An instance line of the Yosys netlist is "<module> <name> (".
used=$(awk '$NF == "(" && NF == 3 && $1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $1 != "module" { print $1 }' "$netlist" | sort -u)
[ -n "$used" ] || fail "no cell instances found in $netlist"
cells=$(echo "$used" | grep '_ASAP7_75t_' || true)
macros=$(echo "$used" | grep -v '_ASAP7_75t_' || true)
[ -n "$cells" ] || fail "no ASAP7 cells in $netlist"

# Only the RVT library (suffix _R) has models here.
other=$(echo "$cells" | grep -v '_ASAP7_75t_R$' || true)
[ -z "$other" ] && variant=RVT || fail "cells of another threshold variant: $(echo "$other" | head -3 | tr '\n' ' ')"

# MODEL FILES
comb="$models/asap7sc7p5t_AO_RVT_TT_201020.v $models/asap7sc7p5t_INVBUF_RVT_TT_201020.v
  $models/asap7sc7p5t_OA_RVT_TT_201020.v $models/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
case "$sim" in
  # Verilator takes no UDP tables. Their guard macros keep them out of the
  # combinational files, and plain flop models replace the sequential file.
  verilator)
    files="$comb $models/dff.v $repo/dv/tb/gate_flops.v"
    defines=""
    for udp in dff_ dff_err_ dff_r_ dff_r_err_ dff_s_ dff_s_err_ dff_sr_0 dff_sr_1 dff_sr_err_ \
      latch_ latch_r_ latch_s_ latch_sr_0 latch_sr_1; do
      defines="$defines +define+_udp_def_altos_$udp"
    done
    ;;
  icarus)
    files="$comb $models/asap7sc7p5t_SEQ_RVT_TT_220101.v"
    defines=""
    ;;
  *) fail "unknown simulator $sim" ;;
esac
for f in $files; do
  [ -s "$f" ] || fail "cell model $f is missing"
done

# EVERY CELL AND MACRO HAS A MODEL
# shellcheck disable=SC2086
defined=$(cat $files "$repo"/rtl/common/macros/*.v | awk '$1 == "module" { sub(/[ (;#].*/, "", $2); print $2 }' | sort -u)
missing=$(comm -23 <(echo "$used") <(echo "$defined"))
[ -z "$missing" ] || fail "no $sim model for: $(echo "$missing" | head -5 | tr '\n' ' ')"

echo "$defines $files"
echo "gate cells: $(echo "$cells" | wc -l) $variant cell types, macros $(echo "$macros" | tr '\n' ' ')" >&2
