#!/usr/bin/env bash
# Usage: coverage.sh BUILD_DIR [run|report]
set -uo pipefail
dir=${1:?build directory}
mode=${2:-run}
builds=full,min
target=90
cd "$(dirname "$0")/.." || exit 1

fail() {
  echo "FAIL coverage: $1"
  exit 1
}

[ "$mode" = run ] || [ "$mode" = report ] || fail "unknown mode $mode"
for tool in verilator_coverage lcov python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

# INSTRUMENTED RUN
# The same run decides the tests, so its tally stands beside the report.
test_rc=0
if [ "$mode" = run ]; then
  find "$dir" -path '*/coverage/*.dat' -delete 2>/dev/null
  COVERAGE=1 scripts/test.sh "$builds" "$dir" "" 1 ci
  test_rc=$?
fi

# MERGE AND ANNOTATE
mapfile -t data < <(find "$dir" -path '*/coverage/*.dat' | LC_ALL=C sort)
[ ${#data[@]} -gt 0 ] || fail "no data files under $dir"
merged=$dir/coverage.dat
verilator_coverage --write "$merged" "${data[@]}" || fail "merge failed"
rm -rf "$dir/annotated"
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 --annotate-points "$merged" >/dev/null ||
  fail "annotation failed"
verilator_coverage --write-info "$dir/coverage.info" "$merged" || fail "no trace file"
verilator_coverage --filter-type user --write-info "$dir/cover_points.info" "$merged" || fail "no cover point trace file"
echo "merged ${#data[@]} data files, annotated sources in $dir/annotated"

# RTL LINES AND BRANCHES
# lcov keeps the RTL files, and the filter merges the copies of a point that
# every build adds and removes the excluded lines before lcov counts again.
report_rc=0
lcov_options=(--rc branch_coverage=1)
rm -f "$dir/rtl_all.info" "$dir/rtl_kept.info" "$dir/rtl.info"
lcov "${lcov_options[@]}" --quiet --extract "$dir/coverage.info" 'rtl/*' --exclude 'rtl/common/macros/*' \
  --output-file "$dir/rtl_all.info" >/dev/null || fail "lcov cannot read $dir/coverage.info"
lcov "${lcov_options[@]}" --quiet --summary "$dir/cover_points.info" >/dev/null || fail "lcov cannot read $dir/cover_points.info"
python3 -B scripts/coverage_report.py filter "$dir" || report_rc=1
lcov "${lcov_options[@]}" --quiet --add-tracefile "$dir/rtl_kept.info" --output-file "$dir/rtl.info" >/dev/null ||
  fail "lcov cannot read the filtered trace"
lcov --list "$dir/rtl.info" "${lcov_options[@]}" || report_rc=1
if ! lcov --summary "$dir/rtl.info" "${lcov_options[@]}" --fail-under-lines $target --fail-under-branches $target; then
  echo "FAIL coverage: the total is under $target % of lines or of branches"
  report_rc=1
fi

# TESTS AND COVER POINTS
python3 -B scripts/coverage_report.py check "$dir" "$builds" $target || report_rc=1

[ $test_rc -eq 0 ] || echo "FAIL coverage: the instrumented test run failed"
[ $report_rc -eq 0 ] || echo "FAIL coverage: the report found problems"
[ $test_rc -eq 0 ] && [ $report_rc -eq 0 ] || exit 1
echo "PASS coverage"
