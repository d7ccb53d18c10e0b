#!/usr/bin/env bash
# Run mutants against their tests
set -u

usage() {
  echo "usage: run.sh [--ci] [--baseline] [--jobs N] [--work DIR] [--table FILE] [--update] [--keep] [ID...]" >&2
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table="$here/mutants.tsv"
work="${LT_BUILD_DIR:-$root/build}/mutants"
jobs=$(( $(nproc) / 2 ))
# Simulator wrapper for unit testbenches and the top-level runner, or Verilator when unset
sim=${LT_SIM:-}
ci_only=0
update=0
keep=0
baseline_only=0
ids=()
while [ $# -gt 0 ]; do
  case "$1" in
    --ci) ci_only=1; shift ;;
    --jobs) jobs=$2; shift 2 ;;
    --work) work=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --update) update=1; shift ;;
    --keep) keep=1; shift ;;
    --baseline) baseline_only=1; shift ;;
    -h|--help) usage ;;
    -*) usage ;;
    *) ids+=("$1"); shift ;;
  esac
done

# Three builds at most, two threads each
[ "$jobs" -ge 0 ] 2> /dev/null || usage
[ "$jobs" -lt 1 ] && jobs=1
[ "$jobs" -gt 3 ] && jobs=3
build_limit=${LT_MUTANT_BUILD_LIMIT:-2400}
for tool in verilator timeout; do
  command -v "$tool" > /dev/null || { echo "mutants: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done
[ -f "$table" ] || { echo "mutants: no table $table"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$work"
work=$(cd "$work" && pwd)
case "$work/" in "$root"/rtl/*|"$root"/dv/*) echo "mutants: work folder inside the sources"; exit 2 ;; esac

# Reuse compiled runtime files between builds when ccache is there
export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
make_flags="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
command -v ccache > /dev/null && make_flags="$make_flags OBJCACHE=ccache"

# Read the rows to run
ci_units=" $(sed -n 's/^# ci:[[:space:]]*//p' "$table" | head -n 1) "
rows="$work/rows.tsv"
awk -F'\t' -v OFS='\t' '$1 ~ /^M[0-9]+$/ { for (i = 1; i <= 9; i++) if ($i == "") $i = "-"; print }' "$table" > "$rows.all"
: > "$rows"
while IFS=$'\t' read -r id unit file line old new test result notes; do
  if [ ${#ids[@]} -gt 0 ]; then
    [[ " ${ids[*]} " == *" $id "* ]] || continue
  elif [ $ci_only -eq 1 ]; then
    [[ "$ci_units" == *" $unit "* ]] || continue
  fi
  printf '%s\n' "$id" >> "$rows"
done < "$rows.all"
total=$(wc -l < "$rows")
echo "mutants: $total rows from $table, $jobs at once, work folder $work"
echo "mutants: units in CI:${ci_units% }"

# Name a test set by its first test
label() {
  case "$1" in
    *+*) echo "${1%%+*} and $(tr -cd + <<< "$1" | wc -c) more" ;;
    *) echo "$1" ;;
  esac
}

# Copy the sources into a fresh folder
fresh_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$1/"
}

# Build and run one test in a copy; print the outcome and a detail
run_test() {
  local copy=$1 test=$2 limit=$3
  local log="$copy/test.log"
  case "$test" in
    unit/*)
      local bench=${test#unit/} top list pass
      read -r top list pass < <(awk -v b="$bench" '$1 == b { $1 = ""; print }' "$here/benches.list")
      if [ -z "${top:-}" ]; then
        echo "run error"$'\t'"no bench $bench in benches.list"
        return
      fi
      if [ -n "$sim" ]; then
        if ! (cd "$copy" && timeout "$build_limit" "$sim" unit-build obj "$top" -f "$list" > build.log 2>&1); then
          echo "build error"$'\t'"$(grep -m 1 -i 'error' "$copy/build.log" | cut -c1-160)"
          return
        fi
      elif ! (cd "$copy" && timeout "$build_limit" verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint \
          -Wno-style --top-module "$top" -Mdir obj -o sim -MAKEFLAGS "$make_flags" -f "$list" \
          > build.log 2>&1); then
        echo "build error"$'\t'"$(grep -m 1 '%Error' "$copy/build.log" | cut -c1-160)"
        return
      fi
      local start=$(date +%s) status
      if [ -n "$sim" ]; then
        (cd "$copy" && timeout "$limit" "$sim" unit-run obj > "$log" 2>&1)
      else
        (cd "$copy" && timeout "$limit" obj/sim +verilator+seed+1 > "$log" 2>&1)
      fi
      status=$?
      echo $(( $(date +%s) - start )) > "$copy/run.seconds"
      classify $status "$log" "$pass"
      ;;
    top/*)
      # Run every test of the set on one build of its configuration
      local part name config seed set_config="" runner_status
      : > "$copy/test.list"
      for part in ${test//+/ }; do
        IFS=/ read -r _ name config seed <<< "$part"
        [ -z "$set_config" ] && set_config=$config
        if [ "$config" != "$set_config" ] || [ -z "$seed" ]; then
          echo "run error"$'\t'"tests of one row must share a configuration: $test"
          return
        fi
        printf '%s %s %s pass\n' "$name" "$config" "$seed" >> "$copy/test.list"
      done
      (cd "$copy" && LT_BUILD_DIR="$copy/build" LT_TEST_LIST="$copy/test.list" LT_RUN_LIMIT="$limit" LT_JOBS=2 \
        LT_MAKEFLAGS="$make_flags" timeout $((build_limit + 20 * limit)) bash dv/run_tests.sh \
        > "$copy/runner.log" 2>&1)
      runner_status=$?
      if grep -q "^build $set_config: FAILED" "$copy/runner.log"; then
        echo "build error"$'\t'"$(grep -m 1 '%Error' "$copy/build/tb/$set_config/build.log" | cut -c1-160)"
        return
      fi

      # Judge each test, then the set: one failing test kills the mutant
      local killed="" timed="" broken="" passed_detail="" outcome detail seconds longest=0
      while read -r name config seed _; do
        log="$copy/build/tb/$config/$name.$seed.log"
        if [ ! -f "$log" ]; then
          broken=${broken:-"$name left no log (runner exit $runner_status)"}
          continue
        fi
        seconds=$(sed -n "s/^\[[0-9/]*\] $name ($config, seed $seed): [A-Z]* in \([0-9]*\)s.*/\1/p" "$copy/runner.log")
        [ "${seconds:-0}" -gt $longest ] && longest=$seconds
        if grep -q "wall-clock limit" "$log"; then
          timed=${timed:-"$name: no result within $limit s"}
          continue
        fi
        if grep -q "^\[[0-9/]*\] $name ($config, seed $seed): PASS" "$copy/runner.log"; then
          IFS=$'\t' read -r outcome detail < <(classify 0 "$log" "^PASS $name ")
        else
          IFS=$'\t' read -r outcome detail < <(classify 1 "$log" "^PASS $name ")
        fi
        case "$outcome" in
          failed) killed=${killed:-"$name: $detail"} ;;
          passed) passed_detail=${passed_detail:-"$name: $detail"} ;;
          time-out) timed=${timed:-"$name: $detail"} ;;
          *) broken=${broken:-"$name: $outcome, $detail"} ;;
        esac
      done < "$copy/test.list"
      echo "$longest" > "$copy/run.seconds"
      if [ -n "$killed" ]; then
        echo "failed"$'\t'"$killed"
      elif [ -n "$timed" ]; then
        echo "time-out"$'\t'"$timed"
      elif [ -n "$broken" ]; then
        echo "run error"$'\t'"$broken"
      else
        echo "passed"$'\t'"$passed_detail"
      fi
      ;;
    *) echo "run error"$'\t'"unknown test $test" ;;
  esac
}

# Tell a failing test from a crash or a hang
classify() {
  local status=$1 log=$2 pass=$3
  local failure
  failure=$(grep -m 1 -E 'FAIL|^ERROR|%Error|Assertion failed|watchdog|[1-9][0-9]* (checks )?failed|test failed' "$log" \
    | cut -c1-160)
  if [ "$status" -eq 124 ]; then
    echo "time-out"$'\t'"no result within the wall-clock limit"
  elif grep -q "didn't converge" "$log"; then
    echo "build error"$'\t'"combinational loop, the model does not settle"
  elif [ -n "$failure" ]; then
    echo "failed"$'\t'"$failure"
  elif [ "$status" -eq 0 ] && grep -Eq "$pass" "$log"; then
    echo "passed"$'\t'"$(grep -E -m 1 "$pass" "$log" | cut -c1-160)"
  else
    echo "run error"$'\t'"exit $status with no verdict in the log"
  fi
}

# Run the unchanged sources first, so that a kill means the fault was seen
run_baseline() {
  local test=$1
  local copy="$work/base/${test//\//_}"
  local start outcome detail seconds run_seconds limit
  start=$(date +%s)
  fresh_copy "$copy"
  IFS=$'\t' read -r outcome detail < <(run_test "$copy" "$test" "${LT_MUTANT_RUN_LIMIT:-1800}")
  seconds=$(( $(date +%s) - start ))
  run_seconds=$(cat "$copy/run.seconds" 2> /dev/null)
  limit=${LT_MUTANT_RUN_LIMIT:-$(( ${run_seconds:-60} * 10 + 120 ))}
  printf '%s\t%s\t%s\n' "$outcome" "$limit" "$detail" > "$copy.result"
  echo "mutants: baseline $(label "$test") $outcome in ${seconds}s, run limit ${limit}s ($detail)"
  [ $keep -eq 1 ] || rm -rf "$copy/obj" "$copy/build" "$copy/rtl" "$copy/dv"
}

declare -A base_result base_limit
tests=$(awk -F'\t' 'NR == FNR { want[$1] = 1; next } ($1 in want) { print $7 }' "$rows" "$rows.all" | sort -u)
for test in $tests; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "mutants: baseline $(label "$test")"
  rm -f "$work/base/${test//\//_}.result"
  run_baseline "$test" &
done
wait
for test in $tests; do
  base_result[$test]="run error"
  base_limit[$test]=0
  result_file="$work/base/${test//\//_}.result"
  [ -f "$result_file" ] && IFS=$'\t' read -r base_result[$test] base_limit[$test] _ < "$result_file"
done

# Stop here when only the tests themselves were asked for
if [ $baseline_only -eq 1 ]; then
  base_failed=0
  for test in $tests; do
    [ "${base_result[$test]}" = passed ] || base_failed=$((base_failed + 1))
  done
  echo "$(( $(wc -w <<< "$tests") - base_failed )) passed, $base_failed failed"
  [ $base_failed -eq 0 ]
  exit
fi

# Apply one fault to a copy, then build and run its test
run_mutant() {
  local id=$1
  local unit file line old new test result notes
  IFS=$'\t' read -r _ unit file line old new test result notes < <(awk -F'\t' -v i="$id" '$1 == i' "$rows.all")
  local copy="$work/$id"
  local start outcome detail
  start=$(date +%s)
  fresh_copy "$copy"

  # Check that the line still holds the old text
  local current
  current=$(sed -n "${line}p" "$copy/$file" 2> /dev/null | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ ! -f "$copy/$file" ]; then
    outcome="line gone"
    detail="$file is gone"
  elif [ "$current" != "$old" ]; then
    outcome="line gone"
    local moved
    moved=$(OLD="$old" awk '{ t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) } t == ENVIRON["OLD"] { print NR }' \
      "$copy/$file" | paste -sd, -)
    detail="line $line differs${moved:+, old text now at line $moved}"
  elif [ "${base_result[$test]}" != passed ]; then
    outcome="baseline fails"
    detail="$test does not pass without the fault"
  else
    NEW="$new" awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
      "$copy/$file" > "$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"
    IFS=$'\t' read -r outcome detail < <(run_test "$copy" "$test" "${base_limit[$test]}")
    case "$outcome" in
      failed) outcome=killed ;;
      passed)
        outcome=survived
        case "$notes" in
          *"Equivalent:"*) outcome="survived, equivalent" ;;
          *"Waived:"*) outcome="survived, waived" ;;
        esac
        ;;
    esac
  fi
  local seconds=$(( $(date +%s) - start ))
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$outcome" "$seconds" "$detail" > "$work/$id.result"
  echo "mutants: $id $unit $(label "$test"): $outcome in ${seconds}s ($detail)"
  [ $keep -eq 1 ] || rm -rf "$copy/obj" "$copy/build" "$copy/rtl" "$copy/dv"
}

# Run the rows, a few at once
index=0
while read -r id; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  index=$((index + 1))
  echo "mutants: [$index/$total] $id"
  rm -f "$work/$id.result"
  run_mutant "$id" &
done < "$rows"
wait

# Gather the results
results="$work/results.tsv"
printf 'id\tunit\ttest\tresult\tseconds\tdetail\n' > "$results"
passed=0
failed=0
waived=0
blocking=0
while read -r id; do
  if [ -f "$work/$id.result" ]; then
    cat "$work/$id.result" >> "$results"
    IFS=$'\t' read -r _ unit test outcome seconds detail < "$work/$id.result"
  else
    unit=$(awk -F'\t' -v i="$id" '$1 == i { print $2 }' "$rows.all")
    outcome="run error"
    seconds=0
    detail="no result written"
    printf '%s\t%s\t-\t%s\t0\t%s\n' "$id" "$unit" "$outcome" "$detail" >> "$results"
    echo "mutants: $id $unit: $outcome ($detail)"
  fi
  case "$outcome" in
    killed) passed=$((passed + 1)) ;;
    "survived, waived"|"survived, equivalent") waived=$((waived + 1)) ;;
    *)
      failed=$((failed + 1))
      [[ "$ci_units" == *" $unit "* ]] && blocking=$((blocking + 1))
      ;;
  esac
done < "$rows"

# Allow two waivers in the whole table
waivers=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $9 ~ /Waived:/' "$table" | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows are waived, two at most are allowed"
  failed=$((failed + 1))
  blocking=$((blocking + 1))
fi

# Write the outcomes into the table's result column
if [ $update -eq 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { if (FNR > 1) outcome[$1] = $4; next }
    ($1 in outcome) { $8 = outcome[$1] } { print }' "$results" "$table" > "$work/table.tsv" \
    && cp "$work/table.tsv" "$table"
  echo "mutants: results written to $table"
fi

echo "mutants: results in $results"
if [ $waived -gt 0 ]; then
  echo "$passed passed, $failed failed, $waived waived"
else
  echo "$passed passed, $failed failed"
fi
[ $blocking -eq 0 ]
