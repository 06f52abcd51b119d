#!/usr/bin/env bash
# Usage: run.sh <build dir>
set -u
id=M21
top=pk_csr_check_profile
source_file=rtl/units/pk_csr_check_profile.v

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
work=$(realpath -m "${1:?build directory}")/$id
rm -rf "$work"

# GOLD AND GATE COPIES
if ! file=$("$root/dv/formal/eqy/apply_mutant.sh" "$id" "$work"); then
  echo "$file"
  exit 1
fi
if [ "$file" != "$source_file" ]; then
  echo "FAIL $id: the row names $file, not $source_file"
  exit 1
fi

# EQY CONFIGURATION
# The mutated minimum search is combinational, so the module is compared as it
# stands, every register matched by name. The bits of each signal are joined
# into one partition, and each is proved with the yosys SAT strategy, because
# an sby run per partition would start a process chain for every one of them.
{
  for side in gold gate; do
    echo "[$side]"
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "prep -top $top"
    echo "memory_map"
    echo
  done
  echo "[collect *]"
  echo "join *"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
} >"$work/check.eqy"

# PROOF
(cd "$work" && timeout 3000 eqy -j 2 -f check.eqy -d eqy) >"$work/eqy.log" 2>&1
if grep -q "DONE (PASS" "$work/eqy.log" && [ -f "$work/eqy/PASS" ]; then
  echo "PASS $id: equivalent to $top"
  exit 0
fi
echo "FAIL $id: equivalence not proved, see $work/eqy.log"
exit 1
