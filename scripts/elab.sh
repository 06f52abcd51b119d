#!/usr/bin/env bash
# Yosys reads the whole design and rejects latches, loops and driver faults.
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
command -v yosys >/dev/null || { echo "FAIL elab: yosys not found"; exit 1; }

cat >"$out/elab.ys" <<YS
read_slang --top pk_top -f rtl/pk_$build.f
hierarchy -check -top pk_top
proc
flatten
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
opt_clean
check -assert
stat
YS

if yosys -q -l "$out/elab.log" -s "$out/elab.ys" >/dev/null 2>&1; then
  echo "PASS elab ($build)"
else
  tail -n 40 "$out/elab.log"
  echo "FAIL elab ($build)"
  exit 1
fi
