#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test.
# Usage: scripts/mutant_run.sh BUILDDIR [ID ...]
# A mutant is killed when its test fails in simulation (a check, an assertion
# or the cycle watchdog). A build error or a wall-clock time-out is no kill.
# Each mutant builds only the sources of its unit test, on one core, and
# unchanged objects come from ccache when it is installed.
set -uo pipefail
builddir=$(realpath -m "$1")
shift
table=dv/mutants.tsv
root=$(pwd)
mkdir -p "$builddir"

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$builddir/$id/tree"
  rm -rf "$builddir/$id"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  if ! python3 "$root/scripts/mutant_apply.py" "$copy/$file" "$line" "$old" "$new" >/dev/null; then
    echo "$id GONE (line $line of $file changed)"
    return 0
  fi
  local log="$builddir/$id/test.log"
  (cd "$copy" && PK_BUILD_JOBS=1 timeout 1800 make test TEST="$test" SEED=1 BUILDDIR="$builddir/$id/build") >"$log" 2>&1
  local rc=$?
  local sim_log
  sim_log=$(ls "$builddir/$id/build/logs/"*.log 2>/dev/null | head -n 1)
  if [ $rc -eq 124 ]; then
    echo "$id TIMEOUT (no kill)"
  elif [ -n "$sim_log" ] && grep -qE "^FAIL [^ ]+: build failed|Exiting due to" "$sim_log"; then
    echo "$id BUILD-ERROR (no kill)"
  elif grep -rqE --include="*.log" "terminate called|Segmentation fault|bad_alloc" "$builddir/$id/build" 2>/dev/null &&
    ! grep -rqE --include="*.log" "Assertion failed|%Fatal|watchdog" "$builddir/$id/build" 2>/dev/null; then
    echo "$id CRASH (simulator died without a verdict, no kill)"
  elif [ $rc -ne 0 ]; then
    echo "$id KILLED by $test"
  else
    echo "$id SURVIVED $test"
  fi
}
export -f run_mutant
export builddir root

grep '^M[0-9]' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  if [ $# -gt 0 ] && [[ ! " $* " == *" $id "* ]]; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "${JOBS:-$(nproc)}" bash -c 'run_mutant "$@"' _ | sort >"$builddir/results.txt"

cat "$builddir/results.txt"
killed=$(grep -c KILLED "$builddir/results.txt" || true)
waived=$(grep -c '^M[0-9]' dv/mutants_waived.list 2>/dev/null || true)
if [ "$waived" -gt 2 ]; then
  echo "FAIL mutants: $waived waivers, at most 2 are allowed"
  exit 1
fi

# A survivor is waived, listed as open with its reason, or a failure.
open=0
listed=0
while read -r id verdict _; do
  case "$verdict" in
    KILLED | GONE | BUILD-ERROR) ;;
    *)
      proof=$(grep -E "^$id\b" dv/mutants_equivalent.list 2>/dev/null | awk '{print $2}')
      if [ -n "$proof" ]; then
        if "$proof" "$builddir/proofs" >"$builddir/$id/proof.log" 2>&1; then
          echo "$id proved equivalent by $proof"
        else
          echo "$id equivalence proof failed, see $builddir/$id/proof.log"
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
echo "mutants: $killed killed, $waived waived, $listed open and listed, $open not killed and not listed"
[ "$open" -eq 0 ]
