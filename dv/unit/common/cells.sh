#!/usr/bin/env bash
# Usage: cells.sh BUILD_DIR
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:?build directory}
rtl=$root/rtl/common
inc=$root/rtl/include
mkdir -p "$build"
status=0

# LINT
# The RAM and FIFO cells are read at several sizes, so that both the flop and
# the tiled forms are checked.
log=$build/lint.log
: >"$log"
lint_ok=1
check() {
  "$@" >>"$log" 2>&1 || {
    echo "lint failed: $*" >>"$log"
    lint_ok=0
  }
}
cell() {
  local top=$1
  shift
  check verilator --lint-only -Wall -I"$inc" -y "$rtl" -y "$rtl/macros" --top-module "$top" "$@" "$rtl/$top.v"
}

for model in "$rtl"/macros/*.v; do
  check verilator --lint-only -Wall "$model"
done
cell pk_sync_bit
cell pk_sync_bit -GSTAGES=3
cell pk_hs_src
cell pk_hs_dst
for size in 16x8 64x64 1024x64 1024x128 256x64 512x64 4096x64 2048x64 1024x96 300x70 96x46 64x100 1x8; do
  cell pk_ram_1r1w -GDEPTH="${size%x*}" -GWIDTH="${size#*x}"
  cell pk_ram_1p -GDEPTH="${size%x*}" -GWIDTH="${size#*x}"
done
# Narrow writes, in flops and in tiles
cell pk_ram_1r1w -GDEPTH=16 -GWIDTH=8 -GWR_WIDTH=2
for size in 32x32 32x64 96x32; do
  cell pk_ram_1r1w -GDEPTH="${size%x*}" -GWIDTH="${size#*x}" -GWR_WIDTH=1 -GFLOP_BITS=0
done
for size in 1x8 5x7 32x16 32x17 31x40 40x75 64x64 65x64 512x64 100x100; do
  cell pk_fifo -GDEPTH="${size%x*}" -GWIDTH="${size#*x}"
done
for top in pk_ram_1r1w pk_ram_1p pk_fifo pk_sync_bit pk_hs_src pk_hs_dst; do
  check slang -q --top "$top" -I "$inc" "$rtl"/*.v "$rtl"/macros/*.v
done
for size in 300x70 4096x64 1x8; do
  for top in pk_ram_1r1w pk_ram_1p pk_fifo; do
    check slang -q --top "$top" -G DEPTH="${size%x*}" -G WIDTH="${size#*x}" -I "$inc" "$rtl"/*.v "$rtl"/macros/*.v
  done
done

if [ $lint_ok = 1 ]; then
  echo "PASS lint"
else
  grep -E "^(%|lint failed)" "$log" | head -20
  echo "FAIL lint: see $log"
  status=1
fi

# MACRO MAPPING
# Yosys reads the fake macros from their liberty as black boxes, not the
# models in rtl/common/macros, and must pick the listed tile for each size.
log=$build/synmap.log
: >"$log"
map_ok=1
libdir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
libs=$(ls "$libdir"/fakeregfile_*.lib "$libdir"/fakeram*.lib 2>/dev/null | tr '\n' ' ')
if [ -z "$libs" ]; then
  echo "no fake macro liberty in $libdir" | tee -a "$log"
  map_ok=0
fi
while [ -n "$libs" ] && read -r top depth width macro count params; do
  chparams="-chparam DEPTH $depth -chparam WIDTH $width"
  for param in $params; do
    chparams="$chparams -chparam ${param%=*} ${param#*=}"
  done
  stat=$(yosys -q -p "read_liberty -lib $libs; read_verilog -sv -I$inc $rtl/pk_ram_1r1w.v $rtl/pk_ram_1p.v \
    $rtl/pk_ram_tile_1r1w.v $rtl/pk_ram_tile_1r1w_mask.v $rtl/pk_ram_tile_1p.v $rtl/pk_fifo.v; \
    hierarchy -check -top $top $chparams; proc; flatten; opt -fast; \
    tee -o /dev/stdout stat" 2>&1)
  printf '== %s %s x %s %s\n%s\n' "$top" "$depth" "$width" "$params" "$stat" >>"$log"
  found=$(awk '$2 ~ /^fake/ { print $1, $2 }' <<<"$stat" | sort -u | paste -sd ' ')
  expected=$([ "$macro" = - ] || echo "$count $macro")
  if [ "$found" != "$expected" ]; then
    echo "synmap: $top $depth x $width $params gives '$found', expected '$expected'" | tee -a "$log"
    map_ok=0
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
pk_ram_1r1w 32   32   fakeregfile_32x46  1  WR_WIDTH=1 FLOP_BITS=0
pk_ram_1r1w 32   64   fakeregfile_32x46  2  WR_WIDTH=1 FLOP_BITS=0
pk_ram_1r1w 32   32   -                  0  WR_WIDTH=1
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

if [ $map_ok = 1 ]; then
  echo "PASS synmap"
else
  echo "FAIL synmap: see $log"
  status=1
fi
exit $status
