#!/usr/bin/env bash
# Proves one mutant of table.tsv equal to its unit in both builds: MUTANT WORKDIR.
# The unit and its mutated copy are read with every RAM wrapper as a black box, and every
# output, register and RAM pin of the copy must be proved equal to the unit's.
set -u
cd "$(dirname "$0")/../.."
id=$1
mkdir -p "$2" && work=$(cd "$2" && pwd)
root=$(pwd)

row=$(awk -F'\t' -v m="$id" '$1 == m' dv/mutants/table.tsv)
[[ -n $row ]] || { echo "$id is not in the mutant table"; exit 1; }
IFS=$'\t' read -r _ unit file line _ old new _ <<<"$row"

# GOLD AND GATE SOURCES
rm -rf "$work/gold" "$work/gate"
for side in gold gate; do
  mkdir -p "$work/$side"
  cp rtl/hn_pkg.sv rtl/common/*.svh rtl/common/hn_fifo.sv rtl/common/hn_rr_pick.sv \
    dv/mutants/equiv/hn_ram_1p.sv dv/mutants/equiv/hn_ram_1r1w.sv "$work/$side/"
  while read -r src; do
    [[ -z $src || $src == [+-]* ]] && continue
    cp "rtl/$unit/$src" "$work/$side/"
  done <"rtl/$unit/$unit.f"
done
python3 - "$file" "$line" "$old" "$new" "$work/gate/$(basename "$file")" <<'PY' || exit 1
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), *sys.argv[3:]
lines = open(path).read().split('\n')
text = lines[line - 1]
if text.strip() != old:
    sys.exit(f"{path}:{line} no longer holds the drawn text")
lines[line - 1] = text[:len(text) - len(text.lstrip())] + new
open(out, 'w').write('\n'.join(lines))
PY

sources() {
  local side=$1
  echo "$work/$side/hn_pkg.sv $work/$side/hn_fifo.sv $work/$side/hn_rr_pick.sv" \
    "$work/$side/hn_ram_1p.sv $work/$side/hn_ram_1r1w.sv" \
    "$(grep -v -e '^[+-]' -e '^$' "rtl/$unit/$unit.f" | sed "s#^#$work/$side/#" | tr '\n' ' ')"
}

# PROOF OF EACH BUILD
# Asynchronous resets become synchronous ones, which the SAT model of the induction needs.
status=0
for build in boot enterprise; do
  define=
  [[ $build == enterprise ]] && define=-DHN_ENTERPRISE
  script="$work/$build.ys"
  {
    for side in gold gate; do
      echo "read_slang -DSYNTHESIS $define -I $work/$side --top hn_$unit $(sources "$side")"
      echo "prep -top hn_$unit"
      echo "flatten"
      echo "async2sync"
      echo "rename hn_$unit $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple -seq 2"
    echo "equiv_induct -seq 2"
    echo "equiv_status -assert"
  } >"$script"
  if (cd "$work" && timeout 900 yosys -ql "$work/$build.log" "$script" </dev/null >/dev/null 2>&1) &&
    grep -q 'Equivalence successfully proven' "$work/$build.log"; then
    echo "PROVED   $id $build: $(grep -o '[0-9]* are proven' "$work/$build.log" | head -n 1) equal"
  else
    echo "UNPROVED $id $build, log $work/$build.log"
    status=1
  fi
done
cd "$root"
exit $status
