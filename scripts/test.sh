#!/usr/bin/env bash
# Runs one test, or every test of a list, and prints the tally.
set -uo pipefail
build=$1
builddir=$2
test=$3
seed=$4
list=$5

command -v verilator >/dev/null || { echo "FAIL test: verilator not found"; exit 1; }

run_one() {
  local name=$1 seed=$2 log
  log="$builddir/logs/$build-$name-$seed.log"
  mkdir -p "$builddir/logs"
  if grep -qE "^$name[[:space:]]" dv/unit/units.list; then
    timeout 3000 scripts/unit.sh "$name" "$builddir/$name" "$seed" >"$log" 2>&1
  else
    timeout 3000 dv/tb/run_top.sh "$builddir/top-$build" "$build" "$name" "$seed" >"$log" 2>&1
  fi
  local rc=$?
  local last
  last=$(grep -E '^(PASS|FAIL)' "$log" | tail -n 1)
  if [ $rc -eq 0 ] && [ -n "$last" ] && ! grep -q '^FAIL' "$log"; then
    echo "PASS $name seed=$seed ($build)"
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

if [ -n "$test" ]; then
  run_one "$test" "$seed"
  exit $?
fi

export -f run_one
export build builddir

# The list runs in parallel, one test a job. Top-level tests share one
# simulator build, so the first of them runs in the first wave and builds it,
# and the others follow in a second wave.
results="$builddir/results-$build-$list.txt"
mkdir -p "$builddir"
: >"$results"
wave1=()
wave2=()
first_top=1
while read -r name tseed kinds builds; do
  case "$name" in ''|\#*) continue ;; esac
  [[ ",$kinds," == *",$list,"* ]] || continue
  [[ ",$builds," == *",$build,"* ]] || continue
  if grep -qE "^$name[[:space:]]" dv/unit/units.list; then
    wave1+=("$name $tseed")
  elif [ $first_top -eq 1 ]; then
    wave1+=("$name $tseed")
    first_top=0
  else
    wave2+=("$name $tseed")
  fi
done < dv/ci.list

for wave in wave1 wave2; do
  declare -n entries=$wave
  [ ${#entries[@]} -gt 0 ] || continue
  printf '%s\n' "${entries[@]}" |
    xargs -P "${JOBS:-4}" -L 1 bash -c 'if run_one "$0" "$1"; then echo "ok $0"; else echo "bad $0"; fi' |
    tee -a "$results"
done

passed=0
failed=0
xfail=()
while read -r verdict name; do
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
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
