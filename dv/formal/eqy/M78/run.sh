#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The extra pass of the search loop reads a profile past the last one, which
# has no defined value. Yosys and Verilator both leave the minimum and maximum
# as they were, and a tool that read a small value there would not.
here=$(cd "$(dirname "$0")" && pwd)
exec "$here/../combinational.sh" M78 pk_csr_check_profile "${1:?build directory}"
