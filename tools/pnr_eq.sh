#!/usr/bin/env bash
# Unit-by-unit equivalence of the synthesized layout block with eqcheck
# Usage: pnr_eq.sh NETLIST OUT_DIR WALL_SECONDS THREADS UNIT..
set -u
netlist=$1
out=$2
wall=$3
threads=$4
shift 4
units=("$@")
lib_dir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
tools=$(cd "$(dirname "$0")" && pwd)

# Check the tools and inputs
for tool in gatesyn eqcheck python3; do
  command -v "$tool" > /dev/null 2>&1 || { echo "pnr-eq: $tool not found"; exit 1; }
done
[ -s "$netlist" ] || { echo "pnr-eq: no netlist $netlist, run make pnr-syn"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -d "$lib_dir" ] || { echo "pnr-eq: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
[ ${#units[@]} -gt 0 ] || { echo "pnr-eq: no units named"; exit 1; }

# List the slow-corner cells and the macros
source "$tools/eq_libs.sh"
eq_liberty_files pnr-eq || exit 1
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

rm -rf "$out" && mkdir -p "$out"

# Find the module that synthesis kept for each unit
for unit in "${units[@]}"; do
  count=$(grep -c "^module \\\\\?$unit\(\\$[0-9]*\)\? \|^module \\\\\?$unit\(\\$[0-9]*\)\?(" "$netlist")
  [ "$count" -eq 1 ] || { echo "pnr-eq: FAIL, the netlist holds $count modules of unit $unit, not 1"; exit 1; }
done

# Prove one unit in place: the top and the bank as written, the unit itself, every other unit a box
prove_unit() {
  local unit=$1 attempt=$2 budget=$3
  local dir=$out/$unit/try$attempt
  local boxes=() other
  for other in "${units[@]}"; do
    [ "$other" = "$unit" ] || boxes+=(--blackbox "$other")
  done
  mkdir -p "$dir/in"

  # Write the reference with the other units as boxes
  if ! TMPDIR=/tmp timeout 1200 gatesyn ref --top lt_l2 "${lib_args[@]}" "${boxes[@]}" -D LT_ASAP7_MACROS=1 \
      -f rtl/lt_l2_layout.f rtl/macros/lt_ram_1p_macro.v rtl/macros/lt_ram_1r1w_macro.v \
      -o "$dir/in/ref.v" --findings "$dir/findings.txt" > "$dir/ref.log" 2>&1; then
    tail -n 5 "$dir/ref.log"
    echo "refused" > "$dir/result"
    return
  fi
  if grep -q "^stop" "$dir/findings.txt"; then
    grep "^stop" "$dir/findings.txt"
    echo "refused" > "$dir/result"
    return
  fi

  # Copy the netlist without the other units' modules, which the reference declares as boxes
  python3 - "$netlist" "$dir/in/net.v" "$unit" "${units[@]}" <<'EOF'
import re
import sys

source, target, unit, units = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
drop = [name for name in units if name != unit]
pattern = re.compile(r"module \\?(\S+?)(?:\$[0-9]+)? ?[(;]")
keep = True
with open(source) as handle, open(target, "w") as output:
    for line in handle:
        match = pattern.match(line)
        if match:
            keep = match.group(1) not in drop
        if keep:
            output.write(line)
        if line.startswith("endmodule"):
            keep = True
EOF

  # Write the job
  # The reference reads past the end of the 1R1W macro wrapper's rows, which gives x, so an x of the
  # reference counts as a don't-care. The pulse rule is off, because under it the checker finds no
  # partner for the reset synchronizer's last flop and gives no answer. That flop is still compared as a
  # register, and no clock is gated.
  cat > "$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'lt_l2'
verilog_design2_top: 'lt_l2'
liberty_files: [$lib_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
control_rule: off
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $threads
budget_wall_s: $budget
EOF

  # Run the check in its own folder, with a hard stop a little past the budget
  local start status seconds
  start=$(date +%s)
  (cd "$dir" && timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.out 2>&1)
  status=$?
  seconds=$(( $(date +%s) - start ))
  echo "$status $seconds" > "$dir/exit"
  python3 "$tools/eq_report.py" "$dir/report.json" "$status" "$seconds" > "$dir/result"
}

# Prove each unit, with a second attempt at twice the budget where the first gave no answer
failed=0
summary=$out/summary.txt
: > "$summary"
for unit in "${units[@]}"; do
  cells=$(awk -v name="$unit" '$1 == "module" { inside = ($2 ~ "^\\\\?" name "(\\$[0-9]+)?$" || $2 ~ "^\\\\?" name "(\\$[0-9]+)?\\(") }
    inside && /^ *[A-Za-z0-9_]+ +[^ ]+ *\(/ && $1 != "module" && $1 != "input" && $1 != "output" && $1 != "wire" { count++ }
    END { print count + 0 }' "$netlist")
  echo "pnr-eq: unit $unit, $cells cells, budget $wall s, log in $out/$unit"
  prove_unit "$unit" 1 "$wall"
  result=$(cat "$out/$unit/try1/result")
  if [ "${result%% *}" = "open" ]; then
    echo "pnr-eq: $unit gave no answer, second attempt at $((2 * wall)) s"
    prove_unit "$unit" 2 $((2 * wall))
    result=$(cat "$out/$unit/try2/result")
  fi
  echo "pnr-eq: $unit: $result" | tee -a "$summary"
  [ "${result%% *}" = "proved" ] || failed=$((failed + 1))
done

if [ $failed -ne 0 ]; then
  echo "pnr-eq: FAIL, $failed of ${#units[@]} units not proved"
  exit 1
fi
echo "pnr-eq: PASS, every unit of the synthesized netlist is equivalent to its RTL"
