#!/usr/bin/env bash
# Builds and runs one unit test of dv/unit/units.list: unit.sh TEST BUILD_DIR SEED
set -uo pipefail
test=${1:?test name}
out=$(realpath -m "${2:?build directory}")
seed=${3:-1}
list=dv/unit/units.list
cd "$(dirname "$0")/.." || exit 1
mkdir -p "$out"

command -v verilator >/dev/null || { echo "FAIL $test: verilator not found"; exit 1; }

# Each Verilator build compiles with this many jobs. scripts/test.sh sets it
# from the cores it leaves to each test.
build_jobs=${PK_BUILD_JOBS:-$(nproc)}
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
base_opts=(--binary --timing --assert --timescale 1ns/1ps -Irtl/include
  -y rtl/units -y rtl/common -y rtl/common/macros)
warn_opts=(-Wno-fatal -Wno-lint -Wno-style)

failed=()
lines=0

# A build is reused only while every source it can read is unchanged.
sources=$(find rtl dv -type f \( -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' \) |
  LC_ALL=C sort | xargs cat | md5sum | cut -c1-8)

# CASES OF ONE SIMULATION LINE
run_sim() {
  local index=$1 top=$2 results=$3
  shift 3
  local files=() opts=() plus=() warn=("${warn_opts[@]}") item
  for item in "$@"; do
    case "$item" in
      +*) plus+=("$item") ;;
      -*) opts+=("$item") ;;
      */*) files+=("$item") ;;
      *) opts+=("$item") ;;
    esac
  done
  printf '%s\n' "${opts[@]}" | grep -q '^-W' && warn=()
  if [ "${COVERAGE:-0}" = 1 ]; then
    opts+=(--coverage-line --coverage-user)
  fi

  # Lines with the same sources and options share one build.
  local key obj
  key=$(printf '%s\n' "$sources" "$top" "${opts[@]}" "${files[@]}" | md5sum | cut -c1-8)
  obj="$out/$top-$key"
  if [ ! -f "$obj/built" ]; then
    rm -rf "$obj"
    mkdir -p "$obj"
    if ! verilator "${base_opts[@]}" "${warn[@]}" "${opts[@]}" -j "$build_jobs" \
      -DPK_TEST_NAME="\"${results%%,*}\"" --top-module "$top" -Mdir "$obj" -o sim \
      "${files[@]}" >"$obj/build.log" 2>&1; then
      tail -n 30 "$obj/build.log"
      echo "FAIL $test: build failed, see $obj/build.log"
      failed+=("$top")
      return
    fi
    touch "$obj/built"
  fi

  local name log rc label coverage
  for name in ${results//,/ }; do
    label="$test $name${plus[*]:+ ${plus[*]}}"
    log="$out/$index-$name.log"
    coverage=()
    if [ "${COVERAGE:-0}" = 1 ]; then
      mkdir -p "$out/coverage"
      coverage=(+verilator+coverage+file+"$out/coverage/$index-$name.dat")
    fi
    "$obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" +SEED="$seed" \
      +TEST="$name" "${plus[@]}" "${coverage[@]}" >"$log" 2>&1
    rc=$?
    cat "$log"
    if [ $rc -eq 0 ] && grep -qE "^PASS $name( |$)" "$log" &&
      ! grep -qE '^FAIL |%Error|Assertion failed' "$log"; then
      echo "$label: passed"
    else
      echo "$label: failed (exit $rc), see $log"
      failed+=("$name")
    fi
  done
}

# VERILATOR LINT
run_lint() {
  local index=$1 top=$2 log="$out/$1-lint.log"
  shift 3
  if verilator --lint-only -Wall -Irtl/include -y rtl/units -y rtl/common -y rtl/common/macros \
    --top-module "$top" "$@" >"$log" 2>&1; then
    echo "$test lint $top: passed"
  else
    cat "$log"
    echo "$test lint $top: failed, see $log"
    failed+=("lint")
  fi
}

# SCRIPT WITH ITS OWN RESULT LINES
run_script() {
  local index=$1 script=$2 results=$3 log="$out/$1-script.log" name rc
  "$script" "$out/$index-script" "$seed" >"$log" 2>&1
  rc=$?
  cat "$log"
  for name in ${results//,/ }; do
    if [ $rc -eq 0 ] && grep -qE "^PASS $name( |$)" "$log" && ! grep -q '^FAIL ' "$log"; then
      echo "$test $name: passed"
    else
      echo "$test $name: failed (exit $rc), see $log"
      failed+=("$name")
    fi
  done
}

while read -r name kind top results rest; do
  [ "$name" = "$test" ] || continue
  lines=$((lines + 1))
  # shellcheck disable=SC2086
  case "$kind" in
    sim) run_sim "$lines" "$top" "$results" $rest ;;
    lint) run_lint "$lines" "$top" "$results" $rest ;;
    script) run_script "$lines" "$top" "$results" ;;
    *)
      echo "FAIL $test: unknown kind $kind in $list"
      exit 1
      ;;
  esac
done < <(grep -vE '^[[:space:]]*(#|$)' "$list")

if [ $lines -eq 0 ]; then
  echo "FAIL $test: not in $list"
  exit 1
fi
if [ ${#failed[@]} -gt 0 ]; then
  echo "FAIL $test: ${failed[*]}"
  exit 1
fi
echo "PASS $test"
