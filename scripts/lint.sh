#!/usr/bin/env bash
# Verilator -Wall, slang and the Verible format check on one build of the block.
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"

for tool in verilator slang verible-verilog-format; do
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

# FORMAT
# Every Verilog file the build reads, following nested file lists, and the
# includes of the common cells. Verible checks one file per call.
rtl_files() {
  local list=$1 line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      -f\ *) rtl_files "${line#-f }" ;;
      *.v) echo "$line" ;;
    esac
  done <"$list"
}

: >"$out/format.log"
files=$( (rtl_files "rtl/pk_$build.f"; echo rtl/pk_top.v; ls rtl/common/*.vh) | sort -u)
off=0
for f in $files; do
  if [ ! -f "$f" ]; then
    echo "$f: listed but missing"
    off=1
  elif ! verible-verilog-format --verify "$f" >>"$out/format.log" 2>&1; then
    echo "$f: not in Verible format (run verible-verilog-format --inplace $f)"
    off=1
  fi
done
if [ $off -eq 0 ] && [ -n "$files" ]; then
  echo "PASS lint format ($build, $(echo "$files" | wc -l) files)"
else
  echo "FAIL lint format ($build)"
  status=1
fi

exit $status
