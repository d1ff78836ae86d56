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
root=$(pwd)
killed=0
bad=0
mkdir -p "$BUILD"
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ $id == id || $id == \#* ]] && continue
  [[ " $* " == *" $unit "* ]] || continue
  copy="$BUILD/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  current=$(sed -n "${line}p" "$file" | sed 's/^ *//')
  if [[ $current != "$old" ]]; then
    echo "GONE     $id $file:$line no longer holds the drawn text"
    bad=$((bad + 1))
    continue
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
    echo "NOBUILD  $id $file:$line"
    bad=$((bad + 1))
    continue
  fi
  spec=$(awk -v t="$test" '$1 == t' dv/tests.list | head -n 1)
  if [[ -z $spec ]]; then
    echo "NOTEST   $id $test is not in dv/tests.list"
    bad=$((bad + 1))
    continue
  fi
  read -r _ flist top seed _ plusargs <<<"$spec"
  (cd "$copy" && timeout 600 $SIM -F "$copy/$flist" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" ${plusargs:-} </dev/null) \
    >"$copy/test.log" 2>&1
  rc=$?
  if [[ $rc -eq 124 ]]; then
    echo "TIMEOUT  $id $file:$line ($test)"
    bad=$((bad + 1))
  elif [[ $rc -ne 0 ]] && grep -qE "$SIM_RUNTIME_FAIL" "$copy/test.log"; then
    echo "KILLED   $id $file:$line by $test"
    killed=$((killed + 1))
  elif [[ $rc -ne 0 ]] || ! grep -q '^PASS' "$copy/test.log"; then
    echo "NORUN    $id $file:$line ($test) ended without a run-time failure or a PASS line"
    bad=$((bad + 1))
  elif [[ -f $known ]] && reason=$(awk -F'\t' -v m="$id" '$1 == m { print $2 }' "$known") && [[ -n $reason ]]; then
    # A survivor listed as proved by equiv.sh counts only when the proof passes in this run
    if [[ $reason == *equiv.sh* ]]; then
      if dv/mutants/equiv.sh "$id" "$copy/equiv" >"$copy/equiv.log" 2>&1; then
        echo "EQUIV    $id $file:$line survives ($test), proved equal by equiv.sh, log $copy/equiv.log"
        killed=$((killed + 1))
      else
        echo "UNPROVED $id $file:$line survives ($test), listed as equivalent but not proved, log $copy/equiv.log"
        bad=$((bad + 1))
      fi
    else
      echo "KNOWN    $id $file:$line survives ($test), listed: $reason"
    fi
  else
    echo "SURVIVED $id $file:$line ($test)"
    bad=$((bad + 1))
  fi
done <"$table"
echo "$killed passed, $bad failed"
[[ $bad -eq 0 ]]
