#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of x_ro_reg is seen only in the first cycle after reset, when
# x_valid_reg is low and the sweep holds the RAM write data at zero. The cell
# it merges still reaches f1_cell_reg and f2_cell_reg, whose valid bits the
# same reset clears, so those registers, their hit terms and the merge terms
# are left unmatched. x_write is the same net as x_valid_reg.
#
# notice_init_done is the sweep flag itself. eqy matches every port, so the
# port gets a buffer of its own, kept through opt_clean, and the flag can stay
# unmatched. Otherwise the partition of the RAM write data would take the flag
# as a free input and find the mutated cell written after the sweep.
here=$(cd "$(dirname "$0")" && pwd)
export PK_EQY_PREPARE='prep -top pk_notice; insbuf w:notice_init_done; setattr -set keep 1 t:$_BUF_'
exec "$here/../reset_value.sh" M42 pk_notice "${1:?build directory}" \
  "init_done_reg x_ro_reg x_valid_reg x_write x_other x_merge x_disabled x_demand_next x_cell_next
   f1_valid_reg f2_valid_reg f1_hit f2_hit f1_cell_reg f2_cell_reg" \
  rtl/common/pk_ram_1r1w.v rtl/common/pk_fifo.v
