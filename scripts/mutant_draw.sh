#!/usr/bin/env bash
# Draws mutant lines of one unit with shuf and appends them to the mutant table.
# Usage: scripts/mutant_draw.sh UNIT COUNT SEED
set -euo pipefail
unit=$1
count=$2
seed=$3
table=dv/mutants.tsv

if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs (mutants). Each row is applied to a copy of the tree by scripts/mutant_run.sh, never to the design itself." >"$table"
  printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >>"$table"
fi

# CANDIDATES
# A line qualifies when one operator of the fixed list applies to it.
candidates=$(mktemp)
for file in rtl/units/pk_"$unit".v rtl/units/pk_"$unit"_*.v; do
  [ -f "$file" ] || continue
  grep -nE "==|!=|&&|\|\||[^<>=!] [-+<>] |>=|1'b[01]| [&|] |~[a-z(]|![a-z(]" "$file" |
    grep -vE '^[0-9]+:\s*(//|`|input|output|parameter|localparam|module|wire|reg)' |
    grep -vE 'assert|cover|\$display|\$fatal' |
    sed "s|^|$file:|" >>"$candidates" || true
done

control=$(mktemp)
data=$(mktemp)
grep -E '\bif\b|\bcase\b|state|valid|ready|start|done|_en\b|\?' "$candidates" >"$control" || true
grep -vE '\bif\b|\bcase\b|state|valid|ready|start|done|_en\b|\?' "$candidates" >"$data" || true

n_control=$((count / 2))
n_data=$((count - n_control))

# Rows leave the table when their line is gone, so a new id follows the
# highest one in use rather than the row count.
max_id() {
  local max
  max=$(grep -oE '^M[0-9]+' "$table" | tr -d M | sed 's/^0*//' | sort -n | tail -n 1 || true)
  echo "${max:-0}"
}
next_id=$(($(max_id) + 1))

# DRAW
draw() {
  local pool=$1 n=$2 class=$3
  shuf -n "$n" --random-source=<(yes "$seed") "$pool" | while IFS= read -r entry; do
    local file=${entry%%:*}
    local rest=${entry#*:}
    local line=${rest%%:*}
    local text=${rest#*:}
    local new
    new=$(python3 scripts/mutant_op.py "$text" "$line") || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$class" \
      "$text" "$new" "unit_$unit" >>"$table"
    next_id=$((next_id + 1))
  done
}
draw "$control" "$n_control" control
next_id=$(($(max_id) + 1))
draw "$data" "$n_data" data
rm -f "$candidates" "$control" "$data"
