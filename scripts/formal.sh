#!/usr/bin/env bash
# Runs every proof under dv/formal (each task of each .sby, the eqy folder
# aside) with a job limit: formal.sh BUILD_DIR
set -uo pipefail
out=$(realpath -m "${1:?build directory}")
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-1800}
cd "$(dirname "$0")/.." || exit 1

command -v sby >/dev/null || { echo "FAIL formal: sby not found"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# PROOF LIST
proofs=()
while read -r file; do
  tasks=$(sby --dumptasks "$file") || { echo "FAIL formal: cannot read $file"; exit 1; }
  if [ -z "$tasks" ]; then
    proofs+=("$file:")
  else
    for task in $tasks; do proofs+=("$file:$task"); done
  fi
done < <(find dv/formal -name '*.sby' -not -path 'dv/formal/eqy/*' | LC_ALL=C sort)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  exit 1
fi

run_proof() {
  local file=${1%%:*} task=${1#*:} name start verdict
  name=$(basename "$file" .sby)${task:+_$task}
  start=$(date +%s)
  (cd "$(dirname "$file")" && timeout "$limit" sby -f "$(basename "$file")" $task -d "$out/$name") \
    >"$out/$name.log" 2>&1
  if grep -q "DONE (PASS" "$out/$name.log" && [ -f "$out/$name/PASS" ]; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  echo "$verdict $name ($(($(date +%s) - start)) s), see $out/$name.log"
}
export -f run_proof
export out limit

printf '%s\0' "${proofs[@]}" | xargs -0 -n 1 -P "$jobs" bash -c 'run_proof "$1"' _ |
  tee "$out/results.txt"

total=$(wc -l <"$out/results.txt")
passed=$(grep -c '^PASS ' "$out/results.txt")
echo "formal: $passed of ${#proofs[@]} proofs passed"
[ "$total" -eq "${#proofs[@]}" ] && [ "$passed" -eq "${#proofs[@]}" ]
