#!/usr/bin/env bash
# Usage: equiv_rev.sh REVISION UNIT BUILD_DIR
#
# Compares one unit at an earlier revision (gold) with the working tree (gate),
# elaborated as the synthesis step of the layout flow does. The macros are
# black boxes, and their pins become ports of both copies, so every macro input
# is compared and every macro output is shared.
set -euo pipefail
rev=${1:?revision}
unit=${2:?unit}
work=$(realpath -m "${3:?build directory}")/$unit
root=$(cd "$(dirname "$0")/.." && pwd)
rm -rf "$work"
mkdir -p "$work/gold"
git -C "$root" archive "$rev" rtl | tar -x -C "$work/gold"

# REDUCED UNITS
# The same settings as in syn/config.mk.
extra=""
case $unit in
  pk_range) extra="-D PK_UNIT_ONUS=48" ;;
  pk_mon) extra="-G DEPTH=32" ;;
esac

# ONE COPY
# A tile wrapper that a unit instantiates directly has reached its macro through
# one more level (u_tile) since the masked tile was added, so that level is
# dropped from the names of the macro pins.
elaborate() {
  local side=$1 tree=$2
  local files macros blackboxes=""
  files=$(grep -v '^[-+]' "$tree/rtl/pk_full.f" | grep -v '^rtl/common/macros/' | sed "s|^|$tree/|")
  macros=$(ls "$tree"/rtl/common/macros/*.v)
  for macro in $macros; do
    blackboxes="$blackboxes --blackboxed-module $(basename "$macro" .v)"
  done
  cat >"$work/$side.ys" <<YS
read_verilog -lib $(echo $macros)
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $unit -I $tree/rtl/include $extra $(echo $files) $blackboxes
setattr -unset init
hierarchy -top $unit
proc
flatten
opt_clean
memory_map
opt_clean
expose -evert $unit/t:fake*
rename $unit $side
write_rtlil $work/$side.il
YS
  yosys -q -l "$work/$side.log" -s "$work/$side.ys" >/dev/null
  sed -E -i 's/([^]])\.u_tile\.(g_[0-9]+x[0-9]+\.u_macro)/\1.\2/g' "$work/$side.il"
}

elaborate gold "$work/gold"
elaborate gate "$root"

# PROOF
# equiv_struct merges the logic that is the same in both copies, which leaves
# equiv_simple the changed parts only.
cat >"$work/equiv.ys" <<YS
read_rtlil $work/gold.il
read_rtlil $work/gate.il
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells -fwd
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status
YS
yosys -q -l "$work/equiv.log" -s "$work/equiv.ys" >/dev/null

if grep -q "Equivalence successfully proven" "$work/equiv.log"; then
  echo "PASS $unit: equivalent to $rev"
  exit 0
fi

# equiv_struct joins the comparisons of equal constants into one cell, so a
# macro pin tied to different constants in the two copies is listed from the
# netlists instead.
tied() {
  grep -E "^ *connect [^ ]+[.]u_macro[.][^ ]+ [0-9]+'[01]+$" "$work/$1.il" | sort
}
grep "Of those cells" "$work/equiv.log"
diff <(tied gold) <(tied gate) | grep '^[<>]' || true
echo "FAIL $unit: not equivalent to $rev, see $work/equiv.log"
exit 1
