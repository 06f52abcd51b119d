#!/usr/bin/env bash
# Runs one test, or every test of a list, and prints the tally.
set -uo pipefail
builds=$1
builddir=$2
test=$3
seed=$4
list=$5

command -v verilator >/dev/null || { echo "FAIL test: verilator not found"; exit 1; }
command -v flock >/dev/null || { echo "FAIL test: flock not found"; exit 1; }

is_unit() {
  grep -qE "^$1[[:space:]]" dv/unit/units.list
}

run_one() {
  local build=$1 name=$2 seed=$3 log rc last
  log="$builddir/logs/$build-$name-$seed.log"
  mkdir -p "$builddir/logs"
  if is_unit "$name"; then
    timeout 3000 scripts/unit.sh "$name" "$builddir/$name" "$seed" >"$log" 2>&1
  else
    timeout 3000 dv/tb/run_top.sh "$builddir/top-$build" "$build" "$name" "$seed" >"$log" 2>&1
  fi
  rc=$?
  last=$(grep -E '^(PASS|FAIL)' "$log" | tail -n 1)
  if [ $rc -eq 0 ] && [ -n "$last" ] && ! grep -q '^FAIL' "$log"; then
    echo "PASS $name seed=$seed ($build) $(grep -m1 '^wall time' "$log")"
    return 0
  fi
  tail -n 30 "$log"
  echo "FAIL $name seed=$seed ($build): exit $rc, see $log"
  return 1
}

# A listed known failure is run and reported but does not fail the tally.
known() {
  grep -qE "^$1( |$)" dv/known_failures.list 2>/dev/null
}

# A list run gives each simulator build all the jobs and every other build one.
cores=$(nproc)
jobs=${JOBS:-$cores}

if [ -n "$test" ]; then
  export PK_BUILD_JOBS=${PK_BUILD_JOBS:-$cores}
  run_one "${builds%%,*}" "$test" "$seed"
  exit $?
fi

# SCHEDULE
# The simulator of each build is built first, with all jobs, while the unit
# tests start beside it on one core each. Top-level tests wait for their build
# under its lock, so they are queued last, the longest first so that the tail
# of the run stays short. The tests below took the most CPU time in the last
# measured run and lead in this order. The others follow by watchdog.
slowest="range_short poll_zero strobe_cross surplus_capped"
queue=()
units=()
tops=()
for build in ${builds//,/ }; do
  while read -r name tseed kinds listed; do
    case "$name" in '' | \#*) continue ;; esac
    [[ ",$kinds," == *",$list,"* ]] || continue
    [[ ",$listed," == *",$build,"* ]] || continue
    if is_unit "$name"; then
      units+=("$build $name $tseed")
    else
      tops+=("$build $name $tseed")
    fi
  done <dv/ci.list
done

for build in ${builds//,/ }; do
  printf '%s\n' "${tops[@]}" | grep -q "^$build " && queue+=("$build build 0")
done
mapfile -t tops < <(for entry in "${tops[@]}"; do
  set -- $entry
  rank=$(awk -v t="$2" '$1 == t { print $3 }' dv/tests.list)
  lead=1000000000
  for name in $slowest; do
    lead=$((lead - 1))
    [ "$name" = "$2" ] && rank=$lead
  done
  echo "$rank $entry"
done | sort -k1,1nr | cut -d' ' -f2-)
queue+=("${units[@]}" "${tops[@]}")

results="$builddir/results-${builds//,/-}-$list.txt"
mkdir -p "$builddir"
: >"$results"

export -f run_one is_unit
export builddir jobs
start=$(date +%s)
printf '%s\n' "${queue[@]}" |
  xargs -P "$jobs" -L 1 bash -c '
    if [ "$1" = build ]; then
      export PK_BUILD_JOBS=$jobs
      dv/tb/run_top.sh "$builddir/top-$0" "$0" build 0 >"$builddir/build-$0.log" 2>&1 ||
        { tail -n 30 "$builddir/build-$0.log"; echo "bad build-$0"; }
      grep "^build of" "$builddir/build-$0.log"
      exit 0
    fi
    export PK_BUILD_JOBS=1
    if run_one "$0" "$1" "$2"; then echo "ok $1 $0"; else echo "bad $1 $0"; fi' |
  tee -a "$results"

passed=0
failed=0
xfail=()
while read -r verdict name _; do
  case "$verdict" in
    ok) passed=$((passed + 1)) ;;
    bad)
      if known "$name"; then
        xfail+=("$name")
      else
        failed=$((failed + 1))
      fi
      ;;
  esac
done < <(grep -E '^(ok|bad) ' "$results")

if [ ${#xfail[@]} -gt 0 ]; then
  echo "known failures (dv/known_failures.list): ${xfail[*]}"
fi
echo "wall time $(($(date +%s) - start)) s with $jobs jobs on $cores cores"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
