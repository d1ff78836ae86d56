#!/usr/bin/env bash
# Proves one mutant of table.tsv equal to its unit in both builds: MUTANT WORKDIR.
# The unit and its mutated copy are read with every RAM wrapper as a black box, and every
# output and every net of the same name in both must be proved equal.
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

# The net the mutated line assigns, if any, and a net that only renames it are left
# unmatched. They need not be equal in both, as long as every output and every other net
# of the same name is.
lhs=$(sed -n 's/^\([A-Za-z_][A-Za-z0-9_]*\)\(\[[^]]*\]\)* *<\?=[^=].*/\1/p' <<<"$old")
printf '%s\n' $lhs >"$work/unmatched.txt"
[[ -n $lhs ]] && sed -n "s/^ *assign \([A-Za-z_][A-Za-z0-9_]*\) = $lhs;\$/\1/p" "$file" >>"$work/unmatched.txt"

sources() {
  local side=$1
  echo "$work/$side/hn_pkg.sv $work/$side/hn_fifo.sv $work/$side/hn_rr_pick.sv" \
    "$work/$side/hn_ram_1p.sv $work/$side/hn_ram_1r1w.sv" \
    "$(grep -v -e '^[+-]' -e '^$' "rtl/$unit/$unit.f" | sed "s#^#$work/$side/#" | tr '\n' ' ')"
}

# PROOF OF EACH BUILD
# Asynchronous resets become synchronous ones, which the SAT model of the induction needs.
# The arbiter of the full enterprise build keeps flops for every SQ, and reading it took over
# 8 minutes, so its proof runs at 64 queue pairs, the size of the enterprise layout.
status=0
for build in boot enterprise; do
  define=
  label=$build
  [[ $build == enterprise ]] && define=-DHN_ENTERPRISE
  if [[ $build == enterprise && $unit == arb ]]; then
    define+=" -DHN_NUM_IOQ=64"
    label+=" at 64 queue pairs"
  fi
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
    echo "equiv_make -blacklist $work/unmatched.txt gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_struct"
    echo "equiv_simple -seq 2"
    echo "equiv_induct -seq 2"
    echo "equiv_status -assert"
  } >"$script"
  if (cd "$work" && timeout 900 yosys -ql "$work/$build.log" "$script" </dev/null >/dev/null 2>&1) &&
    grep -q 'Equivalence successfully proven' "$work/$build.log"; then
    echo "PROVED   $id $label: $(grep -o '[0-9]* are proven' "$work/$build.log" | head -n 1) equal"
  else
    echo "UNPROVED $id $label, log $work/$build.log"
    status=1
  fi
done
cd "$root"
exit $status
