#!/usr/bin/env bash
# A proof counts as passed only when SymbiYosys reports PASS, so FAIL, UNKNOWN, TIMEOUT
# and ERROR all fail the run.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
: "${SIM:?simulator command not set}" "${SIM_TOP_OPT:?top option not set}" "${SIM_SEED_OPT:?seed option not set}"
BUILD=${BUILD:-$root/build/formal}
mkdir -p "$BUILD"

# proof file and task
proofs=(
  "hn_fv_trk bmc"
  "hn_fv_trk cover"
  "hn_fv_cq bmc"
  "hn_fv_cq cover"
)

# file list, top and seed of each simulation
sims=(
  "hn_fv_trk.f tb_hn_fv_trk 1"
  "hn_fv_trk.f tb_hn_fv_trk 2"
  "hn_fv_cq.f tb_hn_fv_cq 1"
  "hn_fv_cq.f tb_hn_fv_cq 2"
)

passed=0
failed=0

# Proofs run side by side, and each is judged once all have ended
for entry in "${proofs[@]}"; do
  read -r name task <<<"$entry"
  dir="$BUILD/${name}_$task"
  (
    start=$SECONDS
    cd "$here" && sby -f -d "$dir" "$name.sby" "$task" >"$dir.log" 2>&1
    echo "$? $((SECONDS - start))" >"$dir.rc"
  ) &
done
wait

for entry in "${proofs[@]}"; do
  read -r name task <<<"$entry"
  dir="$BUILD/${name}_$task"
  read -r rc secs <"$dir.rc" || { rc=255; secs=0; }
  if [[ $rc -eq 0 ]] && grep -q '^PASS' "$dir/status" 2>/dev/null; then
    passed=$((passed + 1))
    echo "PASS  $name $task (${secs}s)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name $task (${secs}s, rc $rc), log $dir.log"
    grep -E 'summary:|DONE' "$dir.log" | tail -n 8 | sed 's/^/    /'
  fi
done

for entry in "${sims[@]}"; do
  read -r flist top seed <<<"$entry"
  log="$BUILD/${top}_$seed.log"
  start=$SECONDS
  if (cd "$BUILD" && timeout 900 $SIM -F "$here/$flist" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed") \
    >"$log" 2>&1 && grep -q '^PASS' "$log"; then
    passed=$((passed + 1))
    echo "PASS  $top seed $seed ($((SECONDS - start))s)"
  else
    failed=$((failed + 1))
    echo "FAIL  $top seed $seed ($((SECONDS - start))s), log $log"
    grep -E 'ERROR|Error|error' "$log" | sort | uniq -c | sort -rn | head -n 6 | sed 's/^/    /'
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
