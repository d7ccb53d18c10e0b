#!/usr/bin/env bash
# Equivalence check of a layout netlist against the RTL with eqcheck
# Usage: pnr_eq.sh NETLIST STAGES OUT_DIR WALL_SECONDS THREADS
set -u
netlist=$1
stages=$2
out=$3
wall=$4
threads=$5
lib_dir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

# Check the tools and inputs
for tool in gatesyn eqcheck python3; do
  command -v "$tool" > /dev/null 2>&1 || { echo "pnr-eq: $tool not found"; exit 1; }
done
[ -s "$netlist" ] || { echo "pnr-eq: no netlist $netlist"; exit 1; }
[ -f "$stages/ladder.txt" ] || { echo "pnr-eq: no synthesis stages in $stages, run make pnr-syn"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -d "$lib_dir" ] || { echo "pnr-eq: no ASAP7 Liberty files under FLOW_HOME"; exit 1; }

# List the slow-corner cells and the macros, as synthesis reads them
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  libs+=("$lib_dir/$macro.lib")
done
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "pnr-eq: missing Liberty file $lib"; exit 1; }
done

# Write the reference from the RTL of the layout block, with the macros as boxes
rm -rf "$out" && mkdir -p "$out/in"
echo "pnr-eq: gatesyn ref of rtl/lt_l2_layout.f, log in $out/ref.log"
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
TMPDIR=/tmp timeout 1200 gatesyn ref --top lt_l2 "${lib_args[@]}" -D LT_ASAP7_MACROS=1 -f rtl/lt_l2_layout.f \
  rtl/macros/lt_ram_1p_macro.v rtl/macros/lt_ram_1r1w_macro.v -o "$out/in/ref.v" --findings "$out/findings.txt" \
  > "$out/ref.log" 2>&1 || { tail -n 20 "$out/ref.log"; echo "pnr-eq: FAIL, the reference was not written"; exit 1; }
if grep -q "^stop" "$out/findings.txt"; then
  grep "^stop" "$out/findings.txt"
  echo "pnr-eq: FAIL, the reference was refused"
  exit 1
fi
echo "pnr-eq: reference findings that the job must know:"
grep "^x \|^z \|^undriven\|^full_case\|^parallel_case\|^latch\|^warning" "$out/findings.txt" | sed 's/^/    /'

# Copy the netlist and the stages below the working folder, since eqcheck takes no links
cp "$netlist" "$out/in/net.v"
cp -rL "$stages" "$out/in/st"

# Name the physical-only cells that a routed netlist may keep, which have no Liberty model and no logic
physical=$(grep -o "^ *\(TAPCELL\|FILLER\|DECAP\)[A-Za-z0-9_]*" "$out/in/net.v" | sort -u | sed "s/^ *\(.*\)$/'\1'/" \
  | paste -sd, - | sed 's/,/, /g')
[ -z "$physical" ] || echo "pnr-eq: physical-only cells left out of the comparison: $physical"

# Write the job
# The reference reads past the end of two arrays (the row select of the 1R1W macro wrapper and the data
# unit's operation queue), which gives x. Synthesis may fill those with any value, so an x of the reference
# counts as a don't-care. Every clear comes from the reset synchronizer and no clock is gated, so the job
# states plain controls.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: 'lt_l2'"
  echo "verilog_design2_top: 'lt_l2'"
  printf "liberty_files: ["
  first=1
  for lib in "${libs[@]}"; do
    [ $first -eq 1 ] || printf ", "
    printf "'%s'" "$lib"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "controls: plain"
  echo "hints: ['in/st']"
  if [ -n "$physical" ]; then
    echo "ignored_cells: [$physical]"
  fi
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "threads: $threads"
  echo "budget_wall_s: $wall"
} > "$out/job.yaml"

# Run the check in its own folder, with a hard stop a little past the budget
echo "pnr-eq: eqcheck on $netlist, budget $wall s, log in $out/eqcheck.out"
start=$(date +%s)
(cd "$out" && timeout $((wall + 600)) eqcheck --config job.yaml > eqcheck.out 2>&1)
status=$?
seconds=$(( $(date +%s) - start ))
echo "pnr-eq: eqcheck exit $status after $seconds s"
grep -v "search is at work" "$out/eqcheck.out" | tail -n 15

# Pass only on exit 0 and a report that shows a full proof
python3 - "$out/report.json" "$status" "$seconds" <<'EOF'
import json
import sys

path, status, seconds = sys.argv[1], int(sys.argv[2]), int(sys.argv[3])
try:
    with open(path) as handle:
        report = json.load(handle)
    comparison = report["comparison"]
    counted = report["counted"]
    candidate = report["designs"][1]["compare_points"]
    verdict = report["verdict"]
    compared = comparison["compare_points_compared"]
    comparable = comparison["compare_points_comparable"]
    open_points = candidate["open"] + candidate["agreed_open"] + candidate["broken"]
    differences = comparison["differences_found"]
except (OSError, ValueError, KeyError, IndexError, TypeError) as error:
    print(f"pnr-eq: FAIL, the report cannot be read ({error})")
    sys.exit(1)

print(f"pnr-eq: verdict {verdict}, {compared} of {comparable} compare points compared "
      f"(counted: {counted['outputs_compared']} outputs, {counted['box_pins_compared']} macro pins), "
      f"{open_points} open, {differences} differences, {seconds} s")
for key in ("claim", "hints"):
    if report.get(key):
        print(f"pnr-eq: {key}: {report[key]}")
if status != 0:
    print(f"pnr-eq: FAIL, eqcheck exited with {status}: {report.get('why', '')}")
    sys.exit(1)
if verdict != "EQUIVALENT" or open_points or differences or compared == 0 or compared != comparable:
    print("pnr-eq: FAIL, the report does not show a full proof")
    sys.exit(1)
print("pnr-eq: PASS, the netlist is equivalent to the RTL")
EOF
