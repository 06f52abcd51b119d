#!/usr/bin/env bash
# Usage: combinational.sh ID TOP BUILD_DIR
#
# For a mutant in combinational logic. The module is compared as it stands,
# every register matched by name. The bits of each signal are joined into one
# partition, and each is proved with the yosys SAT strategy, because an sby run
# per partition would start a process chain for every one of them.
set -u
id=${1:?mutant id}
top=${2:?top module}
work=$(realpath -m "${3:?build directory}")/$id
root=$(cd "$(dirname "$0")/../../.." && pwd)
rm -rf "$work"

# GOLD AND GATE COPIES
if ! file=$("$root/dv/formal/eqy/apply_mutant.sh" "$id" "$work" "$top"); then
  echo "$file"
  exit 1
fi

# EQY CONFIGURATION
{
  for side in gold gate; do
    echo "[$side]"
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "prep -top $top"
    echo "memory_map"
    echo
  done
  echo "[collect *]"
  echo "join *"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
} >"$work/check.eqy"

# PROOF
exec "$root/dv/formal/eqy/run_eqy.sh" "$id" "$top" "$work" 3000
