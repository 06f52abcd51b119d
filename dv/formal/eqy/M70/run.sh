#!/usr/bin/env bash
# Usage: run.sh <build dir>
set -u
id=M70
top=pk_range
source_file=rtl/units/pk_range.v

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
# The mutant sets the EqD bits of a walk entry, which is a SET_STATE op, and
# ctx_op_arg takes the EqD bits only of WRITE and SET_EQD ops. The op FIFO is
# flattened and its words are left unmatched, with the entry being pushed and
# the head entry, so one partition holds both copies of the storage and the
# engine finds the invariant that each pair of words differs at most in the
# EqD bits of a SET_STATE op. Both copies start with the storage cleared,
# because words that were never written reach ctx_op_arg while the FIFO is
# empty. The other submodules are black boxes.
{
  for side in gold gate; do
    echo "[$side]"
    echo "read_verilog -sv -lib -I$root/rtl/include $root/rtl/units/pk_range_win.v $root/rtl/units/pk_range_upd.v $root/rtl/common/pk_ram_1r1w.v"
    echo "read_verilog -sv -I$root/rtl/include $root/rtl/common/pk_fifo.v"
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "prep -top $top"
    echo "flatten"
    echo "memory_map"
    echo "opt_clean"
    echo "setundef -init -zero"
    echo
  done
  echo "[match *]"
  for net in op_in op_out op_eqd u_opq.in_data u_opq.out_data; do
    echo "gold-nomatch $net"
  done
  # Brackets are pattern characters, so each word name takes ? for them.
  for word in $(seq 0 15); do
    echo "gold-nomatch u_opq.g_flop.mem_reg?$word?"
  done
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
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
