#!/usr/bin/env bash
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:-M07}
work=$root/build/formal/mutant_$id
sources=$(grep -v '^+' "$root/rtl/mfl_lsu_large.f")

rm -rf "$work"
mkdir -p "$work/gate"

# MUTANT COPY
# The row of mutants/table.csv is applied to gate/ under the module's own name
# for eqy, and once more under a _mutant name for the miters.
read -r file < <(python3 - "$root" "$id" "$work" <<'PYTHON'
import csv
import sys
from pathlib import Path

root, row_id, work = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
sys.path.insert(0, str(root / "scripts"))
from mutants import locate

row = next(r for r in csv.DictReader(open(root / "mutants/table.csv")) if r["id"] == row_id)
source = root / row["file"]
lines = source.read_text().splitlines(keepends=True)
index = locate(lines, row)
if index is None:
    sys.exit(f"{row_id}: no line matches the old text")
line = lines[index]
lines[index] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
text = "".join(lines)
(work / "gate" / source.name).write_text(text)
module = source.stem
(work / f"{module}_mutant.sv").write_text(
    text.replace(f"module {module}\n", f"module {module}_mutant\n", 1))
print(f"{row_id}: line {index + 1}: {row['new']}", file=sys.stderr)
print(row["file"])
PYTHON
)
module=$(basename "$file" .sv)
start=$(date +%s)

# MITER
# A miter names its sources without a folder, so it runs from a copy beside
# the stripped RTL.
miter() {
  local name=$1
  shift
  bash "$root/formal/strip_assertions.sh" "$work" "$root/rtl/mfl_pkg.sv" "${@/#/$root/rtl/}"
  bash "$root/formal/strip_assertions.sh" "$work/stripped" "$work"/*_mutant.sv
  mv "$work"/stripped/*_mutant.sv "$work"
  cp "$root/formal/$name.sby" "$root"/formal/mfl_*.sv "$work"
  (cd "$work" && sby -f -d proof "$name.sby" prove >"$work/sby.log" 2>&1) || true
  status=$(awk '{print $1}' "$work/proof/status" 2>/dev/null || true)
}

# EQUIVALENCE
# Ports and registers (the _r names) are matched by name and nothing else, so
# every partition reaches back to registers and inputs. A unit with a view in
# formal/ is compared through it.
equivalence() {
  local top=$module gate_sources view=$root/formal/${module}_view.sv
  gate_sources=$(sed "s|^$file\$|$work/gate/$module.sv|" <<<"$sources")
  grep -q "$work/gate" <<<"$gate_sources" || { echo "$file is not in the file list" >&2; exit 1; }
  [ -f "$view" ] && top=${module}_view || view=
  cat >"$work/mutant.eqy" <<EQY
[gold]
read_slang --ignore-assertions $(cd "$root" && realpath $sources | tr '\n' ' ') $view --top $top
prep -top $top

[gate]
read_slang --ignore-assertions $(cd "$root" && realpath $gate_sources | tr '\n' ' ') $view --top $top
prep -top $top

[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *_r

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EQY
  (cd "$work" && eqy -j 3 -f mutant.eqy >"$work/eqy.log" 2>&1) || true
  status=$(grep -q 'DONE (PASS' "$work/eqy.log" && echo PASS || echo FAIL)
}

case $file in
  rtl/mfl_store_queue.sv) miter sq_reset_miter mfl_store_forward.sv mfl_store_queue.sv ;;
  rtl/mfl_lq_hold.sv)
    # The copy of the LQ differs only in the hold unit it instantiates.
    sed -e 's/^module mfl_load_queue$/module mfl_load_queue_mutant/' \
      -e 's/^  mfl_lq_hold #($/  mfl_lq_hold_mutant #(/' "$root/rtl/mfl_load_queue.sv" \
      >"$work/mfl_load_queue_mutant.sv"
    grep -q '^  mfl_lq_hold_mutant #($' "$work/mfl_load_queue_mutant.sv"
    miter lq_hold_miter mfl_lq_age_pick.sv mfl_lq_hold.sv mfl_lq_miss.sv mfl_lq_order.sv \
      mfl_load_queue.sv
    ;;
  *) equivalence ;;
esac

echo "$id: ${status:-ERROR} in $(($(date +%s) - start)) s (log in build/formal/mutant_$id)"
[ "$status" = PASS ]
