#!/usr/bin/env bash
# Usage: eqcheck.sh units FILELIST NETLIST WORKDIR [DEFINE ..]
#        eqcheck.sh unit FILELIST NETLIST MODULE WORKDIR [DEFINE ..]
#        eqcheck.sh top FILELIST NETLIST WORKDIR [DEFINE ..]
#        eqcheck.sh gates GOLDEN CANDIDATE WORKDIR
# with LIB_FILES, EQUIV_THREADS, EQUIV_JOBS and EQUIV_WALL_S from the caller
set -euo pipefail
threads=${EQUIV_THREADS:-1}
jobs=${EQUIV_JOBS:-3}
wall=${EQUIV_WALL_S:-1800}
top=hn_top
: "${LIB_FILES:?Liberty files not set}"

# INPUTS
# The checker refuses inputs in its working folder and paths through links, so
# they go one folder below the real working folder.
lib_list=
lib_options=()
setup_work() {
  rm -rf "$1"
  mkdir -p "$1/in/lib"
  work=$(realpath "$1")
  local libs=() lib name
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
  lib_list=$(IFS=,; echo "${libs[*]}")
}

# Module names of a netlist, in the order written
modules_of() {
  sed -n 's/^module \([^ (]*\).*/\1/p' "$1"
}

# Modules of a netlist that one of its modules instantiates
children_of() {
  awk -v name="$2" '
    NR == FNR { if ($1 == "module") { n = $2; sub(/\(.*/, "", n); known[n] = 1 }; next }
    $1 == "module" { n = $2; sub(/\(.*/, "", n); inside = (n == name); next }
    /^endmodule/ { inside = 0 }
    inside && ($1 in known) && !($1 in seen) { seen[$1] = 1; print $1 }' "$1" "$1"
}

# A copy of a netlist without the named modules, which the job takes as boxes
cut_modules() {
  awk -v drop="$3" '
    BEGIN { n = split(drop, names, " "); for (i = 1; i <= n; i++) boxed[names[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in boxed) }
    !skip { print }
    /^endmodule/ { skip = 0 }' "$1" >"$2"
}

# REFERENCE
# An x of the RTL (a read past the end of an array, an undriven bit) may take any
# value in the netlist, as synthesis is free to choose it.
golden_x=free
write_reference() {
  local filelist=$1 module=$2
  shift 2
  gatesyn ref --top "$module" "${lib_options[@]}" --ignore-assertions "$@" \
    -F "$filelist" -o "$work/in/ref.v" --findings "$work/in/ref.findings" \
    >"$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log"; return 1; }
  golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.findings"; then
    golden_x=dont_care
  fi
}

# JOB
# Registers start from the reset, in which rst_ni is low, so that state codes
# that synthesis chose need not match the RTL's power-up values.
write_rtl_job() {
  local golden_top=$1 candidate_top=$2
  shift 2
  cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$golden_top'
verilog_design2_top: '$candidate_top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 4
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
trace_vcd: 'difference.vcd'
JOB
  local line
  for line in "$@"; do echo "$line" >>"$work/job.yaml"; done
}

# RUN
# The last line gives the job, the exit status and the time.
run_job() {
  local name=$1 start status
  start=$(date +%s)
  set +e
  (cd "$work" && eqcheck --config job.yaml >run.log 2>&1)
  status=$?
  set -e
  grep -h 'Verdict:' "$work/run.log" | tail -n 1 | sed 's/^.*Verdict:/  verdict:/' | cut -c1-400 || true
  echo "eqcheck: $name exit $status in $(($(date +%s) - start)) s"
  return $status
}

mode=$1
shift
case $mode in
  unit)
    filelist=$1 netlist=$2 module=$3
    shift 3
    dir=$1
    shift
    defines=()
    for define in "$@"; do defines+=(-D "$define"); done
    setup_work "$dir"
    # Modules that synthesis kept inside the unit are proved on their own, so
    # they are boxes on both sides here.
    boxes=()
    drop=
    for child in $(children_of "$netlist" "$module"); do
      boxes+=(--blackbox "${child%%\$*}")
      drop="$drop $child"
    done
    # A unit placed twice may be written in variants (hn_fifo, hn_fifo$1), each
    # of which holds the whole of its RTL.
    write_reference "$filelist" "${module%%\$*}" "${defines[@]}" "${boxes[@]}"
    cut_modules "$netlist" "$work/in/net.v" "$drop"

    write_rtl_job "${module%%\$*}" "$module"
    run_job "unit $module"
    ;;

  top)
    filelist=$1 netlist=$2 dir=$3
    shift 3
    setup_work "$dir"
    options=()
    for define in "$@"; do options+=(-D "$define"); done
    drop=
    for module in $(children_of "$netlist" $top); do
      options+=(--blackbox "${module%%\$*}")
      drop="$drop $module"
    done
    write_reference "$filelist" $top "${options[@]}"
    cut_modules "$netlist" "$work/in/net.v" "$drop"
    # The reset synchronizer is the one register here that drives clears, and
    # the golden names it by a made-up word, so the control rule finds no
    # partner for it. The rule is turned off, and plain controls are asked
    # for instead: clocks through buffers alone and clears from one input or
    # synchronizer.
    write_rtl_job $top $top 'control_rule: off' 'controls: plain'
    run_job "top $top (units as boxes)"
    ;;

  units)
    filelist=$1 netlist=$2 dir=$3
    shift 3
    mkdir -p "$dir"
    dir=$(realpath "$dir")
    status=0
    modules_of "$netlist" | grep -vx $top |
      xargs -P "$jobs" -I{} sh -c '"$0" unit "$@" || echo "eqcheck: unit $3 not proved"' \
        "$0" "$filelist" "$netlist" {} "$dir/{}" "$@" >"$dir/units.log" 2>&1 || status=1
    grep -e '^eqcheck:' -e 'verdict:' "$dir/units.log" || true
    "$0" top "$filelist" "$netlist" "$dir/$top" "$@" || status=1
    failed=$(grep -c '^eqcheck: unit .* not proved' "$dir/units.log" || true)
    [ "$failed" -eq 0 ] || status=1
    echo "eqcheck: $failed of $(modules_of "$netlist" | grep -vcx $top) units not proved"
    exit $status
    ;;

  gates)
    golden=$1 candidate=$2 dir=$3
    setup_work "$dir"
    cp "$golden" "$work/in/golden.v"
    cp "$candidate" "$work/in/net.v"
    cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/golden.v']
  - ['in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: strict
clock: ['clk_i']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
trace_vcd: 'difference.vcd'
JOB
    run_job "gates $(basename "$candidate") against $(basename "$golden")"
    ;;

  *)
    echo "eqcheck.sh: unknown mode $mode" >&2
    exit 2
    ;;
esac
