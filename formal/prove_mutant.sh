#!/usr/bin/env bash
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:-M07}
work=$root/build/formal/mutant_$id

rm -rf "$work"
bash "$root/formal/strip_assertions.sh" "$work" \
  "$root/rtl/mfl_pkg.sv" "$root/rtl/mfl_store_forward.sv" "$root/rtl/mfl_store_queue.sv"

# MUTANT COPY
# The row of mutants/table.csv is applied to a copy, which the miter compares
# with the RTL at every SQ port.
python3 - "$root/mutants/table.csv" "$id" "$work" <<'PYTHON'
import csv
import sys
from pathlib import Path

table, row_id, work = sys.argv[1], sys.argv[2], Path(sys.argv[3])
row = next(r for r in csv.DictReader(open(table)) if r["id"] == row_id)
if row["file"] != "rtl/mfl_store_queue.sv":
    sys.exit(f"{row_id} is not a store-queue mutant")
lines = (work / "mfl_store_queue.sv").read_text().splitlines(keepends=True)
hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
if len(hits) != 1:
    sys.exit(f"{row_id}: {len(hits)} lines match the old text")
line = lines[hits[0]]
lines[hits[0]] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
text = "".join(lines).replace("module mfl_store_queue\n", "module mfl_store_queue_mutant\n", 1)
(work / "mfl_store_queue_mutant.sv").write_text(text)
print(f"{row_id}: line {hits[0] + 1}: {row['new']}")
PYTHON

# PROOF
# The .sby file names its sources without a folder, so it runs from a copy
# beside the stripped RTL.
cp "$root/formal/sq_reset_miter.sby" "$root/formal/mfl_sq_driver.sv" \
  "$root/formal/mfl_sq_state_check.sv" "$root/formal/mfl_sq_reset_miter.sv" "$work"
start=$(date +%s)
cd "$work"
sby -f -d proof sq_reset_miter.sby prove >"$work/sby.log" 2>&1 || true
status=$(awk '{print $1}' "$work/proof/status" 2>/dev/null || true)
echo "$id miter: ${status:-ERROR} in $(($(date +%s) - start)) s (log in build/formal/mutant_$id)"
[ "$status" = PASS ]
