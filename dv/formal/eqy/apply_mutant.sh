#!/usr/bin/env bash
# Gold and gate copies of the file that a row of dv/mutants.tsv names, with the
# row applied to the gate copy: apply_mutant.sh ID WORK_DIR [TOP]
# With TOP, the row must name the file of that module.
# Prints the file's path in the tree, or a FAIL line and exits 1.
set -u
id=${1:?mutant id}
work=${2:?work directory}
top=${3:-}
root=$(cd "$(dirname "$0")/../../.." && pwd)

row=$(grep -P "^$id\t" "$root/dv/mutants.tsv")
if [ -z "$row" ]; then
  echo "FAIL $id: no row in dv/mutants.tsv"
  exit 1
fi
file=$(cut -f2 <<<"$row")
if [ -n "$top" ] && [ "$(basename "$file" .v)" != "$top" ]; then
  echo "FAIL $id: the row names $file, not the module $top"
  exit 1
fi
line=$(cut -f3 <<<"$row")
old=$(cut -f5 <<<"$row")
new=$(cut -f6 <<<"$row")
mkdir -p "$work/gold" "$work/gate"
cp "$root/$file" "$work/gold/"
cp "$root/$file" "$work/gate/"
target="$work/gate/$(basename "$file")"

if ! python3 "$root/scripts/mutant_apply.py" "$target" "$line" "$old" "$new" >/dev/null; then
  echo "FAIL $id: the old text of line $line of $file is gone or not unique"
  exit 1
fi
if cmp -s "$work/gold/$(basename "$file")" "$target"; then
  echo "FAIL $id: the mutant text left the file unchanged"
  exit 1
fi
echo "$file"
