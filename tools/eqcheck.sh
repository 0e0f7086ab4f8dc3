#!/usr/bin/env bash
set -euo pipefail

usage="usage: tools/eqcheck.sh -work DIR -top T -golden REF.v -candidate NET.v [-hints DIR] [-label NAME]
  [-threads N] [-budget S] [-netlist] -lib L..
  -netlist: the golden is a gate netlist of the same library, compared register by register"

# ARGUMENTS
work= top= golden= candidate= hints= label= threads=3 budget=3600 netlist=0
libs=()
while [ $# -gt 0 ]; do
  if [ "$1" = -netlist ]; then
    netlist=1
    shift
    continue
  fi
  [ $# -ge 2 ] || { echo "$usage" >&2; exit 4; }
  case $1 in
    -work) work=$2 ;;
    -top) top=$2 ;;
    -golden) golden=$2 ;;
    -candidate) candidate=$2 ;;
    -hints) hints=$2 ;;
    -label) label=$2 ;;
    -threads) threads=$2 ;;
    -budget) budget=$2 ;;
    -lib) libs+=("$2") ;;
    *) echo "unknown argument $1" >&2; echo "$usage" >&2; exit 4 ;;
  esac
  shift 2
done
for name in work top golden candidate; do
  [ -n "${!name}" ] || { echo "-$name is required" >&2; echo "$usage" >&2; exit 4; }
done
[ ${#libs[@]} -gt 0 ] || { echo "at least one -lib is required" >&2; exit 4; }
label=${label:-$top}

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so
# real copies go one folder below it.
boxes=()
[ $netlist -eq 1 ] || boxes=("$golden.boxes")
for file in "$golden" "${boxes[@]}" "$candidate" "${libs[@]}"; do
  [ -f "$file" ] || { echo "FAIL  $label  $file does not exist"; exit 4; }
done
[ -z "$hints" ] || [ -d "$hints" ] || { echo "FAIL  $label  $hints does not exist"; exit 4; }
rm -rf "$work"
mkdir -p "$work/in"
cp "$golden" "$work/in/golden.v"
[ $netlist -eq 1 ] || cp "$golden.boxes" "$work/in/golden.v.boxes"
cp "$candidate" "$work/in/candidate.v"
[ -z "$hints" ] || cp -r "$hints" "$work/in/hints"
cd -P "$work"

# JOB
quoted=$(printf ", '%s'" "${libs[@]}")
# A netlist against a netlist is compared register by register, which a
# layout keeps, so neither the reset mode nor the word-level reading applies.
{
  if [ $netlist -eq 1 ]; then
    echo "input_paths: ['in/golden.v', 'in/candidate.v']"
  else
    echo "input_paths:"
    echo "  - ['in/golden.v', 'in/golden.v.boxes']"
    echo "  - ['in/candidate.v', 'in/golden.v.boxes']"
  fi
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${quoted#, }]"
  if [ $netlist -eq 1 ]; then
    echo "registers: paired"
  else
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
  fi
  echo "clock: ['clk']"
  [ -z "$hints" ] || echo "hints: ['in/hints']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >job.yaml

# RUN
# The budget ends the search from inside, and the time-out catches a run that
# does not stop at its budget.
start=$(date +%s)
status=0
timeout --kill-after=30 $((budget + 120)) "${EQCHECK:-eqcheck}" --config job.yaml >run.log 2>&1 || status=$?
seconds=$(($(date +%s) - start))

# RESULT
case $status in
  0) verdict=PASS detail="equivalent" ;;
  1) verdict=FAIL detail="not equivalent" ;;
  2) verdict=FAIL detail="no answer" ;;
  3) verdict=FAIL detail="candidate refused" ;;
  4) verdict=FAIL detail="job, library or golden refused" ;;
  124 | 137) verdict=FAIL detail="time-out after $((budget + 120)) s" ;;
  143) verdict=FAIL detail="stopped from outside" ;;
  *) verdict=FAIL detail="tool could not run" ;;
esac
points=$(python3 - <<'EOF' 2>/dev/null || true
import json
report = json.load(open("report.json"))
counted = report["counted"]
comparison = report["comparison"]
boxes = [line.rsplit(" ", 1)[1] for line in report["assumes"] if line.startswith("boxes, compared at their pins")]
print(f"{comparison['compare_points_compared']} of {comparison['compare_points_comparable']} compare points, "
      f"{counted['outputs_compared']} outputs and {counted['box_pins_compared']} pins of {boxes[0] if boxes else 0} macros, "
      f"{report['designs'][1]['free_variables']['sequential_outputs']} flops")
EOF
)
if [ -z "$points" ]; then
  points="no readable report.json"
  [ $status -ne 0 ] || { verdict=FAIL; detail="passed without a readable report"; status=5; }
fi
printf '%-5s %-20s %5d s  exit %d, %s, %s\n' $verdict "$label" $seconds $status "$detail" "$points" | tee result
exit $status
