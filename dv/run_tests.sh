#!/usr/bin/env bash
# Runs every test of a list and prints the tally as its last line.
# A list line is: name file-list top seed status [plusargs...]. Status "known" marks a listed
# known issue, whose failure is reported but does not fail the run, and "-" any other test.
# A plusarg +RANDOM_INIT=N asks for a random initial state of the design with seed N. It is
# replaced by the simulator's option from SIM_RANDOM_INIT, whose @INIT_SEED@ becomes N, and a
# row that asks for it fails when SIM_RANDOM_INIT is not set.
set -u
list=$1
: "${SIM:?simulator command not set}" "${BUILD:?build folder not set}"
mkdir -p "$BUILD"
root=$(cd "$(dirname "$0")/.." && pwd)
passed=0
failed=0
known_failed=0
while read -r name flist top seed known plusargs; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  log="$BUILD/$name.log"
  start=$SECONDS
  args=()
  runnable=1
  for arg in ${plusargs:-}; do
    if [[ "$arg" == +RANDOM_INIT=* ]]; then
      if [[ -z "${SIM_RANDOM_INIT:-}" ]]; then
        runnable=0
        echo "random initial state asked for, but SIM_RANDOM_INIT is not set" >"$log"
      else
        args+=(${SIM_RANDOM_INIT//@INIT_SEED@/${arg#+RANDOM_INIT=}})
      fi
    else
      args+=("$arg")
    fi
  done
  if [[ $runnable == 1 ]] \
    && (cd "$BUILD" && timeout 900 $SIM -F "$root/$flist" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" "${args[@]}" </dev/null) >"$log" 2>&1 \
    && grep -q '^PASS' "$log"; then
    result=pass
  else
    result=fail
  fi
  secs=$((SECONDS - start))
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    echo "PASS  $name (${secs}s)"
  elif [[ "${known:-}" == known ]]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (${secs}s) fails, listed as a known issue, log $log"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (${secs}s), log $log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
done <"$list"
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
