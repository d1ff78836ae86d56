#!/usr/bin/env bash
# Runs a test list in Verilator with line, branch and user coverage, merges the coverage of
# every run and reports it against the targets. Prints a tally as its last line.
# A list line is: name file-list top seed status [plusargs...], as for run_tests.sh. Each
# distinct file list, top and set of +define+ options is built once, and every test of it
# is picked at run time by its plusargs.
set -u
list=$1
: "${BUILD:?build folder not set}"
VERILATOR=${VERILATOR:-verilator}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}
JOBS=${JOBS:-$(nproc)}
# Wall-clock limits only stop a hung run; the testbenches' cycle watchdogs decide failures
TEST_TIMEOUT=${TEST_TIMEOUT:-3600}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
export BUILD VERILATOR TEST_TIMEOUT BUILD_TIMEOUT JOBS root
start=$SECONDS

# The Verilator runtime is the same in every build, so a compiler cache saves most of its
# compile after the first build.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR="$BUILD/ccache" CCACHE_BASEDIR="$BUILD" CCACHE_NOHASHDIR=1 \
    CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# A top-level build gets up to TOP_BUILD_JOBS compile jobs, any other build one
TOP_BUILD_JOBS=${TOP_BUILD_JOBS:-$(((JOBS + 1) / 2))}

# Compiler optimization of the unit and top-level builds. The slow-path code (constructors
# and coverage tables) stays at -O0 in both. At -Og the unit_arb_ent build compiled in 187 s
# of CPU time against 184 s at -O0 and 248 s at -O1, and its run took 99 s against 345 s and
# 68 s, with the same coverage file in all three.
UNIT_OPT=${UNIT_OPT:--Og}
TOP_OPT=${TOP_OPT:--O0}

# CONFIGURATIONS
# One line per test: name config seed status runtime-plusargs
: >"$BUILD/tests.txt"
: >"$BUILD/configs.txt"
while read -r name flist top seed known plusargs; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  defines=""
  runargs=""
  for a in ${plusargs:-}; do
    if [[ "$a" == +define+* ]]; then defines+=" $a"; else runargs+=" $a"; fi
  done
  config=$(echo "$flist $top$defines" | tr -c 'A-Za-z0-9_\n' '_')
  grep -qx "$config $flist $top$defines" "$BUILD/configs.txt" 2>/dev/null ||
    echo "$config $flist $top$defines" >>"$BUILD/configs.txt"
  echo "$name $config $top $seed ${known:--}$runargs" >>"$BUILD/tests.txt"
done <"$list"

# BUILDS
build_one() {
  local config=$1 flist=$2 top=$3
  shift 3
  local dir="$BUILD/$config" jobs=${BUILD_JOBS:-1} opt=$UNIT_OPT
  [[ "$flist" == dv/tb/* ]] && opt=$TOP_OPT
  mkdir -p "$dir"
  rm -f "$dir/build.ok"
  local t0=$SECONDS
  if (cd "$dir" && timeout "$BUILD_TIMEOUT" "$VERILATOR" --binary --timing --assert \
    --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
    "$root/dv/vlt_cover.vlt" -F "$root/$flist" --top-module "$top" "$@" \
    -Mdir obj -o "V$top" -MAKEFLAGS OPT_FAST="$opt" -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL="$opt" \
    --build-jobs "$jobs") >"$dir/build.log" 2>&1; then
    touch "$dir/build.ok"
    echo "built $config ($((SECONDS - t0))s)"
  else
    echo "BUILD FAILED $config ($((SECONDS - t0))s), log $dir/build.log"
  fi
}

# RUNS
run_one() {
  local name=$1 config=$2 top=$3 seed=$4 known=$5
  shift 5
  local dir="$BUILD/$config" log="$BUILD/runs/$name.log" t0=$SECONDS result line
  mkdir -p "$BUILD/runs/$name"
  rm -f "$BUILD/cov/$name.dat"
  if [[ ! -f "$dir/build.ok" ]]; then
    echo "not built, log $dir/build.log" >"$log"
    result=fail
  elif (cd "$BUILD/runs/$name" && timeout "$TEST_TIMEOUT" "$dir/obj/V$top" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$BUILD/cov/$name.dat" "$@" </dev/null) >"$log" 2>&1 &&
    grep -q '^PASS' "$log" && [[ -f "$BUILD/cov/$name.dat" ]]; then
    result=pass
  else
    result=fail
  fi
  local secs=$((SECONDS - t0))
  if [[ $result == pass ]]; then
    line="PASS  $name (${secs}s)"
  elif [[ "$known" == known ]]; then
    line="KNOWN $name (${secs}s) fails, listed as a known issue, log $log"
  else
    line="FAIL  $name (${secs}s), log $log"
  fi
  echo "$line" >>"$BUILD/runs.txt"
  echo "$line"
}

# SCHEDULE
# Builds and runs share JOBS slots. A top-level build holds as many slots as it gets compile
# jobs, any other build one slot, and a run one. Free slots go to the first ready entry of one
# queue: the top-level builds, the enterprise one first, then the runs of dv/long_tests.txt,
# longest first, then the other builds, then the other runs in list order. A run is ready once
# its own build has ended.
long_rank() {
  awk 'NR == FNR { if ($1 !~ /^#/ && NF) rank[$1] = ++n; next }
       { print (($1 in rank) ? rank[$1] : 0), FNR, $0 }' "$root/dv/long_tests.txt" "$BUILD/tests.txt"
}
mapfile -t queue < <(
  { grep ' dv/tb/[^ ]*enterprise' "$BUILD/configs.txt"
    grep ' dv/tb/' "$BUILD/configs.txt" | grep -v ' dv/tb/[^ ]*enterprise'; } | sed 's/^/build /'
  long_rank | awk '$1 > 0' | sort -n -k1,1 | cut -d' ' -f3- | sed 's/^/run /'
  grep -v ' dv/tb/' "$BUILD/configs.txt" | sed 's/^/build /'
  long_rank | awk '$1 == 0' | sort -n -k2,2 | cut -d' ' -f3- | sed 's/^/run /'
)

mkdir -p "$BUILD/cov" "$BUILD/runs"
: >"$BUILD/runs.txt"
declare -A held=() build_of=() ended=()
free=$JOBS
set -f
while :; do
  kept=()
  for entry in "${queue[@]}"; do
    fields=($entry)
    if ((free < 1)); then
      kept+=("$entry")
    elif [[ ${fields[0]} == build ]]; then
      slots=1
      [[ ${fields[2]} == dv/tb/* ]] && slots=$TOP_BUILD_JOBS
      ((slots > free)) && slots=$free
      BUILD_JOBS=$slots build_one "${fields[@]:1}" &
      held[$!]=$slots
      build_of[$!]=${fields[1]}
      free=$((free - slots))
    elif [[ -n "${ended[${fields[2]}]:-}" ]]; then
      run_one "${fields[@]:1}" &
      held[$!]=1
      free=$((free - 1))
    else
      kept+=("$entry")
    fi
  done
  queue=("${kept[@]}")
  ((${#held[@]})) || break
  wait -n -p done_pid
  free=$((free + held[$done_pid]))
  unset "held[$done_pid]"
  if [[ -n "${build_of[$done_pid]:-}" ]]; then
    ended[${build_of[$done_pid]}]=1
  fi
done
set +f

# A test that never started or left no result line fails
while read -r name _ _ _ known _; do
  grep -q "^[A-Z]* *$name (" "$BUILD/runs.txt" && continue
  if [[ "$known" == known ]]; then
    echo "KNOWN $name did not run, listed as a known issue" | tee -a "$BUILD/runs.txt"
  else
    echo "FAIL  $name did not run" | tee -a "$BUILD/runs.txt"
  fi
done <"$BUILD/tests.txt"

# COVERAGE
echo "tests ran in $((SECONDS - start))s"
dats=("$BUILD"/cov/*.dat)
if [[ -f "${dats[0]}" ]] && "$VERILATOR_COVERAGE" -write "$BUILD/merged.dat" "${dats[@]}" >"$BUILD/merge.log" 2>&1; then
  python3 "$root/dv/cov_report.py" "$BUILD/merged.dat" "$root" "$root/dv/coverage_waivers.txt" "$BUILD/holes.txt" \
    | tee "$BUILD/report.txt"
  report_rc=${PIPESTATUS[0]}
  # A report that ended badly without a failed check, or checked nothing, fails
  if [[ $report_rc -ne 0 ]] && ! grep -q '^FAIL' "$BUILD/report.txt"; then
    echo "FAIL  coverage report exited $report_rc" | tee -a "$BUILD/report.txt"
  elif ! grep -q '^PASS\|^FAIL' "$BUILD/report.txt"; then
    echo "FAIL  coverage report checked nothing" | tee -a "$BUILD/report.txt"
  fi
else
  echo "FAIL  coverage merge, log $BUILD/merge.log" | tee "$BUILD/report.txt"
fi

passed=$(grep -c '^PASS' "$BUILD/runs.txt" "$BUILD/report.txt" | awk -F: '{s += $2} END {print s}')
failed=$(grep -c '^FAIL' "$BUILD/runs.txt" "$BUILD/report.txt" | awk -F: '{s += $2} END {print s}')
known=$(grep -c '^KNOWN' "$BUILD/runs.txt")
echo "known issues failing: $known"
echo "wall time $((SECONDS - start))s"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
