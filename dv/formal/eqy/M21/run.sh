#!/usr/bin/env bash
# Usage: run.sh <build dir>
set -u
id=M21
top=pk_csr_check
source_file=rtl/units/pk_csr_check.v

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
work=$(realpath -m "${1:?build directory}")/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

# GOLD AND GATE COPIES
row=$(grep -P "^$id\t" "$root/dv/mutants.tsv")
if [ -z "$row" ]; then
  echo "FAIL $id: no row in dv/mutants.tsv"
  exit 1
fi
file=$(cut -f2 <<<"$row")
line=$(cut -f3 <<<"$row")
old=$(cut -f5 <<<"$row")
new=$(cut -f6 <<<"$row")
if [ "$file" != "$source_file" ]; then
  echo "FAIL $id: the row names $file, not $source_file"
  exit 1
fi
cp "$root/$file" "$work/gold/"
cp "$root/$file" "$work/gate/"
target="$work/gate/$(basename "$file")"
# A line that has moved since the draw is found by its text, as the mutant
# runner does, when that text occurs once in the file.
if [ "$(sed -n "${line}p" "$target")" != "$old" ]; then
  hits=$(grep -nFx -- "$old" "$target" | cut -d: -f1)
  if [ "$(printf '%s\n' "$hits" | grep -c .)" -ne 1 ]; then
    echo "FAIL $id: the old text of line $line of $file is gone or not unique"
    exit 1
  fi
  line=$hits
fi
python3 - "$target" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY
if cmp -s "$work/gold/$(basename "$file")" "$target"; then
  echo "FAIL $id: the mutant text left the file unchanged"
  exit 1
fi

# EQY CONFIGURATION
# The mutated minimum search is combinational, so the module is compared as it
# stands, every register matched by name. The RAM is read as a black box on
# both sides, because its inputs are compared and its outputs are taken as
# equal. The yosys SAT strategy is used, because the module splits into more
# than 2,000 partitions and an sby run for each of them takes half an hour.
{
  for side in gold gate; do
    echo "[$side]"
    echo "read_verilog -sv -lib $root/rtl/common/pk_ram_1r1w.v"
    echo "read_verilog -sv -I$root/rtl/include $work/$side/$(basename "$file")"
    echo "prep -top $top"
    echo "memory_map"
    echo
  done
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
} >"$work/check.eqy"

# PROOF
(cd "$work" && timeout 3000 eqy -j 2 -f check.eqy -d eqy) >"$work/eqy.log" 2>&1
if grep -q "DONE (PASS" "$work/eqy.log" && [ -f "$work/eqy/PASS" ]; then
  echo "PASS $id: equivalent to $top"
  exit 0
fi
echo "FAIL $id: equivalence not proved, see $work/eqy.log"
exit 1
