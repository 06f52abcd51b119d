#!/usr/bin/env bash
# Usage: run.sh <build dir>
# A tie in the minimum search takes a value equal to the one it replaces.
here=$(cd "$(dirname "$0")" && pwd)
exec "$here/../combinational.sh" M21 pk_csr_check_profile "${1:?build directory}"
