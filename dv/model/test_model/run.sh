#!/bin/bash
# Usage: run.sh <build dir> [seed]
set -u
build=${1:?build directory}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
model=$(dirname "$here")
mkdir -p "$build"

fail() {
  echo "FAIL test_model: $1"
  exit 1
}

compile() {
  local top=$1
  shift
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" -Mdir "$build/$top" "$@" >"$build/$top.compile.log" 2>&1 ||
    { cat "$build/$top.compile.log"; fail "compile of $top"; }
}

# Run a binary and require its own PASS line as well as a zero exit.
run() {
  local name=$1 log=$build/$1.log
  shift
  "$@" >"$log" 2>&1
  local status=$?
  grep -v '^- ' "$log"
  [ "$status" -eq 0 ] && grep -q '^PASS ' "$log" || fail "$name"
}

compile pk_ref_test "$model/pk_ref_pkg.sv" "$here/pk_ref_test.sv"
compile pk_sb_test "$model/pk_ref_pkg.sv" "$model/pk_sb.sv" "$here/pk_sb_test.sv"

run model_cases "$build/pk_ref_test/Vpk_ref_test"
run scoreboard_clean "$build/pk_sb_test/Vpk_sb_test" +seed="$seed" +fault=0
run scoreboard_bad_record "$build/pk_sb_test/Vpk_sb_test" +seed="$seed" +fault=1
run scoreboard_late_strobe "$build/pk_sb_test/Vpk_sb_test" +seed="$seed" +fault=2

echo "PASS test_model"
