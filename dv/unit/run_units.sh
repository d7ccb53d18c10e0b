#!/usr/bin/env bash
# Build and run the unit testbenches
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${LT_BUILD_DIR:-$root/build}/unit
jobs=${LT_JOBS:-2}
mkdir -p "$build"

# The benches and their pass lines are listed once, for this runner and the mutant runner
benches=dv/mutants/benches.list

# Simulator: Verilator by default, or the wrapper named in LT_SIM with its unit-build and unit-run modes.
# LT_VERILATOR_ARGS adds options to the Verilator build, LT_MAKEFLAGS sets its C++ optimization, and with
# LT_COVERAGE_DIR set each Verilator run writes its coverage data there.
sim=${LT_SIM:-}
makeflags=()
[ -n "${LT_MAKEFLAGS:-}" ] && makeflags=(-MAKEFLAGS "$LT_MAKEFLAGS")

passed=0
failed=0
while read -r name top list pass; do
  case "$name" in ''|'#'*) continue ;; esac
  echo "unit $name: building"
  if [ -n "$sim" ]; then
    built=0
    timeout 1200 "$sim" unit-build "$build/$name" "$top" -f "$list" < /dev/null > "$build/$name.build.log" 2>&1 \
      && built=1
  else
    built=0
    timeout 1200 verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
      --top-module "$top" -Mdir "$build/$name" -o sim "${makeflags[@]}" ${LT_VERILATOR_ARGS:-} -f "$list" \
      < /dev/null > "$build/$name.build.log" 2>&1 \
      && built=1
  fi
  if [ $built -eq 0 ]; then
    echo "unit $name: FAIL (build, see $build/$name.build.log)"
    tail -n 20 "$build/$name.build.log"
    failed=$((failed + 1))
    continue
  fi

  # Run it: the bench must finish and report no failure
  echo "unit $name: running"
  if [ -n "$sim" ]; then
    timeout 900 "$sim" unit-run "$build/$name" < /dev/null > "$build/$name.run.log" 2>&1
  else
    coverage=()
    [ -n "${LT_COVERAGE_DIR:-}" ] && coverage=(+verilator+coverage+file+"$LT_COVERAGE_DIR/unit.$name.dat")
    timeout 900 "$build/$name/sim" "${coverage[@]}" < /dev/null > "$build/$name.run.log" 2>&1
  fi
  status=$?
  if [ $status -eq 0 ] && ! grep -qE "FAIL|ERROR|Error|[1-9][0-9]* failed" "$build/$name.run.log" \
      && grep -qE "$pass" "$build/$name.run.log"; then
    echo "unit $name: PASS"
    passed=$((passed + 1))
  else
    echo "unit $name: FAIL (exit $status, see $build/$name.run.log)"
    grep -m 10 -E "FAIL|ERROR|Error" "$build/$name.run.log"
    failed=$((failed + 1))
  fi
done < "$benches"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
