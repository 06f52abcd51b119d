#!/usr/bin/env bash
# Usage: reset_value.sh ID TOP BUILD_DIR "NOMATCH ..." [LIBRARY_FILE ...]
#
# Both copies start in the state that one reset cycle leaves, so they differ
# only in the mutated register. The register and the control logic that
# decides when it is read stay unmatched, so that every partition reading it
# holds both state machines whole and abc pdr can find the invariant that the
# copies agree wherever it is read. Submodules are black boxes.
set -u
id=${1:?mutant id}
top=${2:?top module}
work=$(realpath -m "${3:?build directory}")/$id
nomatch=${4?unmatched nets}
shift 4
libraries=("$@")
root=$(cd "$(dirname "$0")/../../.." && pwd)
# PK_EQY_PREPARE replaces prep for a module whose output ports are also
# decoded inside, because prep would merge the two and the cut at the port
# would then feed the state machine.
prepare=${PK_EQY_PREPARE:-prep -top $top}
rm -rf "$work"

# GOLD AND GATE COPIES
if ! file=$("$root/dv/formal/eqy/apply_mutant.sh" "$id" "$work" "$top"); then
  echo "$file"
  exit 1
fi

design() {
  for library in "${libraries[@]}"; do
    echo "read_verilog -sv -lib -I$root/rtl/include $root/$library"
  done
  echo "read_verilog -sv -I$root/rtl/include $work/$1/$(basename "$file")"
  echo "$prepare"
  echo "memory_map"
  echo "opt_clean"
}

# STATE AFTER ONE RESET CYCLE
# sim cannot step a black box, so the submodule instances are deleted for this
# step and their outputs read as undefined. A register without reset keeps an
# undefined initial value in the proof.
for side in gold gate; do
  {
    design "$side"
    for library in "${libraries[@]}"; do
      echo "delete $top/t:*$(basename "$library" .v)*"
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
module = init = None
for line in open(path):
    words = line.split()
    if words[:1] == ["module"]:
        module = words[1].lstrip("\\")
    if words[:2] == ["attribute", "\\init"]:
        init = words[2]
        continue
    if words[:1] == ["wire"] and init is not None and module == top:
        width, _, bits = init.partition("'")
        if not bits:
            width, bits = "32", format(int(init), "032b")
        pattern = re.sub(r"[\[\]]", "?", words[-1].lstrip("\\"))
        if set(bits) <= set("01"):
            print(f"setattr -set init {width}'b{bits} {top}/w:{pattern}")
    init = None
PY
done

# EQY CONFIGURATION
# The unmatched names are looked up in the top module alone, because eqy warns
# for every black box that lacks them. The bits of each signal are joined into
# one partition, which roughly halves the count and the time. The pdr limit is
# wall time and generous, because pdr slows down steeply under load (one
# partition that took 150 s to 300 s at a load of 16 to 21 ran past 1,200 s
# at a load of 25).
{
  for side in gold gate; do
    echo "[$side]"
    design "$side"
    echo "script $work/$side-init.ys"
    echo
  done
  echo "[match $top]"
  for net in $nomatch; do
    echo "gold-nomatch $net"
  done
  printf '\n[collect *]\njoin *\n\n[strategy sat]\nuse sat\ndepth 5\n\n'
  printf '[strategy pdr]\nuse sby\nengine abc pdr\ntimeout 2700\n'
} >"$work/check.eqy"

# PROOF
exec "$root/dv/formal/eqy/run_eqy.sh" "$id" "$top" "$work" 3600
