#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of fcyc_zero_reg only holds back fstart in the first cycle
# after reset, when every slot it could free is already empty.
here=$(cd "$(dirname "$0")" && pwd)
exec "$here/../reset_value.sh" M16 pk_map "${1:?build directory}" \
  "fcyc_zero_reg fstart state_reg*" \
  rtl/units/pk_map_crc.v rtl/common/pk_ram_tile_1p.v
