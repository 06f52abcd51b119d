#!/usr/bin/env bash
# Usage: run_top.sh <build dir> <full|min|gate> <test> <seed>
set -u
build=${1:?build directory}
variant=${2:-full}
test=${3:?test name}
seed=${4:-1}

cd "$(dirname "$0")/../.." || exit 1
root=$(pwd)
TIMEFORMAT="%U s user, %S s system"

# WATCHDOG FROM THE TEST LIST
# The test name "build" only builds the simulator.
watchdog=$(awk -v t="$test" '$1 == t { print $3 }' dv/tests.list)
if [ -z "$watchdog" ] && [ "$test" != build ]; then
  echo "FAIL $test: not in dv/tests.list"
  exit 1
fi

# SOURCES
checkers="dv/checkers/*.sv"
netlist=""
case "$variant" in
  full) params="" ;;
  min) params="-GNOTICE_EN=0 -GSTAT_EN=0 -GROGUE_EN=0" ;;
  gate)
    # The synthesized full build replaces the RTL. Only the checker bound to the
    # ports of pk_top applies, because the others bind to units that the flat
    # netlist no longer has.
    netlist=${NETLIST:-$build/synth/flow/results/asap7/pk_top/base/1_2_yosys.v}
    if [ ! -s "$netlist" ]; then
      echo "FAIL $test: no netlist at $netlist (run make synth)"
      exit 1
    fi
    # Verilator builds the copy of the netlist with the cell models in place.
    flat=$(scripts/gate_cells.sh verilator "$netlist" "$build/obj_gate/cells") || {
      echo "$flat"
      echo "FAIL $test: cell models"
      exit 1
    }
    netlist=$flat
    # The flat model is compiled at -O1. -O0 builds faster but runs strobe_short
    # about 2.6 times slower, -O2 builds slower again.
    params="-DPK_GATE -MAKEFLAGS OPT_FAST=-O1"
    checkers="dv/checkers/pk_inv_chk.sv"
    ;;
  *)
    echo "FAIL $test: unknown build $variant"
    exit 1
    ;;
esac
rtl_files="-f rtl/pk_$variant.f"
[ -z "$netlist" ] || rtl_files="$netlist rtl/common/macros/*.v"
tb_files="dv/model/pk_ref_pkg.sv dv/model/pk_sb.sv dv/tb/pk_tb_pkg.sv dv/tb/pk_axil_bfm.sv dv/tb/pk_stream_src.sv dv/tb/pk_framer_sink.sv
  dv/tb/pk_onu_pop.sv dv/tb/pk_brx_model.sv $checkers dv/tb/tb_top.sv"

# BUILD, ONLY WHEN A SOURCE OR AN OPTION HAS CHANGED
# Tests of one build share the binary. The first to arrive builds it under the
# lock while the others wait.
obj="$build/obj_$variant"
binary="$obj/Vtb_top"
options="--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps
  --top-module tb_top -Irtl/include -Idv/tests -Idv/tb $params
  --x-initial unique --x-assign unique --output-split-cfuncs 2000"
# The RTL builds compile every generated file on its own, so that cxx_front.sh
# can build the files of the test processes without optimization.
front=ccache
if [ "$variant" != gate ]; then
  options="$options --output-groups 0 -MAKEFLAGS OPT_FAST=-O2"
  front="$root/dv/tb/cxx_front.sh"
fi
if [ "${COVERAGE:-0}" = 1 ]; then
  options="$options --coverage-line --coverage-user"
fi
mkdir -p "$obj"
exec 9>"$obj/lock"
flock 9
newer=$(find rtl dv/model dv/tb dv/checkers dv/tests $netlist -newer "$binary" -type f \
  \( -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' -o -name '*.f' \) 2>/dev/null | head -1)
stamp="$options${netlist:+ $netlist}"
if [ ! -x "$binary" ] || [ -n "$newer" ] || [ "$(cat "$obj/options" 2>/dev/null)" != "$stamp" ]; then
  rm -f "$binary"
  # The binary takes the time the build started, so a source edited during
  # the build is newer than it and is built next time.
  touch "$obj/started"
  if command -v ccache >/dev/null; then
    export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  else
    [ "$front" = ccache ] && front=""
  fi
  export OBJCACHE=$front
  build_start=$SECONDS
  # shellcheck disable=SC2086
  if ! { time verilator $options -Mdir "$obj" -j "${PK_BUILD_JOBS:-$(nproc)}" $rtl_files $tb_files \
    >"$obj/build.log" 2>&1; } 2>"$obj/build.cpu"; then
    tail -30 "$obj/build.log"
    echo "FAIL $test: build failed (see $obj/build.log)"
    exit 1
  fi
  echo "build of $variant: wall time $((SECONDS - build_start)) s, cpu time $(cat "$obj/build.cpu")"
  touch -r "$obj/started" "$binary"
  echo "$stamp" >"$obj/options"
fi
flock -u 9
if [ "$test" = build ]; then
  echo "PASS build ($variant)"
  exit 0
fi

# RUN
log="$build/${test}_${variant}_${seed}.log"
start=$SECONDS
coverage=()
if [ "${COVERAGE:-0}" = 1 ]; then
  mkdir -p "$build/coverage"
  coverage=(+verilator+coverage+file+"$build/coverage/${test}_${variant}_${seed}.dat")
fi
{ time "$binary" +TEST="$test" +SEED="$seed" +WATCHDOG="$watchdog" "${coverage[@]}" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1; } 2>"$log.cpu"
status=$?
grep -v -E '^(PASS|FAIL) ' "$log" | tail -60
echo "wall time $((SECONDS - start)) s, cpu time $(cat "$log.cpu")"
result=$(grep -E "^(PASS|FAIL) $test" "$log" | tail -1)
if [ -z "$result" ]; then
  echo "FAIL $test: simulation ended without a result (exit $status)"
  exit 1
fi
echo "$result"
[[ "$result" == PASS* ]] || exit 1
if [ "$status" -ne 0 ]; then
  echo "FAIL $test: exit status $status after PASS"
  exit 1
fi
