#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
limit=300

if ! command -v rumur >/dev/null; then
  echo "rumur not found (Debian package rumur)" >&2
  exit 2
fi
mkdir -p "$out"

status=0
for model in hn_queue hn_cqpipe hn_function; do
  log="$out/$model.log"

  # The function model checks progress with its liveness property, because
  # its host budgets run out and leave a final state with nothing to do.
  options="--threads 1"
  if [ "$model" = hn_function ]; then
    options="$options --deadlock-detection off"
  fi

  # generate and build the checker
  if ! rumur --quiet $options "$here/$model.m" --output "$out/$model.c" ||
     ! cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread; then
    echo "$model: build failed" >&2
    status=1
    continue
  fi

  # check
  start=$(date +%s)
  timeout "$limit" "$out/$model" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -n 1)
  if [ "$rc" -eq 124 ]; then
    echo "$model: FAIL, still running after $limit s" >&2
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "$model: FAIL, see $log" >&2
    grep -A 2 -E 'error trace for the error|liveness property .* violated' "$log" |
      grep -v -e 'error trace for the error' -e '^[[:space:]]*$' | head -n 1 >&2
    status=1
  else
    echo "$model: pass, $states, $seconds s"
  fi
done
exit "$status"
