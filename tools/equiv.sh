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

# Read the reset as pin=value pairs
read -ra reset_pairs <<< "${EQUIV_RESET:-}"
reset_pins=()
for pair in "${reset_pairs[@]}"; do
  if [[ ! $pair =~ ^[A-Za-z_][A-Za-z0-9_]*=[01]$ ]]; then
    echo "equiv: FAIL, EQUIV_RESET entry '$pair' is not pin=0 or pin=1"
    exit 4
  fi
  reset_pins+=("${pair%=*}: ${pair#*=}")
done
reset_cycles=${EQUIV_RESET_CYCLES:-2}

# Read the parameters of the top as name=value pairs
read -ra parameters <<< "${EQUIV_PARAMETERS:-}"
parameter_flags=()
for parameter in "${parameters[@]}"; do
  if [[ ! $parameter =~ ^[A-Za-z_][A-Za-z0-9_]*=[^[:space:]]+$ ]]; then
    echo "equiv: FAIL, EQUIV_PARAMETERS entry '$parameter' is not name=value"
    exit 4
  fi
  parameter_flags+=(-G "$parameter")
done

# Lay out the inputs one folder below the real work folder
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"

# Give a block's netlist the name of its RTL top, so that the hints of
# synthesis still name the design
netlist_top=${EQUIV_NETLIST_TOP:-$top}
if [[ $netlist_top != "$top" ]]; then
  count=$(grep -cE "^module ${netlist_top}[[:space:](]" "$work/in/net.v" || true)
  if [[ $count != 1 ]]; then
    echo "equiv: FAIL, found $count modules named $netlist_top in $netlist, expected one"
    exit 4
  fi
  sed -i -E "s/^module ${netlist_top}([[:space:](])/module ${top}\1/" "$work/in/net.v"
  echo "equiv: netlist module $netlist_top compared as $top"
fi
if [[ -d $stages ]]; then
  cp -r "$stages" "$work/in/stages"
fi

# Write the reference
echo "equiv: reference of $top${parameters[*]:+ with ${parameters[*]}}"
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done
# Bind the instances of EQUIV_MACRO_CELLS (path=cell) to their cells, as in synthesis
config_flags=()
if [[ -n ${EQUIV_MACRO_CELLS:-} ]]; then
  {
    echo "config macro_cells;"
    echo "  design work.$top;"
    echo "  default liblist work;"
    for pair in $EQUIV_MACRO_CELLS; do
      if [[ ! $pair =~ ^[A-Za-z_][A-Za-z0-9_.]*=[A-Za-z_][A-Za-z0-9_]*$ ]]; then
        echo "equiv: FAIL, EQUIV_MACRO_CELLS entry '$pair' is not path=cell" >&2
        exit 4
      fi
      echo "  instance $top.${pair%%=*} use ${pair#*=} #();"
      echo "equiv: ${pair%%=*} compared at the pins of cell ${pair#*=}" >&2
    done
    echo "endconfig"
  } > "$work/macro_cells.sv"
  config_flags=(--config macro_cells "$work/macro_cells.sv")
fi
gatesyn ref --top "$top" "${parameter_flags[@]}" "${lib_flags[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -F "$filelist" "${config_flags[@]}"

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
  if [[ ${#reset_pins[@]} -gt 0 ]]; then
    reset_map=$(printf '%s, ' "${reset_pins[@]}")
    echo "reset: {${reset_map%, }}"
    echo "reset_cycles: $reset_cycles"
  fi
} > "$work/job.yaml"

# List the registers that the reset sets in the reference and the netlist
if [[ ${#reset_pins[@]} -gt 0 ]]; then
  echo "equiv: reset ${reset_pairs[*]}, held for $reset_cycles cycles"
  for design in 1 2; do
    name=netlist
    if [[ $design == 1 ]]; then
      name=reference
    fi
    status=0
    (cd "$work" && eqcheck resets --config job.yaml --design "$design") > "$work/resets_$name.txt" 2>&1 \
      || status=$?
    if [[ $status -ne 0 ]]; then
      echo "equiv: FAIL, the reset is refused (exit $status):"
      head -n 5 "$work/resets_$name.txt" | sed 's/^/equiv:   /'
      exit "$status"
    fi
    echo "equiv: $name under reset: $(head -n 1 "$work/resets_$name.txt")"
  done
fi

# Prove
echo "equiv: proving $netlist"
cd "$work"
status=0
eqcheck --config job.yaml || status=$?
from_reset=
if [[ ${#reset_pins[@]} -gt 0 ]]; then
  from_reset=" from reset (${reset_pairs[*]} for $reset_cycles cycles)"
fi
case $status in
  0) echo "equiv: PASS, $netlist_top netlist equals its RTL$from_reset" ;;
  1) echo "equiv: FAIL, $netlist_top netlist differs from its RTL$from_reset" ;;
  2) echo "equiv: FAIL, no answer$from_reset, either undecided or out of the budget" ;;
  *) echo "equiv: FAIL, the check could not run (exit $status)" ;;
esac
exit "$status"
