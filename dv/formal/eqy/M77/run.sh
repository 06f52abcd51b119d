#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The extra pass of the order loop drives only bits past the end of pin_order,
# which elaboration drops, so both copies have the same nets.
here=$(cd "$(dirname "$0")" && pwd)
exec "$here/../combinational.sh" M77 pk_csr_check_pin "${1:?build directory}"
