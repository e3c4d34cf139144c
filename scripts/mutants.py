#!/usr/bin/env python3
"""Draw one-line RTL faults and run each against the test that should catch it.

draw:  picks lines with shuf (seeded) across the unit files, half in control
logic (the odd one of an odd count), and appends rows to mutants/table.csv.
Rows are never rewritten.
run:   applies each row to a copy of rtl/ and runs its test; a failing test is
a kill. A row recorded as equivalent that survives its test then runs its
proof, formal/prove_mutant.sh, and counts as proved only if the proof passes.
These faults are deliberate test bugs and never enter the product.
check: applies every row to a copy of rtl/ and lints both builds of the copy.

A row names its line by text and by number. The text is matched on the
occurrence nearest to the number, so that a text standing twice in a file is
still one line and a row survives edits that move its line.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "mutants" / "table.csv"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "survivor"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0\b", "'1"),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
    (r"(?<![<>=-])>(?![>=])", ">="),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|kill|flush|wait|sleep|pick|grant|head|tail|ptr|"
    r"count|free|full|empty|hit|commit|retire|older|younger|stall|sel")
SKIP = re.compile(
    r"^\s*(//|logic\b|localparam|parameter|input|output|typedef|import|module|"
    r"endmodule|assert|assume|cover|property|endproperty|\$)|\|->|\|=>|disable iff|"
    r"begin\s*:\s*g_|\$error")

TOP_TESTS = "dv/top/test_top.py dv/top/test_top_directed.py::test_directed"
UNITS = {
    "mfl_alloc.sv": ("alloc", TOP_TESTS),
    "mfl_store_pipe.sv": ("store_pipe", TOP_TESTS),
    "mfl_load_pipe.sv": ("load_pipe", "dv/unit/load_queue/test_unit_load_pipe.py"),
    "mfl_store_buffer.sv": ("store_buffer", "dv/unit/store_buffer"),
    "mfl_store_queue.sv": ("store_queue", "dv/unit/store_queue"),
    "mfl_store_forward.sv": ("store_queue", "dv/unit/store_queue"),
    "mfl_store_set.sv": ("store_set", "dv/unit/store_set"),
    "mfl_load_queue.sv": ("load_queue", "dv/unit/load_queue"),
    "mfl_lq_age_pick.sv": ("load_queue", "dv/unit/load_queue"),
    "mfl_lq_hold.sv": ("load_queue", "dv/unit/load_queue"),
    "mfl_lq_miss.sv": ("load_queue", "dv/unit/load_queue"),
    "mfl_lq_order.sv": ("load_queue", "dv/unit/load_queue"),
    "mfl_l1d.sv": ("l1d", "dv/unit/l1d"),
    "mfl_l1d_arrays.sv": ("l1d", "dv/unit/l1d"),
    "mfl_mshr.sv": ("l1d", "dv/unit/l1d"),
    "mfl_amo_alu.sv": ("l1d", "dv/unit/l1d"),
    "mfl_atomic.sv": ("atomic", "dv/unit/atomic"),
    "mfl_tlb_l1.sv": ("tlb_l1", "dv/unit/tlb_l1"),
    "mfl_tlb_pmp.sv": ("tlb_pmp", "dv/unit/tlb_pmp"),
    "mfl_tlb_l2.sv": ("tlb_l2", "dv/unit/tlb_l2"),
    "mfl_tlb_walk.sv": ("tlb_walk", "dv/unit/tlb_walk"),
    "mfl_tlb_shoot.sv": ("tlb_shoot", "dv/tlb/test_top_tlb.py::test_tlb_four_nodes"),
    "mfl_tlb_ring.sv": ("tlb_ring", "dv/tlb/test_top_tlb.py::test_tlb_four_nodes"),
}

# Testbenches with one build and so no build in their test names.
ONE_BUILD = {"dv/unit/tlb_pmp"}


def mutate(line):
    code = line.split("//")[0]
    for pattern, repl in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + repl + code[match.end():] + line[len(code):]
    return None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("mfl_*.sv")):
        unit = UNITS.get(path.name)
        if unit is None and not any(path.name.startswith(p[:-3] + "_") for p in UNITS):
            continue
        if unit is None:
            owner = next(p for p in UNITS if path.name.startswith(p[:-3] + "_"))
            unit = UNITS[owner]
        text = path.read_text().splitlines()
        repeated = {line.strip() for line in text if [t.strip() for t in text].count(line.strip()) > 1}
        in_property = False
        for number, line in enumerate(text, 1):
            if re.search(r"\bproperty\b", line):
                in_property = not re.search(r"\bendproperty\b", line)
            if in_property or SKIP.search(line) or line.strip() in repeated:
                continue
            new = mutate(line)
            if new is None or new == line:
                continue
            kind = "control" if CONTROL.search(line) else "data"
            rows.append((unit[0], f"rtl/{path.name}", number, kind, line, new, unit[1]))
    return rows


def locate(lines, row):
    """Index of the row's line: the occurrence of its text nearest to its number."""
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not hits:
        return None
    anchor = int(row["line"]) - 1
    # a tie goes to the earlier line
    return min(hits, key=lambda i: (abs(i - anchor), i))


def shuf(lines, count, seed):
    source = ROOT / "build" / "mutants" / f"seed{seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest()
                                for i in range(4096)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(lines) + "\n", capture_output=True,
                         text=True, check=True).stdout
    return [int(x) for x in out.split()]


def load():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle))


def pick(pool, count, seed):
    picked = []
    for kind, number in (("control", (count + 1) // 2), ("data", count // 2)):
        if number == 0:
            continue
        index = [i for i, c in enumerate(pool) if c[3] == kind]
        if len(index) < number:
            sys.exit(f"only {len(index)} {kind} lines left to draw from")
        picked += [pool[index[i]] for i in shuf([str(i) for i in range(len(index))],
                                                number, seed)]
    return picked


def draw(args):
    rows = load()
    taken = set()
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).is_file() else []
        index = locate(lines, row)
        if index is not None:
            taken.add((row["file"], index + 1))
    pool = [c for c in candidates() if (c[1], c[2]) not in taken]
    if args.files:
        # one control and one data line from each named file
        picked = []
        for name in args.files:
            own = [c for c in pool if c[1] == f"rtl/{name}"]
            if not own:
                sys.exit(f"{name}: no line to draw from")
            if len({c[3] for c in own}) == 1:
                # a file of one class (a datapath) gives two lines of that class
                print(f"{name}: only {own[0][3]} lines, two drawn from them")
                index = shuf([str(i) for i in range(len(own))], 2, args.seed)
                picked += [own[i] for i in index]
                continue
            picked += pick(own, 2, args.seed)
    else:
        picked = pick(pool, args.count, args.seed)
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for unit, file, number, kind, old, new, test in picked:
        rows.append(dict(id=f"M{next_id:02d}", unit=unit, file=file, line=number, old=old.strip(),
                         new=new.strip(), test=test, survivor="", **{"class": kind}))
        next_id += 1
    TABLE.parent.mkdir(exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def apply(row, work):
    """Copy rtl/ to work/rtl and apply the row there; False when its line is gone."""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run_one(row):
    work = ROOT / "build" / "mutants" / row["id"]
    if not apply(row, work):
        return "line gone"
    env = dict(os.environ, MFL_RTL_ROOT=str(work / "rtl"), MFL_BUILD_ROOT=str(work / "build"),
               MFL_FAIL_FAST="1")
    results = work / "results.xml"
    keyword = [] if row["test"] in ONE_BUILD else ["-k", "large"]
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                 f"--junitxml={results}", *keyword, *row["test"].split()],
                                cwd=ROOT, env=env, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "timed out"
    (work / "pytest.log").write_text(result.stdout + result.stderr)
    build_logs = list((work / "build").rglob("build.log"))
    if any("%Error" in log.read_text() for log in build_logs):
        return "build error"

    # Only a test that ran and failed is a kill. A pytest that could not
    # start or collected nothing is a run error.
    if not results.is_file():
        return "run error"
    suites = ElementTree.parse(results).getroot().iter("testsuite")
    counts = [(int(s.get("tests", 0)), int(s.get("failures", 0)), int(s.get("errors", 0))) for s in suites]
    tests, failures, errors = (sum(c[i] for c in counts) for i in range(3))
    if result.returncode == 1 and failures > 0:
        return "killed"
    if result.returncode != 0 or tests == 0:
        return "run error"
    if not row["survivor"].startswith("equivalent:"):
        return "survived"
    return prove(row, work)


def prove(row, work):
    """Run the row's equivalence proof; only a proof that passes counts."""
    try:
        result = subprocess.run(["bash", "formal/prove_mutant.sh", row["id"]], cwd=ROOT,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    (work / "prove.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and f"{row['id']}: PASS in " in result.stdout:
        return "proved"
    return "proof failed"


def expected(row):
    """The verdict the row's recorded kind calls for, or None for an unknown kind."""
    recorded = row.get("survivor") or ""
    if not recorded:
        return "killed"
    kind = recorded.split(":")[0]
    return {"equivalent": "proved", "waived": "survived", "open": "survived"}.get(kind)


def check_one(row):
    work = ROOT / "build" / "mutants" / "check" / row["id"]
    if not apply(row, work):
        return "line gone"
    top = "tlb" if row["file"].startswith("rtl/mfl_tlb_") else "lsu"
    for build in ("large", "small"):
        result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "--top-module", f"mfl_{top}",
                                 str(ROOT / "lint" / "verilator.vlt"), "-f", f"rtl/mfl_{top}_{build}.f"],
                                cwd=work, capture_output=True, text=True)
        (work / f"lint_{build}.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0:
            return f"lint error ({build})"
    return "applies"


def check(args):
    """Apply every row and lint both builds of each copy; any other verdict fails."""
    rows = [r for r in load() if not args.ids or r["id"] in args.ids]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(check_one, rows))
    for row, verdict in zip(rows, verdicts):
        print(f"{row['id']} {row['file']}:{row['line']} {verdict}")
    failed = len(rows) - verdicts.count("applies")
    print(f"{len(rows)} rows, {verdicts.count('applies')} apply and lint, {failed} do not")
    if failed or not rows:
        sys.exit(f"{failed} rows do not apply")


def longest(rows):
    """Rows in the order to start them: recorded survivors, then by the time of their tests.

    A survivor runs every test of its row, and a killed row at most that long,
    as measured in dv/durations.csv. Starting the longest first keeps a long
    row from running alone at the end.
    """
    durations = ROOT / "dv" / "durations.csv"
    times = []
    if durations.is_file():
        for line in durations.read_text().splitlines()[1:]:
            nodeid, _, seconds = line.rpartition(",")
            times.append((nodeid, float(seconds)))

    def covers(test, nodeid):
        if "::" in test:
            return nodeid == test or nodeid.startswith(test + "[")
        return nodeid.startswith(test.rstrip("/") + ("::" if test.endswith(".py") else "/"))

    def bound(row):
        return sum(seconds for nodeid, seconds in times
                   if "large" in nodeid and any(covers(test, nodeid) for test in row["test"].split()))

    return sorted(rows, key=lambda row: (not row.get("survivor"), -bound(row)))


def run(args):
    """Run the rows; every verdict other than the one the row's kind calls for fails."""
    rows = [r for r in load() if (not args.units or r["unit"] in args.units)
            and (not args.ids or r["id"] in args.ids)]
    order = longest(rows)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((row["id"] for row in order), pool.map(run_one, order)))
    verdicts = [results[row["id"]] for row in rows]
    unexpected = 0
    counts = dict.fromkeys(["killed", "proved", "waived", "open"], 0)
    for row, verdict in zip(rows, verdicts):
        recorded = row.get("survivor") or ""
        kind = recorded.split(":")[0]
        want = expected(row)
        flag = ""
        if verdict == "killed":
            counts["killed"] += 1
        elif verdict == "proved":
            counts["proved"] += 1
        elif verdict == "survived" and kind in ("waived", "open"):
            counts[kind] += 1
        if want is None:
            flag = f"  <- unknown survivor kind '{kind}'"
        elif verdict != want:
            flag = f"  <- expected {want}"
        if flag:
            unexpected += 1
        print(f"{row['id']} {row['unit']:12} {row['class']:7} {verdict}{flag}"
              + (f" ({recorded})" if recorded else ""))
    summary = (f"{len(rows)} mutants: {counts['killed']} killed, "
               f"{counts['proved']} proved equivalent, {counts['waived']} waived, "
               f"{counts['open']} open, {unexpected} unexpected results")
    for verdict, label in (("build error", "build errors"), ("line gone", "lines gone"),
                           ("timed out", "time-outs"), ("run error", "run errors"),
                           ("proof failed", "failed proofs"),
                           ("proof timed out", "proof time-outs")):
        if verdict in verdicts:
            summary += f", {verdicts.count(verdict)} {label}"
    print(summary)
    if unexpected or not rows:
        sys.exit(f"{unexpected} unexpected mutant results")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--files", nargs="*", default=[])
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    check_parser = sub.add_parser("check")
    check_parser.add_argument("--ids", nargs="*", default=[])
    check_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    {"draw": draw, "run": run, "check": check}[args.command](args)


if __name__ == "__main__":
    main()
