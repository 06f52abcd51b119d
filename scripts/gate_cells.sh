#!/usr/bin/env bash
# Usage: gate_cells.sh <verilator|icarus> <netlist> [model folder, Verilator only]
# Prints the cell model files and defines that a simulator needs for the netlist,
# after checking that every cell and macro of the netlist has a model.
set -euo pipefail

sim=${1:?simulator}
netlist=${2:?netlist}
folder=${3:-}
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
for f in $comb; do
  [ -s "$f" ] || fail "cell model $f is missing"
done
case "$sim" in
  # Verilator takes no UDP tables, and the gate primitives of the PDK models
  # swell the flat model, so gate_models.py writes each combinational cell of
  # the netlist as one assignment per output, checked against the truth table
  # of the PDK model. Plain flop models replace the sequential file. It also
  # writes the netlist copy that Verilator builds, with each cell type spread
  # over copies of its model, because Verilator's inliner slows down with the
  # square of the instances of one module.
  verilator)
    [ -n "$folder" ] || fail "no folder for the generated Verilator models"
    mkdir -p "$folder"
    flops="$models/dff.v $repo/dv/tb/gate_flops.v"
    # shellcheck disable=SC2086
    awk '$1 == "module" { sub(/[ (;#].*/, "", $2); print $2 }' $comb | sort -u >"$folder/pdk_cells.txt"
    comm -12 <(echo "$cells") "$folder/pdk_cells.txt" >"$folder/used_cells.txt"
    for f in $flops; do
      [ -s "$f" ] || fail "cell model $f is missing"
    done
    # shellcheck disable=SC2086
    python3 "$repo/scripts/gate_models.py" --out "$folder/gate_cells.v" --cells "$folder/used_cells.txt" \
      --netlist "$netlist" --netlist-out "$folder/netlist.v" --copy "$models/dff.v" --copy "$repo/dv/tb/gate_flops.v" $comb >&2 ||
      fail "no functional models for the cells of $netlist"
    files="$folder/gate_cells.v $flops"
    defines=""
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
