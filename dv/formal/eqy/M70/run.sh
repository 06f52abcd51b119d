#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The walk entry differs only in its EqD field, and the argument decode reads
# that field only for WRITE and SET_EQD ops. The op FIFO is flattened into the
# module, and its words, the entry and the read word stay unmatched. Every
# partition that reads the FIFO then holds the words of both copies, and abc
# pdr finds the invariant that the copies agree in every word except in the
# EqD field of a SET_STATE op.
#
# ctx_op_code is a field of the read word that the decode also reads. eqy
# matches every port, so the port gets buffers of its own, kept through
# opt_clean, and the field stays unmatched inside the decode partition.
# Otherwise the port would be a free input there, apart from the EqD field.
#
# No reset state is loaded. The FIFO words have no reset, so an unwritten word
# is undefined in the gold copy and the gate copy may hold anything there. The
# script does not go through reset_value.sh for that reason, and because the
# sat strategy there has no time limit. Forcing the EqD field of the res_ok
# WRITE entry to ones instead makes this proof fail on ctx_op_arg.
set -u
id=M70
top=pk_range
work=$(realpath -m "${1:?build directory}")/$id
root=$(cd "$(dirname "$0")/../../../.." && pwd)
rm -rf "$work"

# GOLD AND GATE COPIES
if ! file=$("$root/dv/formal/eqy/apply_mutant.sh" "$id" "$work" "$top"); then
  echo "$file"
  exit 1
fi

# EQY CONFIGURATION
# The sat strategy goes first with a short time limit. Partitions that hold
# the FIFO words, and the 256-bit state vectors whose index decode stalls the
# SAT solver for minutes, fall through to abc pdr, whose structural hashing
# merges the identical logic of the two copies. The window and update
# submodules are black boxes, and the FIFOs are flattened.
{
  for side in gold gate; do
    echo "[$side]"
    for library in rtl/units/pk_range_win.v rtl/units/pk_range_upd.v rtl/common/pk_ram_1r1w.v; do
      echo "read_verilog -sv -lib -I$root/rtl/include $root/$library"
    done
    echo "read_verilog -sv -I$root/rtl/include $root/rtl/common/pk_fifo.v"
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "prep -flatten -top $top"
    echo "insbuf w:ctx_op_code"
    echo "setattr -set keep 1 t:\$_BUF_"
    echo "memory_map"
    echo "opt_clean"
    echo
  done
  echo "[match $top]"
  for net in op_in op_out op_eqd u_opq.in_data u_opq.out_data 'u_opq.g_flop.mem_reg*'; do
    echo "gold-nomatch $net"
  done
  printf '\n[collect *]\njoin *\n\n'
  printf '[strategy sat]\nuse sat\ndepth 2\ntimeout 5\n\n'
  printf '[strategy pdr]\nuse sby\nengine abc pdr\ntimeout 600\n'
} >"$work/check.eqy"

# PROOF
(cd "$work" && timeout 900 eqy -j 2 -f check.eqy -d eqy) >"$work/eqy.log" 2>&1

# eqy only warns about a name that matches no net and goes on, so a stale name
# in the unmatched list is made a failure here.
if grep -q "Cannot find" "$work/eqy.log"; then
  echo "FAIL $id: a name given to eqy matched nothing, see $work/eqy.log"
  exit 1
fi
if grep -q "DONE (PASS" "$work/eqy.log" && [ -f "$work/eqy/PASS" ]; then
  echo "PASS $id: equivalent to $top"
  exit 0
fi
echo "FAIL $id: equivalence not proved, see $work/eqy.log"
exit 1
