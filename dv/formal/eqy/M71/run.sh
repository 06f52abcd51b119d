#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of m_ro_reg reaches x_ro_reg in the second cycle after
# reset, so the setup of M42 is taken one stage earlier: m_valid_reg is left
# unmatched as well, and so is the sweep address, because the sweep flag must
# be seen low one cycle after the reset has ended.
here=$(cd "$(dirname "$0")" && pwd)
export PK_EQY_PREPARE='prep -top pk_notice; insbuf w:notice_init_done; setattr -set keep 1 t:$_BUF_'
exec "$here/../reset_value.sh" M71 pk_notice "${1:?build directory}" \
  "init_done_reg init_addr_reg m_ro_reg m_valid_reg
   x_ro_reg x_valid_reg x_write x_other x_merge x_disabled x_demand_next x_cell_next
   f1_valid_reg f2_valid_reg f1_hit f2_hit f1_cell_reg f2_cell_reg" \
  rtl/common/pk_ram_1r1w.v rtl/common/pk_fifo.v
