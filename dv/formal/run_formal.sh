#!/usr/bin/env bash
# Run the coherence proofs
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${FORMAL_BUILD:-$repo/build/formal}
limit=${FORMAL_TIMEOUT:-1100}
jobs=${FORMAL_JOBS:-2}
status=0

echo "formal: build folder $build, $limit s per run, up to $jobs prover runs at once"

# Check the job count
if [ "$jobs" != 1 ] && [ "$jobs" != 2 ]; then
  echo "formal: FAIL FORMAL_JOBS must be 1 or 2, not '$jobs'"
  exit 1
fi

# Check the tools
for tool in yosys sby yosys-smtbmc yices-smt2 timeout python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL missing tool $tool"
    exit 1
  fi
done

# Check that the harness uses the proof configuration of the file list
harness=$repo/dv/formal/lt_fv_top.sv
for name in NUM_CORES NUM_WAYS NUM_BANKS SETS_PER_BANK MSHRS_PER_BANK PA_WIDTH; do
  listed=$(sed -n "s/^-G$name=//p" "$repo/rtl/lt_l2_proof.f")
  used=$(sed -n "s/^ *localparam int $name = \([0-9]*\);/\1/p" "$harness")
  if [ -z "$listed" ] || [ "$listed" != "$used" ]; then
    echo "formal: FAIL $name is '$used' in the harness and '$listed' in the proof file list"
    exit 1
  fi
done

# Stage a copy of the sources
stage() {
  local tree=$1
  rm -rf "$tree"
  mkdir -p "$tree/dv"
  cp -r "$repo/rtl" "$tree/rtl"
  cp -r "$repo/dv/formal" "$tree/dv/formal"
}

# Run one task and print one line per property
properties=$(sed -n 's/^ *\(p_[a-z_]*\) :$/\1/p' "$harness")

run_task() {
  local tree=$1 task=$2 expect_fail=$3
  local work=$build/$task
  local depth
  depth=$(sed -n "s/^$task: depth \([0-9]*\)/\1/p" "$tree/dv/formal/lt_coh.sby")
  echo "formal: $task, BMC to depth $depth"
  echo "formal: $task started" >&3
  local start=$SECONDS
  (cd "$tree/dv/formal" && timeout "$limit" sby -f -d "$work" lt_coh.sby "$task" > "$work.log" 2>&1)
  local rc=$?
  local took=$((SECONDS - start))
  local failed
  failed=$(sed -n 's/.*Assert failed in lt_fv_top: \(p_[a-z_]*\).*/\1/p' "$work.log" | sort -u)
  if [ $rc -eq 124 ]; then
    echo "formal: $task TIMEOUT after $took s, every property undecided"
    return 1
  fi
  if ! grep -q "DONE (PASS\|DONE (FAIL" "$work.log"; then
    echo "formal: $task ERROR (sby exit $rc), see $work.log"
    return 1
  fi
  local checked
  case $task in
    bmc) checked=$(echo "$properties" | grep -vx p_alloc_mask) ;;
    alloc) checked=p_alloc_mask ;;
    stray | stray_evict) checked="p_bank_prot_quiet" ;;
    *) checked="p_progress p_txn_bound" ;;
  esac
  for property in $checked; do
    if echo "$failed" | grep -qx "$property"; then
      echo "  $property: failed, traces in $work/engine_0"
    else
      echo "  $property: bounded to depth $depth"
    fi
  done
  echo "formal: $task took $took s"
  if [ "$expect_fail" = "" ]; then
    [ -z "$failed" ] || return 1
  else
    if echo "$failed" | grep -qx "$expect_fail"; then
      echo "formal: $task caught by $expect_fail as expected"
    else
      echo "formal: $task FAIL, $expect_fail did not fail"
      return 1
    fi
  fi
  return 0
}

mkdir -p "$build"
exec 3>&1
echo "formal: staging sources"

# Stage the product RTL and a copy without the response-slot fix
stage "$build/tree"
stage "$build/tree_r3"
if ! python3 "$repo/dv/formal/r3_unfix.py" "$build/tree_r3"; then
  echo "formal: FAIL could not remove the response-slot fix from the copy"
  exit 1
fi

# Run the tasks one after another, or in two lanes
first_lane() {
  run_task "$build/tree" bmc "" > "$build/bmc.summary" 2>&1
  echo $? > "$build/bmc.status"
  run_task "$build/tree" progress "" > "$build/progress.summary" 2>&1
  echo $? > "$build/progress.status"
}
second_lane() {
  run_task "$build/tree_r3" r3_copy p_progress > "$build/r3_copy.summary" 2>&1
  echo $? > "$build/r3_copy.status"
  run_task "$build/tree" alloc "" > "$build/alloc.summary" 2>&1
  echo $? > "$build/alloc.status"
  run_task "$build/tree" stray "" > "$build/stray.summary" 2>&1
  echo $? > "$build/stray.status"
  run_task "$build/tree" stray_evict "" > "$build/stray_evict.summary" 2>&1
  echo $? > "$build/stray_evict.status"
}
rm -f "$build"/*.status "$build"/*.summary
if [ "$jobs" = 1 ]; then
  echo "formal: running bmc, progress, r3_copy, alloc, stray and stray_evict in turn"
  first_lane
  second_lane
else
  echo "formal: running bmc then progress, and r3_copy, alloc, stray and stray_evict beside them"
  first_lane &
  lane_pid=$!
  second_lane
  wait $lane_pid
fi
for task in bmc progress r3_copy alloc stray stray_evict; do
  if [ -f "$build/$task.summary" ]; then
    cat "$build/$task.summary"
  else
    echo "formal: $task FAIL, no result"
  fi
  [ "$(cat "$build/$task.status" 2> /dev/null)" = "0" ] || status=1
done

if [ $status -eq 0 ]; then
  echo "formal: PASS"
else
  echo "formal: FAIL"
fi
exit $status
