#!/usr/bin/env bash
# Applies each mutant of table.tsv to a copy of the tree and runs its test.
# Arguments: the units whose rows run. A mutant is killed only when its test fails at run time;
# a mutant that does not build, a time-out, a test that stops without a
# run-time failure, a survivor and a listed equivalence that fails its proof each fail this run.
set -u
cd "$(dirname "$0")/../.."
: "${SIM:?simulator command not set}" "${BUILD:?build folder not set}" "${SIM_RUNTIME_FAIL:?run-time failure pattern not set}"
table=dv/mutants/table.tsv
known=dv/mutants/known.tsv
JOBS=${JOBS:-$(nproc)}
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
export SIM SIM_SEED_OPT SIM_TOP_OPT SIM_RUNTIME_FAIL BUILD table known
export TIMEFORMAT='%1R %1U %1S'

# ONE MUTANT
# Leaves its report line in BUILD/ID.line, behind its kind: good, known or bad.
run_mutant() {
  [[ -n ${1:-} ]] || return
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$BUILD/$id" out="$BUILD/$id.line" current spec rc reason flist top seed plusargs
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  current=$(sed -n "${line}p" "$file" | sed 's/^ *//')
  if [[ $current != "$old" ]]; then
    echo "bad GONE     $id $file:$line no longer holds the drawn text" >"$out"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, 'w').write('\n'.join(lines))
PY
  if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -DHN_ENTERPRISE -I"$copy/rtl/common" \
    "$copy/rtl/hn_pkg.sv" "$copy"/rtl/common/*.sv -F "$copy/rtl/$unit/$unit.f" --top-module "hn_$unit" \
    </dev/null >"$copy/build.log" 2>&1; then
    echo "bad NOBUILD  $id $file:$line" >"$out"
    return
  fi
  spec=$(cat dv/tests.list dv/release_tests.list 2>/dev/null | awk -v t="$test" '$1 == t' | head -n 1)
  if [[ -z $spec ]]; then
    echo "bad NOTEST   $id $test is in neither test list" >"$out"
    return
  fi
  read -r _ flist top seed _ plusargs <<<"$spec"
  { time (cd "$copy" && timeout 600 $SIM -F "$copy/$flist" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" ${plusargs:-} \
    </dev/null >"$copy/test.log" 2>&1); } 2>"$copy/test.time"
  rc=$?
  if [[ $rc -eq 124 ]]; then
    echo "bad TIMEOUT  $id $file:$line ($test)" >"$out"
  elif [[ $rc -ne 0 ]] && grep -qE "$SIM_RUNTIME_FAIL" "$copy/test.log"; then
    echo "good KILLED   $id $file:$line by $test" >"$out"
  elif [[ $rc -ne 0 ]] || ! grep -q '^PASS' "$copy/test.log"; then
    echo "bad NORUN    $id $file:$line ($test) ended without a run-time failure or a PASS line" >"$out"
  elif [[ -f $known ]] && reason=$(awk -F'\t' -v m="$id" '$1 == m { print $2 }' "$known") && [[ -n $reason ]]; then
    # A survivor listed as proved by equiv.sh counts only when the proof passes in this run
    if [[ $reason == *equiv.sh* ]]; then
      if dv/mutants/equiv.sh "$id" "$copy/equiv" >"$copy/equiv.log" 2>&1; then
        echo "good EQUIV    $id $file:$line survives ($test), proved equal by equiv.sh, log $copy/equiv.log" >"$out"
      else
        echo "bad UNPROVED $id $file:$line survives ($test), listed as equivalent but not proved, log $copy/equiv.log" >"$out"
      fi
    else
      echo "known KNOWN    $id $file:$line survives ($test), listed: $reason" >"$out"
    fi
  else
    echo "bad SURVIVED $id $file:$line ($test)" >"$out"
  fi
}
export -f run_mutant

# ROWS OF THE GIVEN UNITS
rows=()
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  [[ " $* " == *" $unit "* ]] || continue
  rows+=("$id")
  rm -f "$BUILD/$id.line"
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done <"$table" >"$BUILD/rows.bin"

# JOBS mutants at a time, in table order
start=$SECONDS
xargs -0 -r -n 7 -P "$JOBS" bash -c 'run_mutant "$@"' _ <"$BUILD/rows.bin"

# REPORT
# In table order. A mutant that left no line did not run to its end and fails.
killed=0
bad=0
cpu_total=0
for id in "${rows[@]}"; do
  if ! read -r kind text <"$BUILD/$id.line" 2>/dev/null; then
    kind=bad
    text="FAILED   $id left no result, log folder $BUILD/$id"
  fi
  cpu=0
  if read -r _ user sys <"$BUILD/$id/test.time" 2>/dev/null; then
    cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.1f", u + s }')
    cpu_total=$(awk -v a="$cpu_total" -v b="$cpu" 'BEGIN { print a + b }')
    text="$text (cpu ${cpu}s)"
  fi
  echo "$text"
  case $kind in
    good) killed=$((killed + 1)) ;;
    bad) bad=$((bad + 1)) ;;
  esac
done
echo "wall time $((SECONDS - start))s on $JOBS jobs, cpu time of the mutant tests ${cpu_total%.*}s"
echo "$killed passed, $bad failed"
[[ $bad -eq 0 ]]
