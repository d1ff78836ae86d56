#!/usr/bin/env bash
# Stages the equivalence proofs of survivor mutants of the SGL walker and the PI
# lane sequencer: the module, one mutated copy per mutant (module renamed after
# the mutant) and, for the walker, a package with NumCtx cut down, so that the
# walk RAM stays small.
# Arguments: staging folder, context count, mutant ids.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
mkdir -p "$1" && dest=$(cd "$1" && pwd)
contexts=$2
shift 2
mkdir -p "$dest/src"
cd "$root"
cp rtl/hn_pkg.sv rtl/common/hn_assert.svh rtl/common/hn_ram_view.svh rtl/common/hn_rr_pick.sv rtl/common/hn_ram_1r1w.sv \
  rtl/prp/hn_prp_sgl.sv rtl/pi/hn_pi_pkg.sv rtl/pi/hn_pi_seq.sv formal/hn_fv_assert.svh \
  formal/hn_eq_sgl.sv formal/hn_eq_piseq.sv "$dest/src/"
cp formal/hn_eq_sgl.sby formal/hn_eq_piseq.sby "$dest/"
sed "s/localparam int unsigned NumCtx = [0-9]*;/localparam int unsigned NumCtx = $contexts;/" \
  rtl/prp/hn_prp_pkg.sv >"$dest/src/hn_prp_pkg.sv"
grep -q "NumCtx = $contexts;" "$dest/src/hn_prp_pkg.sv" || { echo "NumCtx not found in hn_prp_pkg.sv"; exit 1; }

for id in "$@"; do
  row=$(awk -F'\t' -v m="$id" '$1 == m' dv/mutants/table.tsv)
  [[ -n $row ]] || { echo "$id is not in the mutant table"; exit 1; }
  IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
  case $file in
    rtl/prp/hn_prp_sgl.sv | rtl/pi/hn_pi_seq.sv) module=$(basename "$file" .sv) ;;
    *) echo "$id is in neither hn_prp_sgl.sv nor hn_pi_seq.sv"; exit 1 ;;
  esac
  python3 - "$file" "$line" "$old" "$new" "$module" "${module}_$id" "$dest/src/${module}_$id.sv" <<'PY' || exit 1
import sys
path, line, old, new, module, name, out = sys.argv[1], int(sys.argv[2]), *sys.argv[3:]
lines = open(path).read().split('\n')
text = lines[line - 1]
if text.strip() != old:
    sys.exit(f"{path}:{line} no longer holds the mutated text")
lines[line - 1] = text[:len(text) - len(text.lstrip())] + new
body = '\n'.join(lines)
if body.count(f'module {module}\n') != 1:
    sys.exit("module header not found")
open(out, 'w').write(body.replace(f'module {module}\n', f'module {name}\n'))
PY
done
