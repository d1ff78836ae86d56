#!/usr/bin/env bash
# Draws mutant lines from the unit RTL and appends rows to table.tsv.
# Lines are drawn with shuf from a fixed random source, half from control logic.
# A row is: id unit file line class operator old-text new-text test
set -eu
cd "$(dirname "$0")/../.."
count=${1:-30}
table=dv/mutants/table.tsv
seed=20261220
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Operators, tried in this order on a drawn line; the first that matches is used
operators=(
  '==|!='
  '!=|=='
  '&&|\|\|'
  '\|\||&&'
  '<=|<'
  '>=|>'
  ' < | <= '
  ' > | >= '
  " + 1'b1| - 1'b1"
  ' + | - '
  "1'b1|1'b0"
  "1'b0|1'b1"
  '!|'
)

# Candidate lines: statements with an operator, outside assertions and comments
for f in rtl/*/hn_*.sv; do
  unit=$(basename "$(dirname "$f")")
  [[ $unit == common ]] && continue
  awk -v f="$f" -v u="$unit" '
    /HN_ASSERT|HN_COVER|^ *\/\/|assert|\$error|localparam|parameter|import/ { next }
    /(==|!=|&&|\|\||<=|>=| < | > | \+ |1.b[01]|!)/ {
      class = ($0 ~ /(if |else|case|valid|ready|state|_en|count|full|empty|busy|idle|gnt|grant|pend)/) ? "control" : "data"
      print class "\t" u "\t" f "\t" NR
    }' "$f"
done >"$work/candidates"

for class in control data; do
  grep "^$class" "$work/candidates" | shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed-$class" -nosalt -pbkdf2 </dev/zero 2>/dev/null) -n $((count / 2)) >>"$work/drawn"
done

next_id=$(( $( (grep -c . "$table" 2>/dev/null || true) | head -n 1) ))
[[ -f $table ]] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
while IFS=$'\t' read -r class unit file line; do
  text=$(sed -n "${line}p" "$file")
  for op in "${operators[@]}"; do
    from=${op%%|*}
    to=${op#*|}
    [[ $op == '&&|\|\|' ]] && { from='&&'; to='||'; }
    [[ $op == '\|\||&&' ]] && { from='||'; to='&&'; }
    if [[ $text == *"$from"* ]]; then
      new=${text/"$from"/"$to"}
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
        "$(echo "$text" | sed 's/^ *//')" "$(echo "$new" | sed 's/^ *//')" "unit_$unit" >>"$table"
      next_id=$((next_id + 1))
      break
    fi
  done
done <"$work/drawn"
