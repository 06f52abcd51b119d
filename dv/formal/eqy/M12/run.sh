#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of grp_active_reg is never read: it is read only in S_OBST
# and S_PIN, and run_start clears it on the only way out of S_IDLE.
here=$(cd "$(dirname "$0")" && pwd)
exec "$here/../reset_value.sh" M12 pk_plan "${1:?build directory}" \
  "state_reg grp_active_reg" \
  rtl/units/pk_plan_obs.v rtl/units/pk_plan_desc.v rtl/common/pk_fifo.v
