#!/usr/bin/env bash
# Runs every test of a list, JOBS at a time, and prints the tally as its last line.
# A list line is: name file-list top seed status [plusargs...]. Status "known" marks a listed
# known issue, whose failure is reported but does not fail the run, and "-" any other test.
# A plusarg +RANDOM_INIT=N asks for a random initial state of the design with seed N. It is
# replaced by the simulator's option from SIM_RANDOM_INIT, whose @INIT_SEED@ becomes N, and a
# row that asks for it fails when SIM_RANDOM_INIT is not set.
set -u
list=$1
: "${SIM:?simulator command not set}" "${BUILD:?build folder not set}"
[[ -f $list ]] || { echo "FAIL  test list $list not found"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
JOBS=${JOBS:-$(nproc)}
export SIM SIM_SEED_OPT SIM_TOP_OPT BUILD root
export SIM_RANDOM_INIT=${SIM_RANDOM_INIT:-}

# Runs of one file list, top and define set share one compiled image when the simulator
# keeps a cache (SIM_CACHE_OPT). The image is written whole under a new name and then
# linked into place, so runs that start together at worst compile it twice.
SIM_CACHE=""
[[ -n ${SIM_CACHE_OPT:-} ]] && SIM_CACHE="$SIM_CACHE_OPT $BUILD/cache"
export SIM_CACHE

# Wall time, then user and system time of the whole process tree
export TIMEFORMAT='%1R %1U %1S'

# ONE TEST
# Each test runs in a folder of its own and leaves its log and a result file.
run_one() {
  local name=$1 flist=$2 top=$3 seed=$4
  shift 5
  local log="$BUILD/$name.log" runnable=1 result=fail wall user sys
  local args=()
  for arg in "$@"; do
    if [[ "$arg" == +RANDOM_INIT=* ]]; then
      if [[ -z "$SIM_RANDOM_INIT" ]]; then
        runnable=0
        echo "random initial state asked for, but SIM_RANDOM_INIT is not set" >"$log"
      else
        args+=(${SIM_RANDOM_INIT//@INIT_SEED@/${arg#+RANDOM_INIT=}})
      fi
    else
      args+=("$arg")
    fi
  done
  mkdir -p "$BUILD/$name"
  if [[ $runnable == 1 ]]; then
    { time (cd "$BUILD/$name" && timeout 1800 $SIM -F "$root/$flist" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" \
      $SIM_CACHE "${args[@]}" </dev/null >"$log" 2>&1); } 2>"$BUILD/$name.time" && grep -q '^PASS' "$log" && result=pass
  fi
  read -r wall user sys 2>/dev/null <"$BUILD/$name.time" || { wall=0; user=0; sys=0; }
  echo "$result $wall $(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.1f", u + s }')" >"$BUILD/$name.result"
}
export -f run_one

rows=$(grep -v -E '^[[:space:]]*(#|$)' "$list")
[[ -n $rows ]] || { echo "FAIL  test list $list holds no test"; echo "0 passed, 1 failed"; exit 1; }
while read -r name _; do rm -f "$BUILD/$name.result" "$BUILD/$name.time"; done <<<"$rows"

# The tests of dv/long_tests.txt start first, longest first, then the rest in list order
start=$SECONDS
awk 'NR == FNR { if ($1 !~ /^#/ && NF) rank[$1] = ++n; next }
     { print (($1 in rank) ? rank[$1] : n + 1), FNR, $0 }' "$root/dv/long_tests.txt" - <<<"$rows" |
  sort -n -k1,1 -k2,2 | cut -d' ' -f3- |
  xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _

# REPORT
# In list order. A test without a result file did not run to its end and fails.
passed=0
failed=0
known_failed=0
cpu_total=0
while read -r name flist top seed known plusargs; do
  log="$BUILD/$name.log"
  read -r result secs cpu 2>/dev/null <"$BUILD/$name.result" || { result=fail; secs=0; cpu=0; }
  cpu_total=$(awk -v a="$cpu_total" -v b="$cpu" 'BEGIN { print a + b }')
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    echo "PASS  $name (${secs}s, cpu ${cpu}s)"
  elif [[ "${known:-}" == known ]]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (${secs}s, cpu ${cpu}s) fails, listed as a known issue, log $log"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (${secs}s, cpu ${cpu}s), log $log"
    tail -n 20 "$log" 2>/dev/null | sed 's/^/    /'
  fi
done <<<"$rows"
echo "known issues failing: $known_failed"
echo "wall time $((SECONDS - start))s on $JOBS jobs, cpu time of the tests ${cpu_total%.*}s"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
