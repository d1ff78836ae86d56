#!/usr/bin/env bash
# Draws mutant lines from the unit RTL and appends rows to table.tsv.
# Lines are drawn with shuf from a fixed random source, half from control logic.
# A row is: id unit file line class old-text new-text test
set -eu
cd "$(dirname "$0")/../.."
count=${1:-30}
table=dv/mutants/table.tsv
seed=20261220
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Operators, tried in this order on a drawn line; the first that matches is used.
# A nonblocking assignment's "<=" is not an operator and is skipped.
mutate() {
  python3 - "$1" <<'PY'
import sys
text = sys.argv[1]
ops = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), ("<=", "<"), (">=", ">"),
       (" < ", " <= "), (" > ", " >= "), (" + 1'b1", " - 1'b1"), (" + ", " - "),
       ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("!", "")]


def nba_end(line):
    # The first "<=" outside parentheses with no "=" before it assigns.
    depth = 0
    for i, ch in enumerate(line):
        if ch == "(":
            depth += 1
        elif ch == ")":
            depth -= 1
        elif depth == 0 and line.startswith("<=", i):
            return i + 2
        elif depth == 0 and ch == "=" and line[i - 1:i] not in ("!", "<", ">", "=") \
                and line[i + 1:i + 2] != "=":
            return 0
    return 0


def in_cast(body, at):
    close = body.find(")", at)
    return close >= 0 and body[close + 1:close + 2] == "'"


cut = nba_end(text)
head, body = text[:cut], text[cut:]
for old, new in ops:
    at = body.find(old)
    while at >= 0 and ((old == "!" and body[at + 1:at + 2] == "=") or
                       (old == " + " and in_cast(body, at))):
        at = body.find(old, at + 1)
    if at >= 0:
        print(head + body[:at] + new + body[at + len(old):])
        break
PY
}

# The test that runs a unit's mutants: its own enterprise test where it has one
test_for() {
  case $1 in
    dma | buf | mport) echo unit_dma_ent ;;
    cmb) echo unit_cmb ;;
    beif | rst) echo top_en_clear_enterprise ;;
    *) echo "unit_${1}_ent" ;;
  esac
}

# Candidate lines: statements with an operator, outside assertions and comments
for f in rtl/*/hn_*.sv; do
  unit=$(basename "$(dirname "$f")")
  [[ $unit == common ]] && continue
  awk -v f="$f" -v u="$unit" '
    # property macros may run over several lines; skip until their brackets close
    open > 0 { open += gsub(/\(/, "(") - gsub(/\)/, ")"); next }
    /HN_ASSERT|HN_COVER/ { open = gsub(/\(/, "(") - gsub(/\)/, ")"); next }
    /^ *\/\/|assert|\$error|localparam|parameter|import|\|->|\|=>/ { next }
    /(==|!=|&&|\|\||<=|>=| < | > | \+ |1.b[01]|!)/ {
      class = ($0 ~ /(if |else|case|valid|ready|state|_en|count|full|empty|busy|idle|gnt|grant|pend)/) ? "control" : "data"
      print class "\t" u "\t" f "\t" NR
    }' "$f"
done >"$work/candidates"

# Each class is shuffled whole, and its first count/2 lines that take a fault are used
for class in control data; do
  grep "^$class" "$work/candidates" |
    shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed-$class" -nosalt -pbkdf2 </dev/zero 2>/dev/null) \
      >"$work/shuffled-$class"
done

if [[ ! -f $table ]]; then
  printf '# Deliberate test faults. run.sh applies each to a copy of the tree, never to the product.\n' >"$table"
  printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' >>"$table"
fi
next_id=$(grep -c '^m' "$table" || true)
for class in control data; do
  taken=0
  while IFS=$'\t' read -r _ unit file line; do
    ((taken < count / 2)) || break
    text=$(sed -n "${line}p" "$file")
    new=$(mutate "$text")
    [[ -n $new && $new != "$text" ]] || continue
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
      "$(echo "$text" | sed 's/^ *//')" "$(echo "$new" | sed 's/^ *//')" "$(test_for "$unit")" >>"$table"
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done <"$work/shuffled-$class"
done
