#!/usr/bin/env bash
# Line, branch and cover point coverage in Verilator
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=${LT_BUILD_DIR:-$root/build}/coverage
list=${LT_COVERAGE_LIST:-dv/coverage/coverage.list}
data=$build/data
start=$(date +%s)
status=0
passed=0
failed=0

command -v verilator_coverage > /dev/null 2>&1 || { echo "coverage: verilator_coverage not found"; echo "0 passed, 1 failed"; exit 1; }
rm -rf "$data" "$build/merged.dat" "$build/merged.info" "$build/uncovered.txt"
mkdir -p "$data"
export LT_VERILATOR_ARGS="--coverage-line --coverage-user dv/coverage/coverage.vlt"
export LT_COVERAGE_DIR=$data

# Add the counts of one runner to the totals
count() {
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$1" | tail -n 1)
  if [ -z "$line" ]; then
    failed=$((failed + 1))
    return
  fi
  passed=$((passed + $(echo "$line" | awk '{print $1}')))
  failed=$((failed + $(echo "$line" | awk '{print $3}')))
}

# Run the unit testbenches on two threads beside the top-level build, which is longer
echo "coverage: unit testbenches in the background, log in $build/units.log"
LT_BUILD_DIR=$build LT_JOBS=2 LT_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  bash dv/unit/run_units.sh > "$build/units.log" 2>&1 &
units=$!

# Run the top-level list, one configuration built at a time
echo "coverage: top-level list $list"
LT_BUILD_DIR=$build LT_TEST_LIST=$list LT_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  bash dv/run_tests.sh 2>&1 | tee "$build/top.log"
count "$build/top.log"

# Collect the unit testbenches
wait "$units"
cat "$build/units.log"
count "$build/units.log"
echo "coverage: tests done after $(( $(date +%s) - start ))s"

# Merge the data of every run and write it as lcov
shopt -s nullglob
files=("$data"/*.dat)
echo "coverage: merging ${#files[@]} data files"
if [ ${#files[@]} -eq 0 ] \
    || ! verilator_coverage --write "$build/merged.dat" "${files[@]}" \
    || ! verilator_coverage --write-info "$build/merged.info" "$build/merged.dat"; then
  echo "coverage: FAIL, no merged coverage data"
  status=1
fi

# Compute the figures and check the targets and the cover points
if python3 dv/coverage/coverage_report.py --data "$build/merged.dat" --info "$build/merged.info" \
    --exclusions dv/coverage/exclusions.list --cover-points dv/coverage/cover_points.list \
    --known-misses dv/coverage/cover_points_known.list \
    --report "$build/uncovered.txt"; then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi

echo "coverage: took $(( $(date +%s) - start ))s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$status" -eq 0 ]
