#!/usr/bin/env bash
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:-M07}
work=$root/build/formal/mutant_$id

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
case $file in
  rtl/mfl_tlb_*) block=tlb package=mfl_tlb_pkg.sv ;;
  *) block=lsu package=mfl_pkg.sv ;;
esac
sources=$(grep -v '^+' "$root/rtl/mfl_${block}_large.f")
start=$(date +%s)
status=PASS

# Every step runs even after a failure, so that the log shows each result.
record() {
  local name=$1 result=$2
  echo "$id: $name: $result"
  [ "$result" = PASS ] || status=FAIL
}

# MITER
# A miter names its sources without a folder, so it runs from a copy beside
# the stripped RTL.
miter() {
  local name=$1 task=$2 result
  shift 2
  bash "$root/formal/strip_assertions.sh" "$work" "$root/rtl/$package" "${@/#/$root/rtl/}"
  bash "$root/formal/strip_assertions.sh" "$work/stripped" "$work"/*_mutant.sv
  mv "$work"/stripped/*_mutant.sv "$work"
  cp "$root/formal/$name.sby" "$root"/formal/mfl_*.sv "$work"
  (cd "$work" && sby -f -d "${name}_$task" "$name.sby" "$task" >"$work/${name}_$task.log" 2>&1) || true
  result=$(awk '{print $1}' "$work/${name}_$task/status" 2>/dev/null || true)
  record "${name}_$task" "${result:-ERROR}"
}

# EQUIVALENCE
# Ports and registers (the _r names) are matched by name and nothing else, so
# every partition reaches back to registers and inputs. Gold reads the RTL and
# gate the copy, each followed by the same extra commands.
equivalence() {
  local name=$1 top=$2 view=$3 prepare=$4 gate_sources
  gate_sources=$(sed "s|^$file\$|$work/gate/$module.sv|" <<<"$sources")
  grep -q "$work/gate" <<<"$gate_sources" || { echo "$file is not in the file list" >&2; exit 1; }
  cat >"$work/$name.eqy" <<EQY
[gold]
read_slang --ignore-assertions $(cd "$root" && realpath $sources | tr '\n' ' ') $view --top $top
prep -top $top
$prepare

[gate]
read_slang --ignore-assertions $(cd "$root" && realpath $gate_sources | tr '\n' ' ') $view --top $top
prep -top $top
$prepare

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
  (cd "$work" && eqy -j 2 -f "$name.eqy" >"$work/$name.log" 2>&1) || true
  record "$name" "$(grep -q 'DONE (PASS' "$work/$name.log" && echo PASS || echo FAIL)"
}

# A unit with a view in formal/ is compared through it.
unit_equivalence() {
  local prepare=${1:-} view=$root/formal/${module}_view.sv top=$module
  [ -f "$view" ] && top=${module}_view || view=
  equivalence eqy "$top" "$view" "$prepare"
}

# FENCE VMID
# Gold reads a unit through its view with the VMID of a fence whose VMID is
# not valid cleared (CLEAR=1), gate through the same view with the VMID as it
# comes. Ports, registers and named wires are matched by name, except the
# named copies of the raw fence listed after the parameters, and equiv_simple
# proves each match from equal registers and inputs, one cycle deep. The RAM
# cells are merged into one, so their write and read ports are proved alike
# instead of their contents. With equal reset values both units then agree in
# every cycle. opt_merge leaves one $equiv of each write-enable bit pair,
# which otherwise costs one SAT problem for each data bit.
fence_equivalence() {
  local name=$1 unit=$2 parameters=$3 expect=$4 side clear result
  shift 4
  printf '%s\n' "$@" >"$work/$name.blacklist"
  {
    for side in gold gate; do
      clear=0
      [ $side = gold ] && clear=1
      echo "read_slang --ignore-assertions $(cd "$root" && realpath $sources | tr '\n' ' ')" \
        "$root/formal/mfl_tlb_${unit}_view.sv -G CLEAR=$clear $parameters --top mfl_tlb_${unit}_view"
      echo "hierarchy -top mfl_tlb_${unit}_view"
      echo "proc; flatten; memory_collect; opt_clean"
      echo "rename mfl_tlb_${unit}_view $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make -blacklist $work/$name.blacklist gold gate equiv"
    echo "hierarchy -top equiv"
    echo "opt_merge"
    echo "equiv_simple -short"
    echo "equiv_status -assert"
  } >"$work/$name.ys"
  (cd "$work" && yosys -q -l "$name.log" "$name.ys" >/dev/null 2>&1) || true
  if grep -q 'Equivalence successfully proven' "$work/$name.log"; then
    result=PROVED
  elif grep -q "^ERROR: Found [1-9][0-9]* unproven \$equiv cells in 'equiv_status -assert'" \
      "$work/$name.log"; then
    result=UNPROVED
  else
    result=ERROR
  fi
  record "$name" "$([ "$result" = "$expect" ] && echo PASS || echo "FAIL ($result)")"
}

case $file in
  rtl/mfl_store_queue.sv) miter sq_reset_miter prove mfl_store_forward.sv mfl_store_queue.sv ;;
  rtl/mfl_lq_hold.sv)
    # The copy of the LQ differs only in the hold unit it instantiates.
    sed -e 's/^module mfl_load_queue$/module mfl_load_queue_mutant/' \
      -e 's/^  mfl_lq_hold #($/  mfl_lq_hold_mutant #(/' "$root/rtl/mfl_load_queue.sv" \
      >"$work/mfl_load_queue_mutant.sv"
    grep -q '^  mfl_lq_hold_mutant #($' "$work/mfl_load_queue_mutant.sv"
    miter lq_hold_miter prove mfl_lq_age_pick.sv mfl_lq_hold.sv mfl_lq_miss.sv mfl_lq_order.sv \
      mfl_load_queue.sv
    ;;
  rtl/mfl_tlb_walk_cache.sv)
    # Reads past the top of the hit vector are taken as zero in both designs,
    # as in simulation and synthesis, because a prover may take them as any
    # value.
    unit_equivalence "setundef -zero"
    ;;
  rtl/mfl_tlb_shoot.sv)
    miter tlb_shoot_miter prove mfl_tlb_shoot.sv

    # Remote INVALs carry the fence through an unchanged ring stop.
    sed 's/^module mfl_tlb_ring$/module mfl_tlb_ring_mutant/' "$root/rtl/mfl_tlb_ring.sv" \
      >"$work/mfl_tlb_ring_mutant.sv"
    grep -q '^module mfl_tlb_ring_mutant$' "$work/mfl_tlb_ring_mutant.sv"
    for nodes in 1 4 8; do
      miter tlb_ring_miter "vmid$nodes" mfl_tlb_ring.sv
    done

    # The L1s (data and fetch), the L2 and the walker ignore the VMID of a
    # fence whose VMID is not valid. The control clears a valid VMID too, and
    # must fail.
    fence_equivalence fence_l1_data l1 "-G FETCH=0" PROVED fence u_l1.i_fence
    fence_equivalence fence_l1_fetch l1 "-G FETCH=1" PROVED fence u_l1.i_fence
    fence_equivalence fence_l1_control l1 "-G FETCH=0 -G CLEAR_VALID=1" UNPROVED fence u_l1.i_fence
    fence_equivalence fence_l2 l2 "" PROVED fence u_l2.i_fence u_l2.u_table.i_fence
    fence_equivalence fence_walk walk "" PROVED fence u_walk.i_fence u_walk.s_inval_value \
      u_walk.g_inval_value u_walk.u_s_cache.i_inval_value u_walk.u_g_cache.i_inval_value \
      u_walk.u_gtlb.i_inval_vmid
    ;;
  rtl/mfl_tlb_ring.sv)
    for nodes in 1 4 8; do
      miter tlb_ring_miter "sync$nodes" mfl_tlb_ring.sv
    done
    ;;
  *) unit_equivalence ;;
esac

echo "$id: $status in $(($(date +%s) - start)) s (logs in build/formal/mutant_$id)"
[ "$status" = PASS ]
