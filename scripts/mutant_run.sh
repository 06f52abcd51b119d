#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test.
# Usage: scripts/mutant_run.sh BUILDDIR [ID ...]
# A mutant is killed when its test fails in simulation (a check, an assertion
# or the cycle watchdog). A build error or a wall-clock time-out is no kill.
# Each mutant builds only the sources of its unit test, on one core, and
# unchanged objects come from ccache when it is installed.
#
# The equivalence proofs of dv/mutants_equivalent.list need none of the
# simulation results, so they start with the simulations, PROOF_JOBS at a time
# (2 unless set), rather than after them.
set -uo pipefail
builddir=$(realpath -m "$1")
shift
table=dv/mutants.tsv
root=$(pwd)
proof_jobs=${PROOF_JOBS:-2}
mkdir -p "$builddir"
start=$(date +%s)

selected() {
  [ ${#ids[@]} -eq 0 ] || [[ " ${ids[*]} " == *" $1 "* ]]
}
ids=("$@")

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$builddir/$id/tree" begin=$SECONDS
  rm -rf "$builddir/$id"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  if ! python3 "$root/scripts/mutant_apply.py" "$copy/$file" "$line" "$old" "$new" >/dev/null; then
    echo "$id GONE (line $line of $file changed)"
    return 0
  fi
  # A mutant can make the simulator take memory without end (M15 grew to about
  # 15 GB), so each test gets a cap on its address space.
  local log="$builddir/$id/test.log"
  (cd "$copy" && ulimit -v $((${MUTANT_MEM_GB:-8} * 1048576)) &&
    PK_BUILD_JOBS=1 timeout 1800 make test TEST="$test" SEED=1 BUILDDIR="$builddir/$id/build") >"$log" 2>&1
  local rc=$?
  local took="($((SECONDS - begin)) s)"
  local sim_log
  sim_log=$(ls "$builddir/$id/build/logs/"*.log 2>/dev/null | head -n 1)
  if [ $rc -eq 124 ]; then
    echo "$id TIMEOUT (no kill) $took"
  elif [ -n "$sim_log" ] && grep -qE "^FAIL [^ ]+: build failed|Exiting due to" "$sim_log"; then
    echo "$id BUILD-ERROR (no kill) $took"
  elif grep -rqE --include="*.log" "terminate called|Segmentation fault|bad_alloc|^Terminated$|^Killed$" "$builddir/$id/build" 2>/dev/null &&
    ! grep -rqE --include="*.log" "Assertion failed|%Fatal|watchdog" "$builddir/$id/build" 2>/dev/null; then
    echo "$id CRASH (simulator died without a verdict, no kill) $took"
  elif [ $rc -ne 0 ]; then
    echo "$id KILLED by $test $took"
  else
    echo "$id SURVIVED $test $took"
  fi
}

# The verdict file is written last, so its presence marks a finished proof.
run_proof() {
  local id=$1 proof=$2 begin=$SECONDS verdict
  if "$root/$proof" "$builddir/proofs" >"$builddir/proofs/$id.log" 2>&1; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  echo "$verdict $((SECONDS - begin))" >"$builddir/proofs/$id.verdict"
  echo "proof of $id: $verdict ($((SECONDS - begin)) s)"
}
export -f run_mutant run_proof
export builddir root

# PROOFS
# In the order of the list, which puts the longest first.
rm -rf "$builddir/proofs"
mkdir -p "$builddir/proofs"
grep -E '^M[0-9]' dv/mutants_equivalent.list 2>/dev/null | while read -r id proof _; do
  selected "$id" && printf '%s\0%s\0' "$id" "$proof"
done | xargs -0 -r -n 2 -P "$proof_jobs" bash -c 'run_proof "$@"' _ >"$builddir/proofs.txt" &
proofs_pid=$!

# SIMULATIONS
# Tests with more builds and cases in dv/unit/units.list start first, so that
# the long ones do not end the run alone.
grep '^M[0-9]' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  selected "$id" || continue
  weight=$(awk -v t="$test" '$1 == t { n += 1 + split($4, r, ",") } END { print n + 0 }' dv/unit/units.list)
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$weight" "$id" "$file" "$line" "$old" "$new" "$test"
done | sort -t $'\t' -k1,1nr -s | cut -f2- | while IFS=$'\t' read -r id file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -r -n 6 -P "${JOBS:-$(nproc)}" bash -c 'run_mutant "$@"' _ | sort >"$builddir/results.txt"
sims_done=$(date +%s)

wait "$proofs_pid"
cat "$builddir/results.txt"
cat "$builddir/proofs.txt"
echo "simulations took $((sims_done - start)) s, the whole run $(($(date +%s) - start)) s"
killed=$(grep -c KILLED "$builddir/results.txt" || true)
waived=$(grep -c '^M[0-9]' dv/mutants_waived.list 2>/dev/null || true)
if [ "$waived" -gt 2 ]; then
  echo "FAIL mutants: $waived waivers, at most 2 are allowed"
  exit 1
fi

# VERDICTS
# A survivor is proved equivalent, waived, listed as open with its reason, or
# a failure. A killed mutant with a passing proof is a failure too, because the
# test or the proof is then wrong.
open=0
listed=0
proved_count=0
stale=0
while read -r id verdict _; do
  proof=$(grep -E "^$id\b" dv/mutants_equivalent.list 2>/dev/null | awk '{print $2}')
  proved=""
  if [ -n "$proof" ]; then
    proved=$(awk '{print $1}' "$builddir/proofs/$id.verdict" 2>/dev/null)
  fi
  case "$verdict" in
    KILLED)
      if [ "$proved" = PASS ]; then
        echo "$id killed, yet its proof $proof passed"
        open=$((open + 1))
      fi
      ;;
    GONE | BUILD-ERROR)
      echo "$id did not run ($verdict), so its row must move with its line or leave the table"
      stale=$((stale + 1))
      ;;
    *)
      if [ -n "$proof" ]; then
        if [ "$proved" = PASS ]; then
          echo "$id proved equivalent by $proof"
          proved_count=$((proved_count + 1))
        else
          echo "$id equivalence proof failed, see $builddir/proofs/$id.log"
          open=$((open + 1))
        fi
      elif grep -qE "^$id\b" dv/mutants_waived.list 2>/dev/null; then
        echo "$id waived: $(grep -E "^$id\b" dv/mutants_waived.list)"
      elif grep -qE "^$id\b" dv/mutants_open.list 2>/dev/null; then
        echo "$id open, listed in known issues: $(grep -E "^$id\b" dv/mutants_open.list)"
        listed=$((listed + 1))
      else
        open=$((open + 1))
      fi
      ;;
  esac
done <"$builddir/results.txt"
# Every selected row must have a result line.
rows=$(wc -l <"$builddir/results.txt")
expected=$(grep '^M[0-9]' "$table" | cut -f1 | while read -r id; do selected "$id" && echo "$id"; done | wc -l)
if [ "$rows" -ne "$expected" ]; then
  echo "FAIL mutants: $expected rows selected, $rows results"
  stale=$((stale + expected - rows))
fi
echo "mutants: $rows rows, $killed killed, $proved_count proved equivalent, $waived waived, $listed open and listed, $stale gone or not building, $open not killed and not listed"
[ "$open" -eq 0 ] && [ "$stale" -eq 0 ]
