#!/usr/bin/env bash
# Runs eqy on WORK/check.eqy and prints the verdict: run_eqy.sh ID TOP WORK SECONDS
set -u
id=${1:?mutant id}
top=${2:?top module}
work=${3:?work directory}
limit=${4:?time limit in seconds}

(cd "$work" && timeout "$limit" eqy -j 2 -f check.eqy -d eqy) >"$work/eqy.log" 2>&1

# eqy only warns about a name that matches no net and goes on, so a stale name
# in the unmatched list is made a failure here.
if grep -q "Cannot find" "$work/eqy.log"; then
  echo "FAIL $id: a name given to eqy matched nothing, see $work/eqy.log"
  exit 1
fi
if grep -q "DONE (PASS" "$work/eqy.log" && [ -f "$work/eqy/PASS" ]; then
  echo "PASS $id: equivalent to $top"
  exit 0
fi
echo "FAIL $id: equivalence not proved, see $work/eqy.log"
exit 1
