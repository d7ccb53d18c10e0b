#!/usr/bin/env bash
# Gate-to-gate equivalence of the routed layout block with eqcheck
# Usage: pnr_eq_routed.sh GOLDEN CANDIDATE OUT_DIR WALL_SECONDS THREADS
set -u
golden=$1
candidate=$2
out=$3
wall=$4
threads=$5
lib_dir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
tools=$(cd "$(dirname "$0")" && pwd)

# Check the tools and inputs
for tool in eqcheck python3; do
  command -v "$tool" > /dev/null 2>&1 || { echo "pnr-eq-routed: $tool not found"; exit 1; }
done
for netlist in "$golden" "$candidate"; do
  [ -s "$netlist" ] || { echo "pnr-eq-routed: no netlist $netlist"; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] && [ -d "$lib_dir" ] || { echo "pnr-eq-routed: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }

# List the slow-corner cells and the macros
source "$tools/eq_libs.sh"
eq_liberty_files pnr-eq-routed || exit 1

# Copy both netlists below the working folder, since eqcheck takes no links
rm -rf "$out" && mkdir -p "$out/in"
cp "$golden" "$out/in/golden.v"
cp "$candidate" "$out/in/routed.v"

# Name the physical-only cells that a routed netlist may keep, which have no Liberty model and no logic
physical=$(grep -o "^ *\(TAPCELL\|FILLER\|DECAP\)[A-Za-z0-9_]*" "$out/in/routed.v" | sort -u \
  | sed "s/^ *\(.*\)$/'\1'/" | paste -sd, - | sed 's/,/, /g')
[ -z "$physical" ] || echo "pnr-eq-routed: physical-only cells left out of the comparison: $physical"

# Write the job
# The pulse rule is off for the same reason as in the unit proofs. Registers are free, so that the
# router's renamed or resized flops are matched by their logic.
{
  echo "input_paths:"
  echo "  - ['in/golden.v']"
  echo "  - ['in/routed.v']"
  echo "verilog_design1_top: 'lt_l2'"
  echo "verilog_design2_top: 'lt_l2'"
  echo "liberty_files: [$lib_list]"
  echo "mode: replace"
  echo "clock: ['clk']"
  echo "control_rule: off"
  [ -z "$physical" ] || echo "ignored_cells: [$physical]"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "threads: $threads"
  echo "budget_wall_s: $wall"
} > "$out/job.yaml"

# Run the check in its own folder, with a hard stop a little past the budget
echo "pnr-eq-routed: eqcheck of $candidate against $golden, budget $wall s, log in $out/eqcheck.out"
start=$(date +%s)
(cd "$out" && timeout $((wall + 300)) eqcheck --config job.yaml > eqcheck.out 2>&1)
status=$?
seconds=$(( $(date +%s) - start ))
echo "pnr-eq-routed: eqcheck exit $status after $seconds s"
grep -v "search is at work" "$out/eqcheck.out" | tail -n 3

# Pass only on exit 0 and a report that shows a full proof
result=$(python3 "$tools/eq_report.py" --counted "$out/report.json" "$status" "$seconds")
proved=$?
echo "pnr-eq-routed: $result"
if [ $proved -ne 0 ]; then
  if [ $status -ne 0 ]; then
    echo "pnr-eq-routed: FAIL, eqcheck exited with $status"
  else
    echo "pnr-eq-routed: FAIL, the report does not show a full proof"
  fi
  exit 1
fi
echo "pnr-eq-routed: PASS, the routed netlist is equivalent to the synthesized one"
