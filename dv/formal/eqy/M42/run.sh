#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of x_ro_reg is never read: every use that reaches a port
# or a register is gated by x_valid_reg, which the same reset clears, and the
# cell written with it goes to the RAM only once the sweep after reset is
# over. The register, the stage-X logic that reads it and the sweep state are
# left unmatched, so one partition holds all of them. The module is not
# optimized, and notice_init_done, the port of the sweep register, is left
# unmatched with it, because the port would otherwise cut the sweep state out
# of the partition.
here=$(cd "$(dirname "$0")" && pwd)
export PK_EQY_PREPARE="hierarchy -top pk_notice; proc; opt_clean"
exec "$here/../reset_value.sh" M42 pk_notice "${1:?build directory}" \
  "x_ro_reg x_valid_reg x_write init_done_reg notice_init_done init_addr_reg f1_valid_reg f2_valid_reg
   f1_cell_reg f2_cell_reg f1_hit f2_hit x_cell x_cell_next old_demand old_alloc old_tag x_full
   x_expired x_other x_reassigned x_merge x_disabled x_grant x_truncated x_words x_sum
   x_sum_sat x_demand_next p_valid_reg p_end_reg p_data_reg ev_miss_reg" \
  rtl/common/pk_ram_1r1w.v rtl/common/pk_fifo.v
