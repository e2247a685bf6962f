#!/usr/bin/env bash
# Equivalence of a netlist against the RTL
set -euo pipefail

top=$1
filelist=$(realpath "$2")
netlist=$(realpath "$3")
stages=$4
work=$5
shift 5

clocks=()
while [[ $# -gt 0 && $1 != -- ]]; do
  clocks+=("$1")
  shift
done
shift
libs=("$@")

# Lay out the inputs one folder below the real work folder
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
if [[ -d $stages ]]; then
  cp -r "$stages" "$work/in/stages"
fi

# Write the reference
echo "equiv: reference of $top"
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_flags[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -F "$filelist"

# Take values that the RTL leaves open as free choices, as the reference asks
golden_x=free
open_values=$(grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings" || true)
if [[ -n $open_values ]]; then
  golden_x=dont_care
  echo "equiv: the RTL leaves these values open, so they are compared as don't care:"
  sed 's/^/equiv:   /' <<< "$open_values"
fi

# Write the job
clock_list=$(printf "'%s', " "${clocks[@]}")
lib_list=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [${clock_list%, }]"
  if [[ ${#clocks[@]} -gt 1 ]]; then
    echo "control_rule: off"
  fi
  if [[ -d $work/in/stages ]]; then
    echo "hints: ['in/stages']"
  fi
  echo "report_json: 'report.json'"
  echo "log_file: 'equiv.log'"
  echo "budget_wall_s: ${EQUIV_WALL_S:-3600}"
  if [[ -n ${EQUIV_THREADS:-} ]]; then
    echo "threads: $EQUIV_THREADS"
  fi
  if [[ -n ${EQUIV_RSS_GB:-} ]]; then
    echo "budget_rss_gb: $EQUIV_RSS_GB"
  fi
  if [[ -n ${EQUIV_RESET:-} ]]; then
    echo "reset: {${EQUIV_RESET%=*}: ${EQUIV_RESET#*=}}"
    echo "reset_cycles: ${EQUIV_RESET_CYCLES:-2}"
  fi
} > "$work/job.yaml"

# Prove
echo "equiv: proving $netlist"
cd "$work"
status=0
eqcheck --config job.yaml || status=$?
from_reset=
if [[ -n ${EQUIV_RESET:-} ]]; then
  from_reset=" from reset ($EQUIV_RESET for ${EQUIV_RESET_CYCLES:-2} cycles)"
fi
case $status in
  0) echo "equiv: PASS, $top netlist equals its RTL$from_reset" ;;
  1) echo "equiv: FAIL, $top netlist differs from its RTL$from_reset" ;;
  2) echo "equiv: FAIL, no answer$from_reset, either undecided or out of the budget" ;;
  *) echo "equiv: FAIL, the check could not run (exit $status)" ;;
esac
exit "$status"
