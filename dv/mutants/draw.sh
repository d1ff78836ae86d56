#!/usr/bin/env bash
# Draws mutant lines from the unit RTL and appends rows to table.tsv.
# Lines are drawn with shuf from a fixed random source, half from control logic.
# A row is: id unit file line class old-text new-text test
#
#   draw.sh [COUNT]                         COUNT lines across every unit
#   draw.sh --unit UNIT COUNT [FILE:A-B ..]  COUNT lines of one unit, from the named line
#                                           ranges or, without them, from all its files
set -eu
cd "$(dirname "$0")/../.."
only_unit=
ranges=()
if [[ ${1:-} == --unit ]]; then
  only_unit=${2:?unit name missing}
  count=${3:?count missing}
  ranges=("${@:4}")
else
  count=${1:-30}
fi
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
    beif | rst) [[ -n $only_unit ]] && echo "unit_${1}_ent" || echo top_en_clear_enterprise ;;
    *) echo "unit_${1}_ent" ;;
  esac
}

# Candidate lines: statements with an operator, outside assertions and comments
for f in rtl/*/hn_*.sv; do
  unit=$(basename "$(dirname "$f")")
  [[ $unit == common ]] && continue
  [[ -z $only_unit || $unit == "$only_unit" ]] || continue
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

# A unit draw keeps the candidates inside its ranges and no line that has a row already
if [[ -n $only_unit ]]; then
  printf '%s\n' "${ranges[@]}" | awk -F'[:-]' 'NF == 3 { print $1 "\t" $2 "\t" $3 }' >"$work/ranges"
  awk -F'\t' '$1 ~ /^m[0-9]/ { print $3 "\t" $4 }' "$table" >"$work/taken"
  awk -F'\t' -v all=$((${#ranges[@]} == 0)) '
    FILENAME == ARGV[1] { lo[$1] = lo[$1] " " $2; hi[$1] = hi[$1] " " $3; next }
    FILENAME == ARGV[2] { taken[$1 "\t" $2] = 1; next }
    ($3 "\t" $4) in taken { next }
    all { print; next }
    $3 in lo {
      n = split(lo[$3], l, " "); split(hi[$3], h, " ")
      for (i = 1; i <= n; i++) if ($4 >= l[i] && $4 <= h[i]) { print; next }
    }' "$work/ranges" "$work/taken" "$work/candidates" >"$work/kept"
  mv "$work/kept" "$work/candidates"
  [[ -s $work/candidates ]] || { echo "no candidate lines for $only_unit" >&2; exit 1; }
fi

# Each class is shuffled whole, and its first count/2 lines that take a fault are used.
# A unit draw takes the odd line from control logic, and fills a short class from the other.
for class in control data; do
  grep "^$class" "$work/candidates" |
    shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed${only_unit:+-$only_unit}-$class" -nosalt -pbkdf2 </dev/zero 2>/dev/null) \
      >"$work/shuffled-$class" || true
done

if [[ ! -f $table ]]; then
  printf '# Deliberate test faults. run.sh applies each to a copy of the tree, never to the product.\n' >"$table"
  printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' >>"$table"
fi
next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 1; if (n > max) max = n } END { print max + 0 }' "$table")

# Appends the first lines of a shuffled class that take a fault, at most $2 of them
drawn=0
draw_class() {
  local class=$1 want=$2 taken=0 _ unit file line text new
  while IFS=$'\t' read -r _ unit file line; do
    ((taken < want)) || break
    grep -qF "$(printf '\t%s\t%s\t' "$file" "$line")" "$table" && continue
    text=$(sed -n "${line}p" "$file")
    new=$(mutate "$text")
    [[ -n $new && $new != "$text" ]] || continue
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
      "$(echo "$text" | sed 's/^ *//')" "$(echo "$new" | sed 's/^ *//')" "$(test_for "$unit")" >>"$table"
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done <"$work/shuffled-$class"
  drawn=$taken
}

if [[ -z $only_unit ]]; then
  for class in control data; do
    draw_class "$class" $((count / 2))
  done
else
  draw_class control $(((count + 1) / 2))
  control=$drawn
  draw_class data $((count - control))
  ((control + drawn == count)) || draw_class control $((count - control - drawn))
fi
