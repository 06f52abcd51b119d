#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The fifth pass of the reset loop only writes reset values again, to an
# index past the four slots, so both copies elaborate alike and every net is
# matched.
here=$(cd "$(dirname "$0")" && pwd)
exec "$here/../reset_value.sh" M73 pk_map "${1:?build directory}" "" \
  rtl/units/pk_map_crc.v rtl/common/pk_ram_tile_1p.v
