#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of used_reg is never read: the state machine leaves S_IDLE
# only through start, which loads the register again. The module is not
# optimized, because qw_ready and pin_ready decode state_reg like its own case
# statement does.
here=$(cd "$(dirname "$0")" && pwd)
export PK_EQY_PREPARE="hierarchy -top pk_plan_obs; proc; opt_clean"
exec "$here/../reset_value.sh" M11 pk_plan_obs "${1:?build directory}" \
  "state_reg used_reg take_qw take_pin"
