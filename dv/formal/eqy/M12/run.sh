#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of grp_active_reg is never read: it is read only in S_OBST
# and S_PIN, and run_start clears it on the only way out of S_IDLE.
#
# The module is not optimized. prep merges the S_IDLE and S_OBST decodes of the
# case statement with the matched nets idle and obs_pop, so the state machine
# would take its own state as free inputs and could run the S_OBST branch while
# in S_IDLE. This setup fails on M09 and on a copy where the reset value of
# rec_valid_reg is 1 or run_start no longer clears grp_active_reg.
here=$(cd "$(dirname "$0")" && pwd)
export PK_EQY_PREPARE="hierarchy -top pk_plan; proc; opt_clean"
exec "$here/../reset_value.sh" M12 pk_plan "${1:?build directory}" \
  "state_reg grp_active_reg" \
  rtl/units/pk_plan_obs.v rtl/units/pk_plan_desc.v rtl/common/pk_fifo.v
