#!/usr/bin/env bash
# Verilator -Wall and slang on one build of the block.
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"

for tool in verilator slang; do
  command -v "$tool" >/dev/null || { echo "FAIL lint: $tool not found"; exit 1; }
done

status=0

# VERILATOR
if verilator --lint-only -Wall --top-module pk_top \
    rtl/lint/waivers.vlt -f "rtl/pk_$build.f" >"$out/verilator.log" 2>&1; then
  echo "PASS lint verilator ($build)"
else
  cat "$out/verilator.log"
  echo "FAIL lint verilator ($build)"
  status=1
fi

# SLANG
if slang --top pk_top -f "rtl/pk_$build.f" >"$out/slang.log" 2>&1; then
  echo "PASS lint slang ($build)"
else
  cat "$out/slang.log"
  echo "FAIL lint slang ($build)"
  status=1
fi

exit $status
