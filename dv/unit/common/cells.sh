#!/usr/bin/env bash
# Lints the common cells and checks their macro mapping: cells.sh BUILD_DIR
#
#   lint    verilator --lint-only -Wall and slang on every cell and macro model,
#           the RAM and FIFO cells at several sizes (flop and tiled paths)
#   synmap  yosys elaborates the RAM cells and the large FIFO at the project's
#           sizes with the ASAP7 fake macros read from their liberty as
#           blackboxes (the models in rtl/common/macros are not read) and checks
#           the tile type and count of each
#   fifo_bmc  sby on pk_fifo in its RAM form: count, in_ready and out_valid
#           proved for every cycle (abc pdr), word order and data for 15 cycles
#           after reset, and a cover of a word that passes through the RAM
set -u
HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
ROOT="$(cd "$HERE/../../.." && pwd)"
BUILD="${1:?build directory}"
mkdir -p "$BUILD"

RTL="$ROOT/rtl/common"
INC="$ROOT/rtl/include"

pass=0
fail=0
results=()

record() {  # name, status line
    results+=("$2")
    case "$2" in
        PASS*) pass=$((pass + 1)) ;;
        *) fail=$((fail + 1)) ;;
    esac
}

# ---------------------------------------------------------------- lint
lint() {
    local log="$BUILD/lint.log" bad=0
    : > "$log"
    vl() {  # top, params...
        local top=$1; shift
        if ! verilator --lint-only -Wall -I"$INC" -y "$RTL" -y "$RTL/macros" \
                --top-module "$top" "$@" "$RTL/$top.v" >> "$log" 2>&1; then
            echo "lint: verilator $top $*" >> "$log"; bad=1
        fi
    }
    for f in "$RTL"/macros/*.v; do
        verilator --lint-only -Wall "$f" >> "$log" 2>&1 || { echo "lint: verilator $f" >> "$log"; bad=1; }
    done
    vl pk_sync_bit
    vl pk_sync_bit -GSTAGES=3
    vl pk_hs_src
    vl pk_hs_dst
    for p in "16 8" "64 64" "1024 64" "1024 128" "256 64" "512 64" "4096 64" "2048 64" \
             "1024 96" "300 70" "96 46" "64 100" "1 8"; do
        set -- $p
        vl pk_ram_1r1w -GDEPTH=$1 -GWIDTH=$2
        vl pk_ram_1p -GDEPTH=$1 -GWIDTH=$2
    done
    for p in "1 8" "5 7" "32 16" "32 17" "31 40" "40 75" "64 64" "65 64" "512 64" "100 100"; do
        set -- $p
        vl pk_fifo -GDEPTH=$1 -GWIDTH=$2
    done
    if command -v slang > /dev/null; then
        for top in pk_ram_1r1w pk_ram_1p pk_fifo pk_sync_bit pk_hs_src pk_hs_dst; do
            slang -q --top "$top" -I "$INC" "$RTL"/*.v "$RTL"/macros/*.v >> "$log" 2>&1 \
                || { echo "lint: slang $top" >> "$log"; bad=1; }
        done
        for p in "300 70" "4096 64" "1 8"; do
            set -- $p
            for top in pk_ram_1r1w pk_ram_1p pk_fifo; do
                slang -q --top "$top" -G DEPTH=$1 -G WIDTH=$2 -I "$INC" "$RTL"/*.v "$RTL"/macros/*.v \
                    >> "$log" 2>&1 || { echo "lint: slang $top $p" >> "$log"; bad=1; }
            done
        done
    else
        echo "lint: slang not found" >> "$log"; bad=1
    fi
    if [ $bad = 0 ]; then
        echo "PASS lint" | tee -a "$log"
        record lint "PASS lint"
    else
        echo "FAIL lint: see $log" | tee -a "$log"
        grep -E "^(%|lint:)" "$log" | head -20
        record lint "FAIL lint: see $log"
    fi
}

# ---------------------------------------------------------------- synmap
synmap() {
    local log="$BUILD/synmap.log" bad=0 lib libs="" out
    local libdir="${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM"
    : > "$log"
    for lib in "$libdir"/fakeregfile_*.lib "$libdir"/fakeram*.lib; do
        [ -f "$lib" ] && libs="$libs $lib"
    done
    if [ -z "$libs" ] || ! command -v yosys > /dev/null; then
        echo "FAIL synmap: yosys or the ASAP7 fake macro liberty ($libdir) not found" | tee -a "$log"
        record synmap "FAIL synmap: yosys or liberty not found"
        return
    fi
    # top depth width expected-macro expected-count
    while read -r top d w macro n; do
        out=$(yosys -q -p "read_liberty -lib $libs; read_verilog -sv -I$INC $RTL/pk_ram_1r1w.v \
                $RTL/pk_ram_1p.v $RTL/pk_ram_tile_1r1w.v $RTL/pk_ram_tile_1p.v $RTL/pk_fifo.v; \
                hierarchy -check -top $top -chparam DEPTH $d -chparam WIDTH $w; proc; flatten; \
                opt -fast; tee -o /dev/stdout stat" 2>&1)
        echo "== $top $d x $w" >> "$log"
        echo "$out" >> "$log"
        got=$(echo "$out" | awk -v m="$macro" '$2 == m { print $1 }' | head -1)
        others=$(echo "$out" | awk -v m="$macro" '$2 ~ /^fake/ && $2 != m' | wc -l)
        if [ "$macro" = "-" ]; then
            [ "$(echo "$out" | grep -c ' fake')" = 0 ] || { echo "synmap: $top $d x $w has macros" >> "$log"; bad=1; }
        elif [ "$got" != "$n" ] || [ "$others" != 0 ]; then
            echo "synmap: $top $d x $w: $macro x ${got:-0}, expected $n" | tee -a "$log"
            bad=1
        fi
    done <<'LIST'
pk_ram_1r1w 1024 64   fakeregfile_128x64 8
pk_ram_1r1w 1024 128  fakeregfile_128x64 16
pk_ram_1r1w 256  64   fakeregfile_128x64 2
pk_ram_1r1w 4096 64   fakeregfile_128x64 32
pk_ram_1r1w 2048 64   fakeregfile_128x64 16
pk_ram_1r1w 96   46   fakeregfile_32x46  3
pk_ram_1r1w 64   100  fakeregfile_64x64  2
pk_ram_1r1w 64   64   -                  0
pk_fifo     512  64   fakeregfile_128x64 4
pk_fifo     256  8    fakeregfile_128x64 2
pk_fifo     64   64   fakeregfile_64x64  1
pk_fifo     40   75   fakeregfile_32x46  4
pk_fifo     40   55   fakeregfile_64x64  1
pk_fifo     32   22   fakeregfile_32x46  1
pk_fifo     32   17   fakeregfile_32x46  1
pk_fifo     32   16   -                  0
pk_fifo     31   40   -                  0
pk_fifo     16   62   -                  0
pk_ram_1p   1024 128  fakeram_256x128    4
pk_ram_1p   256  64   fakeram_256x64     1
pk_ram_1p   1024 96   fakeram7_256x32    12
pk_ram_1p   8    8    -                  0
LIST
    if [ $bad = 0 ]; then
        echo "PASS synmap" | tee -a "$log"
        record synmap "PASS synmap"
    else
        echo "FAIL synmap: see $log"
        record synmap "FAIL synmap: see $log"
    fi
}

# ---------------------------------------------------------------- fifo_bmc
fifo_bmc() {
    local log="$BUILD/fifo_bmc.log" work task bad=0
    work="$(realpath -m "$BUILD")/fifo_bmc"
    : > "$log"
    if ! command -v sby > /dev/null; then
        echo "FAIL fifo_bmc: sby not found" | tee -a "$log"
        record fifo_bmc "FAIL fifo_bmc: sby not found"
        return
    fi
    rm -rf "$work"
    for task in control bmc cover; do
        (cd "$HERE" && timeout 900 sby -f fifo_bmc.sby -d "$work/$task" "$task") >> "$log" 2>&1
        [ -f "$work/$task/PASS" ] || { echo "fifo_bmc: $task did not pass" >> "$log"; bad=1; }
    done
    if [ $bad = 0 ]; then
        echo "PASS fifo_bmc" | tee -a "$log"
        record fifo_bmc "PASS fifo_bmc"
    else
        echo "FAIL fifo_bmc: see $log"
        record fifo_bmc "FAIL fifo_bmc: see $log"
    fi
}

lint
synmap
fifo_bmc

[ $fail -eq 0 ]
