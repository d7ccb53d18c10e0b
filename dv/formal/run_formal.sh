#!/usr/bin/env bash
# Run the coherence proofs
set -u

repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${FORMAL_BUILD:-$repo/build/formal}
limit=${FORMAL_TIMEOUT:-1500}
jobs=${FORMAL_JOBS:-3}
only=${FORMAL_TASKS:-}
mode=full
status=0

# Read the options
for option in "$@"; do
  case $option in
    --ci) mode=ci ;;
    *)
      echo "formal: FAIL unknown option '$option'"
      exit 1
      ;;
  esac
done
[ "$mode" = ci ] && build=${FORMAL_BUILD:-$repo/build/formal-ci}

echo "formal: $mode depths, build folder $build, $limit s per run, up to $jobs prover runs at once"
[ -n "$only" ] && echo "formal: only the tasks $only"

# Check the job count
case $jobs in
  1 | 2 | 3) ;;
  *)
    echo "formal: FAIL FORMAL_JOBS must be 1, 2 or 3, not '$jobs'"
    exit 1
    ;;
esac

# Check the tools
for tool in yosys sby yosys-smtbmc yices-smt2 bitwuzla timeout python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL missing tool $tool"
    exit 1
  fi
done

# Check that the harness uses the proof configuration of the file list, by default
harness=$repo/dv/formal/lt_fv_top.sv
for name in NUM_CORES NUM_WAYS NUM_BANKS SETS_PER_BANK MSHRS_PER_BANK PA_WIDTH; do
  listed=$(sed -n "s/^-G$name=//p" "$repo/rtl/lt_l2_proof.f")
  used=$(sed -n "s/^ *\(localparam\|parameter\) int $name = \([0-9]*\)[;,]\{0,1\}$/\2/p" "$harness")
  if [ -z "$listed" ] || [ "$listed" != "$used" ]; then
    echo "formal: FAIL $name is '$used' in the harness and '$listed' in the proof file list"
    exit 1
  fi
done

# Tasks in run order: name, RTL copy, CI depth (full depth in the sby file), expectation
# The expectation is pass, fail:PROPERTY (must fail), or cover:LIST (each cover must be reached).
# A task without a CI depth (-) runs only at the full depths.
tasks="
progress product 52 pass
r3_copy r3 - fail:p_progress
alloc product 20 pass
bmc product 20 pass
stray_evict product - pass
stray product 20 pass
state_a_cover product 15 cover:c_shared_by_two,c_upgrade_of_shared,c_snoop_answered
state_b_cover product 16 cover:c_write_back,c_snoop_on_write_back,c_write_back_snoop_answered
state_c_cover product 10 cover:c_masked_alloc,c_victim_masked_alloc,c_back_invalidate,c_progress_wait
state_d_cover product 12 cover:c_owned,c_owned_read_by_other,c_snoop_on_victim
state_e_cover product 15 cover:c_txn_wait,c_snoop_wait
state_g_cover product 12 cover:c_owned,c_owned_written_by_other
state_h_cover product 12 cover:c_stash_answered,c_stash_bad_part,c_fill_allocated,c_fill_dropped_t4,c_fill_joined_by_store
state_j_cover product 16 cover:c_stash_answered,c_fill_allocated,c_fill_read_held,c_fill_joined_by_store
state_k_cover product 12 cover:c_urgent_taken,c_lookup_passed
state_alloc_cover product - cover:c_free_victim_alloc,c_free_masked_alloc
state_alloc_fill_cover product 12 cover:c_fill_allocated,c_free_fill_masked
state_a product 16 pass
state_b product 16 pass
state_c product 12 pass
state_d product 14 pass
state_e product 16 pass
state_g product 14 pass
state_h product 14 pass
state_j product 14 pass
state_k product 14 pass
state_alloc product - pass
state_alloc_fill product 14 pass
pref_cover product - cover:c_pref_filled,c_pref_dropped
pref_alloc_cover product - cover:c_pref_filled,c_free_pref_masked
state_p_cover product 14 cover:c_pref_bit_set,c_pref_first_hit
state_q_cover product 13 cover:c_pref_filled,c_pref_present
pref product 20 pass
pref_alloc product - pass
state_p product 12 pass
state_q product 12 pass
"

# Failures of the present design that stay in as known issues, as task:property. None at present:
# the progress bounds of the free environment are past every start state's waits plus its depth.
known=""

# Covers that the start states of the present design do not reach, as task:cover. A fill MSHR takes
# stores only until its read is loaded for FREQ, which the prompt home node of the harness allows
# within a few cycles, while a store of the same line waits for the fill's pass to leave the set.
# With 3 MSHRs per bank the read can wait only behind another read held by a WRITE_BACK that the
# home node stalls on FREQ, which neither the search nor the prover reached.
known_unreached="state_h_cover:c_fill_joined_by_store state_j_cover:c_fill_read_held state_j_cover:c_fill_joined_by_store"

# Properties each kind of task checks
properties=$(sed -n 's/^ *\(p_[a-z_]*\) :$/\1/p' "$harness")
checked_by() {
  case $1 in
    bmc | state_[a-hjk]) echo "$properties" | grep -vx p_alloc_mask ;;
    alloc | state_alloc | state_alloc_fill) echo p_alloc_mask ;;
    pref | state_p | state_q) echo "$properties" | grep -vx p_alloc_mask ;;
    pref_alloc) echo p_alloc_mask ;;
    stray | stray_evict) echo p_bank_prot_quiet ;;
    *) echo "p_progress p_txn_bound" ;;
  esac
}

# Stage a copy of the sources
stage() {
  local tree=$1
  rm -rf "$tree"
  mkdir -p "$tree/dv"
  cp -r "$repo/rtl" "$tree/rtl"
  cp -r "$repo/dv/formal" "$tree/dv/formal"
  if [ "$mode" = ci ]; then
    echo "$tasks" | while read -r task _ depth _; do
      [ -n "$task" ] && [ "$depth" != - ] &&
        sed -i "s/^$task: depth [0-9]*$/$task: depth $depth/" "$tree/dv/formal/lt_coh.sby"
    done
  fi
}

# Find each start state by simulating the harness from reset, and keep the state as the initial values
make_states() {
  local tree=$1
  local formal=$tree/dv/formal
  local harness parameter name options failed=0
  echo "formal: finding the start states"

  # Elaborate the four harnesses at once
  for harness in plain free_part mshr3 pref_free; do
    parameter=""
    [ "$harness" = free_part ] && parameter="-G FREE_PART=1"
    [ "$harness" = mshr3 ] && parameter="-G MSHRS_PER_BANK=3"
    # The prefetch picks drive the cut outputs of lt_prefetch while the search simulates
    [ "$harness" = pref_free ] && parameter="-G PREF_FREE=1; cd lt_fv_top; \
        connect -set u_l2.pf_fill_valid pref_pick_valid; connect -set u_l2.pf_fill_part pref_pick_part; \
        connect -set u_l2.pf_fill_addr pref_pick_addr; cd"
    (cd "$tree" && yosys -q -l "$build/reset_$harness.log" -p "read_slang -f rtl/lt_l2.f -I rtl/include \
        dv/formal/lt_fv_l1.sv dv/formal/lt_fv_home.sv dv/formal/lt_fv_top.sv --top lt_fv_top $parameter; \
        prep -top lt_fv_top; memory_map; opt -fast; setundef -undriven -zero; setundef -zero -init; \
        opt_clean; async2sync; chformal -lower; write_rtlil $build/reset_$harness.il") > /dev/null 2>&1 &
  done
  wait || failed=1
  for harness in plain free_part mshr3 pref_free; do
    [ -s "$build/reset_$harness.il" ] || failed=1
  done
  [ $failed -eq 0 ] || return 1

  # Search every state at once, then simulate its prefix and keep the final state
  rm -f "$formal"/start_*.il
  while read -r name harness options; do
    [ -n "$name" ] || continue
    (
      # shellcheck disable=SC2086
      python3 "$formal/lt_fv_stim.py" --harness "$formal/lt_fv_top.sv" --reset "$build/reset_$harness.il" \
        $options --output "$build/start_$name.yw" > "$build/start_$name.search" 2>&1 || exit 1
      yosys -q -l "$build/start_$name.log" -p "read_rtlil $build/reset_$harness.il; \
          sim -r $build/start_$name.yw -q -hdlname -vcd $build/start_$name.vcd -w; \
          write_rtlil $formal/start_$name.il" > /dev/null 2>&1
    ) &
  done < <(grep -v '^ *#' "$formal/lt_fv_states.txt")
  wait

  # Print the search and the content of each state
  while read -r name _; do
    [ -n "$name" ] || continue
    cat "$build/start_$name.search"
    [ -s "$formal/start_$name.il" ] || return 1
    python3 "$formal/lt_fv_stim.py" --summary "$build/start_$name.vcd" --name "$name" || return 1
  done < <(grep -v '^ *#' "$formal/lt_fv_states.txt")
}

# Run one task and print one line per property or cover
run_task() {
  local task=$1 tree=$2 expect=$3
  local work=$build/$task
  local depth
  depth=$(sby --dumpcfg "$tree/dv/formal/lt_coh.sby" "$task" 2> /dev/null | sed -n 's/^depth \([0-9]*\)$/\1/p')
  echo "formal: $task to depth $depth"
  echo "formal: $task started" >&3
  local start=$SECONDS
  (cd "$tree/dv/formal" && timeout "$limit" sby -f -d "$work" lt_coh.sby "$task" > "$work.log" 2>&1)
  local rc=$?
  local took=$((SECONDS - start))
  echo "formal: $task ended after $took s" >&3
  if [ $rc -eq 124 ]; then
    echo "formal: $task TIMEOUT after $took s, every result undecided"
    return 1
  fi
  if ! grep -q "DONE (PASS\|DONE (FAIL" "$work.log"; then
    echo "formal: $task ERROR (sby exit $rc), see $work.log"
    return 1
  fi

  # Check the covers of a cover task
  if [ "${expect%%:*}" = cover ]; then
    local result=0 cover step
    for cover in $(echo "${expect#cover:}" | tr , ' '); do
      step=$(sed -n "s/.*Reached cover statement in step \([0-9]*\) at lt_fv_top: $cover\$/\1/p" "$work.log" | head -n 1)
      if [ -n "$step" ]; then
        echo "  $cover: reached in step $step"
      else
        if echo $known_unreached | tr ' ' '\n' | grep -qx "$task:$cover"; then
          echo "  $cover: NOT REACHED within depth $depth, a known miss, so this state's properties are vacuous for it"
        else
          echo "  $cover: NOT REACHED within depth $depth"
          result=1
        fi
      fi
    done
    echo "formal: $task took $took s"
    return $result
  fi

  # Check the properties of a proof task
  local failed result=0 property step
  failed=$(sed -n 's/.*Assert failed in lt_fv_top: \(p_[a-z_]*\).*/\1/p' "$work.log" | sort -u)
  for property in $(checked_by "$task"); do
    if echo "$failed" | grep -qx "$property"; then
      step=$(grep -B3 "Assert failed in lt_fv_top: $property" "$work.log" | sed -n 's/.*BMC failed in step \([0-9]*\).*/\1/p;s/.*Checking assertions in step \([0-9]*\).*/\1/p' | tail -n 1)
      if [ "$expect" = "fail:$property" ]; then
        echo "  $property: failed in step ${step:-?} as required"
      elif echo $known | tr ' ' '\n' | grep -qx "$task:$property"; then
        echo "  $property: failed in step ${step:-?}, a known issue, traces in $work/engine_0"
      else
        echo "  $property: FAILED in step ${step:-?}, traces in $work/engine_0"
        result=1
      fi
    else
      echo "  $property: bounded to depth $depth"
      if [ "$expect" = "fail:$property" ]; then
        echo "formal: $task FAIL, $property did not fail"
        result=1
      fi
    fi
  done
  echo "formal: $task took $took s"
  return $result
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
if ! make_states "$build/tree"; then
  echo "formal: FAIL could not simulate the start states, see $build/start_*.search and $build/start_*.log"
  exit 1
fi

# Run the tasks, up to the job count at once
rm -f "$build"/*.status "$build"/*.summary
while read -r task copy depth expect; do
  [ -n "$task" ] || continue
  if [ "$mode" = ci ] && [ "$depth" = - ]; then
    echo "formal: $task runs only at the full depths" > "$build/$task.summary"
    echo 0 > "$build/$task.status"
    continue
  fi
  if [ -n "$only" ] && ! echo " $only " | grep -q " $task "; then
    echo "formal: $task NOT RUN, it is not in FORMAL_TASKS" > "$build/$task.summary"
    echo 1 > "$build/$task.status"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  tree=$build/tree
  [ "$copy" = r3 ] && tree=$build/tree_r3
  (
    run_task "$task" "$tree" "$expect" > "$build/$task.summary" 2>&1
    echo $? > "$build/$task.status"
  ) &
done <<< "$tasks"
wait

for task in $(echo "$tasks" | awk 'NF { print $1 }'); do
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
