#!/usr/bin/env bash
# Usage: gate_cells.sh <verilator|icarus> <netlist> <model folder>
# Writes the cell models into the folder, checks that every cell and macro of
# the netlist has a model, and prints what the simulator builds: the flat copy
# of the netlist for Verilator, the model file for Icarus.
set -euo pipefail

sim=${1:?simulator}
netlist=${2:?netlist}
folder=${3:?model folder}
repo=$(cd "$(dirname "$0")/.." && pwd)

fail() {
  echo "FAIL gate cells: $1"
  exit 1
}

[ -s "$netlist" ] || fail "no netlist at $netlist"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
command -v yosys >/dev/null || fail "yosys not found"
case "$sim" in
  verilator | icarus) ;;
  *) fail "unknown simulator $sim" ;;
esac

# LIBERTY OF THE WC CORNER
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
liberty="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
for f in $liberty; do
  [ -s "$f" ] || fail "liberty file $f is missing"
done

# CELLS OF THE NETLIST
# An instance line of the Yosys netlist is "<module> <name> (".
used=$(awk '$NF == "(" && NF == 3 && $1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $1 != "module" { print $1 }' "$netlist" | sort -u)
[ -n "$used" ] || fail "no cell instances found in $netlist"
cells=$(echo "$used" | grep '_ASAP7_75t_' || true)
macros=$(echo "$used" | grep -v '_ASAP7_75t_' || true)
[ -n "$cells" ] || fail "no ASAP7 cells in $netlist"

# Only the RVT library (suffix _R) is read.
other=$(echo "$cells" | grep -v '_ASAP7_75t_R$' || true)
[ -z "$other" ] || fail "cells of another threshold variant: $(echo "$other" | head -3 | tr '\n' ' ')"

# A file that comes out unchanged keeps its time stamp, so the simulator is
# not built again for it.
settle() {
  if cmp -s "$1.new" "$1"; then
    rm "$1.new"
  else
    mv "$1.new" "$1"
  fi
}

# CELL MODELS
# Yosys models every cell whose liberty gives a function or an ff or latch
# group. The clock gates (ICG) have neither and get no model, so a netlist
# with one fails the check below.
mkdir -p "$folder"
script=""
for f in $liberty; do
  script="$script read_liberty -ignore_miss_func $f;"
done
yosys -q -l "$folder/cells.log" -p "$script write_verilog -noattr $folder/cells.v.new" >/dev/null ||
  fail "Yosys could not read the liberty, see $folder/cells.log"
settle "$folder/cells.v"

# EVERY CELL AND MACRO HAS A MODEL
defined=$(cat "$folder/cells.v" "$repo"/rtl/common/macros/*.v | awk '$1 == "module" { sub(/[ (;#].*/, "", $2); print $2 }' | sort -u)
missing=$(comm -23 <(echo "$used") <(echo "$defined"))
[ -z "$missing" ] || fail "no model for: $(echo "$missing" | head -5 | tr '\n' ' ')"

# FLAT NETLIST FOR VERILATOR
# The module inliner of Verilator takes time with the square of the instances
# of one module, and took hours on 50,000 flops of one type. Yosys therefore
# puts the cell models in place of their instances, and Verilator builds that
# copy with the macros as the only modules below the top.
if [ "$sim" = verilator ]; then
  yosys -q -l "$folder/flatten.log" -p "read_verilog $folder/cells.v; read_verilog -lib $repo/rtl/common/macros/*.v;
    read_verilog $netlist; hierarchy -check -auto-top; proc; flatten; opt_clean;
    write_verilog -noattr $folder/netlist.v.new" >/dev/null ||
    fail "Yosys could not flatten $netlist, see $folder/flatten.log"
  settle "$folder/netlist.v"
  echo "$folder/netlist.v"
else
  echo "$folder/cells.v"
fi
echo "gate cells: $(echo "$cells" | wc -l) RVT cell types, macros $(echo "$macros" | tr '\n' ' ')" >&2
