#!/usr/bin/env bash
# Proves a routed netlist equal to its RTL with the synthesis stages as hints.
# Arguments: FILELIST NETLIST STAGES WORKDIR [DEFINE ..]; LIB_FILES names the cell
# and macro Liberty files, EQUIV_THREADS and EQUIV_WALL_S the budget.
set -euo pipefail
filelist=$1
netlist=$2
stages=$3
work=$4
shift 4
threads=${EQUIV_THREADS:-4}
wall=${EQUIV_WALL_S:-3600}
: "${LIB_FILES:?Liberty files not set}"

defines=()
for define in "$@"; do defines+=(-D "$define"); done

# INPUTS
# The checker refuses inputs in its working folder and paths through links, so
# they go one folder below the real working folder.
rm -rf "$work"
mkdir -p "$work/in/lib"
work=$(realpath "$work")
libs=()
lib_options=()
for lib in $LIB_FILES; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" >"$work/in/lib/$name" ;;
    *) cp "$lib" "$work/in/lib/$name" ;;
  esac
  libs+=("'in/lib/$name'")
  lib_options+=(--lib "$work/in/lib/$name")
done
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# REFERENCE
gatesyn ref --top hn_top "${lib_options[@]}" --ignore-assertions "${defines[@]}" \
  -F "$filelist" -o "$work/in/ref.v" --findings "$work/in/ref.findings"

# An x of the RTL (a read past the end of an array, an undriven bit) may take any
# value in the netlist, as synthesis is free to choose it.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.findings"; then
  golden_x=dont_care
  echo "eqcheck: the reference holds x, golden_x: dont_care"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.findings" | head -n 20
fi

# JOB
# Registers start from the reset, in which rst_ni is low, so that state codes
# that synthesis chose need not match the RTL's power-up values.
lib_list=$(IFS=,; echo "${libs[*]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'hn_top'
verilog_design2_top: 'hn_top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 4
hints: ['in/stages']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
eqcheck --config job.yaml
