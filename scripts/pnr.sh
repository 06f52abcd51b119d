#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "FAIL pnr: usage scripts/pnr.sh <build dir> <unit>..."
  exit 1
fi

build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
repo=$(cd "$(dirname "$0")/.." && pwd)
config=$repo/syn/config.mk
cores=${PNR_CORES:-$(nproc)}
if [ "$cores" -gt 4 ]; then
  cores=4
fi

fail() {
  echo "FAIL pnr: $1"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not point at OpenROAD-flow-scripts"
for tool in yosys openroad klayout python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

# LAYOUT PER UNIT
# Each unit is a separate flow run with its own work folder, so a rerun of one
# unit starts from synthesis and leaves the others alone.
status=0
for unit in "$@"; do
  work=$build/$unit
  rm -rf "$work"
  mkdir -p "$work"
  echo "Layout of $unit on asap7 with $cores cores, log in $work/flow.log"
  start=$(date +%s)
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" UNIT="$unit" \
    WORK_HOME="$work" NUM_CORES="$cores" finish >"$work/flow.log" 2>&1; then
    tail -n 30 "$work/flow.log"
    echo "FAIL pnr: flow stopped for $unit"
    status=1
    continue
  fi
  echo $(($(date +%s) - start)) >"$work/wall_seconds"
  if ! python3 "$repo/scripts/pnr_report.py" "$work" "$unit"; then
    status=1
  fi
done

exit $status
