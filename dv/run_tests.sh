#!/usr/bin/env bash
# Build the top-level testbench per configuration and run the test list
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

build=${LT_BUILD_DIR:-$root/build}/tb
list=${LT_TEST_LIST:-dv/tests/tests.list}
configs=dv/tests/configs.list
run_limit=${LT_RUN_LIMIT:-900}
mkdir -p "$build"

passed=0
failed=0
known=0
failures=()
declare -A built

# Simulator: Verilator by default, or a wrapper script named in LT_SIM that takes
# "build DIR ARGS..." once per configuration and "run DIR TEST SEED" per test.
# LT_VERILATOR_ARGS adds options and defines to the Verilator build only, and with
# LT_COVERAGE_DIR set each Verilator run writes its coverage data there.
sim=${LT_SIM:-}

# Build one configuration once, return non-zero when it does not build
build_config() {
  local config=$1
  [ -n "${built[$config]:-}" ] && { [ "${built[$config]}" = ok ]; return; }
  local values
  values=$(awk -v name="$config" '$1 == name { print $2, $3, $4, $5, $6, $7 }' "$configs")
  if [ -z "$values" ]; then
    echo "build $config: not in $configs"
    built[$config]=bad
    return 1
  fi
  set -- $values
  echo "build $config: $1 cores, $2 ways, $3 banks, $4 sets, $5 MSHRs, PA $6"
  mkdir -p "$build/$config"
  rm -f "$build/$config/lt_tb"
  local args=(+define+LT_NUM_CORES=$1 +define+LT_NUM_WAYS=$2 +define+LT_NUM_BANKS=$3
    +define+LT_SETS_PER_BANK=$4 +define+LT_MSHRS_PER_BANK=$5 +define+LT_PA_WIDTH=$6
    -f rtl/lt_l2.f -f rtl/lt_chk.f -f dv/tb/tb.f)
  if [ -n "$sim" ]; then
    if timeout 1800 "$sim" build "$build/$config" "${args[@]}" < /dev/null > "$build/$config/build.log" 2>&1; then
      built[$config]=ok
      return 0
    fi
    echo "build $config: FAILED, see $build/$config/build.log"
    tail -n 20 "$build/$config/build.log"
    built[$config]=bad
    return 1
  fi
  # Translate, then compile the C++ in parallel. Tests and timed steps are class methods, and the
  # output is split and grouped into four compile units per job, so that no single C++ function
  # or file holds every test and the units that hold tests spread over the jobs.
  local start=$SECONDS
  local jobs=${LT_JOBS:-2}
  if ! timeout 3600 verilator --cc --exe --main --timing --assert -j "$jobs" --x-assign unique \
      --x-initial unique --output-split 20000 --output-split-cfuncs 2000 --output-groups $((4 * jobs)) \
      -Wno-fatal -Wno-lint -Wno-style \
      --top-module lt_tb -Mdir "$build/$config" -o lt_tb ${LT_VERILATOR_ARGS:-} "${args[@]}" \
      < /dev/null > "$build/$config/build.log" 2>&1; then
    echo "build $config: FAILED in translation, see $build/$config/build.log"
    tail -n 20 "$build/$config/build.log"
    built[$config]=bad
    return 1
  fi
  local translated=$((SECONDS - start))
  local largest
  largest=$(ls -S "$build/$config"/*.cpp | head -n 1)
  echo "build $config: translated in ${translated} s, $(ls "$build/$config"/*.cpp | wc -l) C++ files," \
    "largest $(( $(stat -c %s "$largest") / 1024 )) KB ($(basename "$largest"))"
  start=$SECONDS
  if timeout 3600 make -C "$build/$config" -f Vlt_tb.mk -j "$jobs" \
      ${LT_MAKEFLAGS:-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0} < /dev/null >> "$build/$config/build.log" 2>&1 \
      && [ -x "$build/$config/lt_tb" ]; then
    echo "build $config: C++ compiled in $((SECONDS - start)) s"
    built[$config]=ok
  else
    echo "build $config: FAILED in the C++ compile, see $build/$config/build.log"
    tail -n 20 "$build/$config/build.log"
    built[$config]=bad
    return 1
  fi
}

# Read the list, counting a line that does not parse as a failed test
names=()
cfgs=()
seeds=()
expects=()
reasons=()
index=0
while read -r name config seed expect reason; do
  case "$name" in ''|'#'*) continue ;; esac
  index=$((index + 1))
  if ! [[ "$seed" =~ ^[0-9]+$ ]] || { [ "$expect" != pass ] && [ "$expect" != known ]; }; then
    failed=$((failed + 1))
    failures+=("line $index of $list does not parse: $name $config $seed $expect")
    echo "$name: FAIL, the line does not parse"
    continue
  fi
  names+=("$name")
  cfgs+=("$config")
  seeds+=("$seed")
  expects+=("$expect")
  reasons+=("$reason")
done < "$list"
total=${#names[@]}

# Build every configuration first
for config in $(printf '%s\n' "${cfgs[@]}" | awk '!seen[$0]++'); do
  build_config "$config" || true
done

# Run one test and leave its result in a file
run_one() {
  local i=$1
  local name=${names[$i]} config=${cfgs[$i]} seed=${seeds[$i]}
  local log="$build/$config/$name.$seed.log"
  local start result=FAIL status
  start=$(date +%s)
  if [ "${built[$config]}" = ok ]; then
    if [ -n "$sim" ]; then
      timeout "$run_limit" "$sim" run "$build/$config" "$name" "$seed" < /dev/null > "$log" 2>&1
    else
      local coverage=()
      [ -n "${LT_COVERAGE_DIR:-}" ] && coverage=(+verilator+coverage+file+"$LT_COVERAGE_DIR/$config.$name.$seed.dat")
      timeout "$run_limit" "$build/$config/lt_tb" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 "${coverage[@]}" < /dev/null > "$log" 2>&1
    fi
    status=$?
    if [ $status -eq 0 ] && grep -q "^PASS $name " "$log"; then
      result=PASS
    elif [ $status -eq 124 ]; then
      echo "ERROR wall-clock limit of $run_limit s reached" >> "$log"
    fi
  else
    echo "ERROR configuration $config did not build" > "$log"
  fi
  echo "$result $(( $(date +%s) - start ))" > "$results/$i"
  local line="[$((i + 1))/$total] $name ($config, seed $seed): $result in $(( $(date +%s) - start ))s"
  if [ "${expects[$i]}" = known ]; then
    if [ $result = PASS ]; then
      echo "$line, listed as a known failure but passes now (${reasons[$i]})"
    else
      echo "$line, known failure not counted (${reasons[$i]})"
    fi
  elif [ $result = PASS ]; then
    echo "$line"
    grep -h "^FIGURE" "$log" 2>/dev/null
  else
    echo "$line"
    grep -h -m 5 "ERROR\|FIGURE\|FAIL" "$log" 2>/dev/null | sed 's/^/    /'
  fi
}

# Run LT_JOBS tests at a time
results="$build/results.$$"
mkdir -p "$results"
jobs=${LT_JOBS:-2}
running=0
for ((i = 0; i < total; i++)); do
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$i" &
  running=$((running + 1))
done
wait

# Count the results in list order
for ((i = 0; i < total; i++)); do
  read -r result seconds < "$results/$i" 2>/dev/null || result=FAIL
  if [ "${expects[$i]}" = known ]; then
    known=$((known + 1))
  elif [ "$result" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("${names[$i]} (${cfgs[$i]}, seed ${seeds[$i]}): $build/${cfgs[$i]}/${names[$i]}.${seeds[$i]}.log")
  fi
done
rm -rf "$results"

for failure in "${failures[@]}"; do echo "failed: $failure"; done
if [ $known -gt 0 ]; then
  echo "$passed passed, $failed failed, $known skipped"
else
  echo "$passed passed, $failed failed"
fi
[ $failed -eq 0 ]
