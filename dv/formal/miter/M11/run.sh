#!/usr/bin/env bash
# Usage: run.sh <build dir>
# The reset value of used_reg is never read: the state machine leaves S_IDLE
# only through start, which loads the register again. plan_obs_miter.sv runs
# the two copies side by side and asserts that they agree in every output and
# every other register, and in used_reg outside S_IDLE. That invariant holds
# in one step, so k-induction proves it at depth 2.
set -u
id=M11
top=pk_plan_obs
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
work=$(realpath -m "${1:?build directory}")/$id
rm -rf "$work"

# GOLD AND GATE COPIES
if ! file=$("$root/dv/formal/eqy/apply_mutant.sh" "$id" "$work" "$top"); then
  echo "$file"
  exit 1
fi

# The miter needs the two modules under different names.
sed "s/^module $top\b/module ${top}_gate/" "$work/gate/$top.v" >"$work/gate/${top}_gate.v"
if ! grep -q "^module ${top}_gate\b" "$work/gate/${top}_gate.v"; then
  echo "FAIL $id: the module line of $file was not found"
  exit 1
fi

# SBY CONFIGURATION
# Both values of PIN_WAIT, which pk_top takes from NOTICE_EN. yices took 2 s
# on one and 30 s on the other, boolector about 1 s on each.
{
  printf '[tasks]\npin_wait0\npin_wait1\n\n'
  printf '[options]\nmode prove\ndepth 2\ntimeout 300\n\n'
  printf '[engines]\nsmtbmc boolector\n\n'
  echo "[script]"
  for value in 0 1; do
    echo "pin_wait$value: read_slang -DSYNTHESIS -I$root/rtl/include -G PIN_WAIT=$value" \
      "--top plan_obs_miter $top.v ${top}_gate.v plan_obs_miter.sv"
  done
  printf 'prep -top plan_obs_miter\nflatten\nmemory_map\nopt -fast\n\n'
  echo "[files]"
  echo "$work/gold/$top.v"
  echo "$work/gate/${top}_gate.v"
  echo "$here/plan_obs_miter.sv"
} >"$work/miter.sby"

# PROOF
(cd "$work" && timeout 900 sby --sequential -f miter.sby) >"$work/sby.log" 2>&1
for task in pin_wait0 pin_wait1; do
  if ! grep -q "\[miter_$task\] DONE (PASS" "$work/sby.log" || [ ! -f "$work/miter_$task/PASS" ]; then
    echo "FAIL $id: $task not proved, see $work/sby.log"
    exit 1
  fi
done
echo "PASS $id: equivalent to $top"
