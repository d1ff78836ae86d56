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
# The top-level testbenches build longest, so they start first.
build_one() {
  local config=$1 flist=$2 top=$3
  shift 3
  local dir="$BUILD/$config" jobs=2
  mkdir -p "$dir"
  rm -f "$dir/build.ok"
  # The top-level builds are the long pole, so they get more compile jobs
  [[ "$flist" == dv/tb/* ]] && jobs=$((JOBS > 4 ? JOBS / 2 : 2))
  local t0=$SECONDS
  if (cd "$dir" && timeout "$BUILD_TIMEOUT" "$VERILATOR" --binary --timing --assert \
    --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
    "$root/dv/vlt_cover.vlt" -F "$root/$flist" --top-module "$top" "$@" \
    -Mdir obj -o "V$top" -CFLAGS -O0 --build-jobs "$jobs") >"$dir/build.log" 2>&1; then
    touch "$dir/build.ok"
    echo "built $config ($((SECONDS - t0))s)"
  else
    echo "BUILD FAILED $config ($((SECONDS - t0))s), log $dir/build.log"
  fi
}
export -f build_one
{ grep ' dv/tb/' "$BUILD/configs.txt"; grep -v ' dv/tb/' "$BUILD/configs.txt"; } |
  xargs -P "$JOBS" -L 1 bash -c 'build_one "$@"' _

# RUNS
run_one() {
  local name=$1 config=$2 top=$3 seed=$4 known=$5
  shift 5
  local dir="$BUILD/$config" log="$BUILD/runs/$name.log" t0=$SECONDS result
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
    echo "PASS  $name (${secs}s)"
  elif [[ "$known" == known ]]; then
    echo "KNOWN $name (${secs}s) fails, listed as a known issue, log $log"
  else
    echo "FAIL  $name (${secs}s), log $log"
  fi
}
export -f run_one
mkdir -p "$BUILD/cov" "$BUILD/runs"
# Longest first, so the slow top-level runs do not end the list alone
{ grep 'perf_rand_read' "$BUILD/tests.txt"; grep -v 'perf_rand_read' "$BUILD/tests.txt"; } |
  xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _ | tee "$BUILD/runs.txt"

# COVERAGE
echo "tests ran in $((SECONDS - start))s"
dats=("$BUILD"/cov/*.dat)
if [[ -f "${dats[0]}" ]] && "$VERILATOR_COVERAGE" -write "$BUILD/merged.dat" "${dats[@]}" >"$BUILD/merge.log" 2>&1; then
  python3 "$root/dv/cov_report.py" "$BUILD/merged.dat" "$root" "$root/dv/coverage_waivers.txt" "$BUILD/holes.txt" \
    | tee "$BUILD/report.txt"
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
