#!/usr/bin/env bash
# Runs the CI list with coverage and reports it: coverage.sh BUILD_DIR [run|report]
set -uo pipefail
dir=${1:?build directory}
mode=${2:-run}
builds=full,min
cd "$(dirname "$0")/.." || exit 1
case "$mode" in
  run | report) ;;
  *)
    echo "FAIL coverage: unknown mode $mode"
    exit 1
    ;;
esac

for tool in verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "FAIL coverage: $tool not found"; exit 1; }
done

# INSTRUMENTED RUN
# The same run decides the tests, so its tally stands beside the report.
test_rc=0
if [ "$mode" = run ]; then
  find "$dir" -path '*/coverage/*.dat' -delete 2>/dev/null
  COVERAGE=1 scripts/test.sh "$builds" "$dir" "" 1 ci
  test_rc=$?
fi

# MERGE
mapfile -t data < <(find "$dir" -path '*/coverage/*.dat' | LC_ALL=C sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL coverage: no data files under $dir"
  exit 1
fi
merged="$dir/coverage.dat"
verilator_coverage --write "$merged" "${data[@]}" || { echo "FAIL coverage: merge failed"; exit 1; }
rm -rf "$dir/annotated"
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 --annotate-points "$merged" >/dev/null ||
  { echo "FAIL coverage: annotation failed"; exit 1; }
echo "merged ${#data[@]} data files, annotated sources in $dir/annotated"

python3 -B scripts/coverage_report.py "$dir" "$builds" "$merged"
report_rc=$?
[ $test_rc -eq 0 ] || echo "FAIL coverage: the instrumented test run failed"
[ $test_rc -eq 0 ] && [ $report_rc -eq 0 ]
