#!/usr/bin/env bash
# Equivalence proof of a mutant that changes the reset value of a register.
# Usage: reset_value.sh ID TOP BUILD_DIR "NOMATCH ..." [LIBRARY_FILE ...]
#
# Both copies start in the state that one reset cycle leaves, so the two
# differ only in the mutated register. The register and the control logic that decides when it is read
# are left unmatched, so that each partition that reads it holds both state
# machines whole. The abc pdr engine then finds the invariant that the two
# copies agree wherever the register is read. Submodules are black boxes, so
# their inputs are compared and their outputs are taken as equal.
set -u
id=${1:?mutant id}
top=${2:?top module}
work=$(realpath -m "${3:?build directory}")/$id
nomatch=${4:?unmatched nets}
shift 4
libraries=("$@")
# PK_EQY_PREPARE replaces prep, for a module whose output ports are also
# decoded inside (prep would merge the two, and the cut at the port would then
# feed the state machine).
prepare=${PK_EQY_PREPARE:-prep -top $top}
modules=()
for library in "${libraries[@]}"; do
  modules+=("$(basename "$library" .v)")
done

root=$(cd "$(dirname "$0")/../../.." && pwd)
rm -rf "$work"

# GOLD AND GATE COPIES
if ! file=$("$root/dv/formal/eqy/apply_mutant.sh" "$id" "$work"); then
  echo "$file"
  exit 1
fi
if [ "$(basename "$file" .v)" != "$top" ]; then
  echo "FAIL $id: the row names $file, not the module $top"
  exit 1
fi

# STATE AFTER ONE RESET CYCLE
# sim cannot step a black box, so the submodule instances are deleted for
# this step and their outputs read as undefined. The reset values are then
# set as initial values of the proof's copies. A register without reset keeps
# an undefined initial value.
for side in gold gate; do
  {
    for library in "${libraries[@]}"; do
      echo "read_verilog -sv -lib -I$root/rtl/include $root/$library"
    done
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "$prepare"
    echo "memory_map"
    echo "opt_clean"
    for module in "${modules[@]}"; do
      echo "delete $top/t:*$module*"
    done
    echo "sim -clock clk -reset rst -rstlen 1 -n 1 -w $top"
    echo "write_rtlil $work/$side-reset.il"
  } >"$work/$side-reset.ys"
  if ! yosys -q -s "$work/$side-reset.ys" >"$work/$side-reset.log" 2>&1; then
    echo "FAIL $id: reset state of the $side copy, see $work/$side-reset.log"
    exit 1
  fi
  python3 - "$work/$side-reset.il" "$top" >"$work/$side-init.ys" <<'PY'
import re, sys
path, top = sys.argv[1], sys.argv[2]
module = None
init = None
for line in open(path):
    words = line.split()
    if words[:1] == ["module"]:
        module = words[1].lstrip("\\")
    elif words[:2] == ["attribute", "\\init"]:
        init = words[2]
    elif words[:1] == ["wire"] and init is not None:
        name = words[-1].lstrip("\\")
        width, _, bits = init.partition("'")
        if not bits:
            width, bits = "32", format(int(init), "032b")
        if module == top and bits and set(bits) <= set("01"):
            pattern = re.sub(r"[\[\]]", "?", name)
            print(f"setattr -set init {width}'b{bits} {top}/w:{pattern}")
        init = None
    else:
        init = None
PY
done

# EQY CONFIGURATION
{
  for side in gold gate; do
    echo "[$side]"
    for library in "${libraries[@]}"; do
      echo "read_verilog -sv -lib -I$root/rtl/include $root/$library"
    done
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "$prepare"
    echo "memory_map"
    echo "opt_clean"
    echo "script $work/$side-init.ys"
    echo
  done
  echo "[match *]"
  for net in $nomatch; do
    echo "gold-nomatch $net"
  done
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
  echo "timeout 1200"
} >"$work/check.eqy"

# PROOF
(cd "$work" && timeout 3000 eqy -j 2 -f check.eqy -d eqy) >"$work/eqy.log" 2>&1
if grep -q "DONE (PASS" "$work/eqy.log" && [ -f "$work/eqy/PASS" ]; then
  echo "PASS $id: equivalent to $top"
  exit 0
fi
echo "FAIL $id: equivalence not proved, see $work/eqy.log"
exit 1
