#!/usr/bin/env python3
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILDS = ("large", "small")
BLOCKS = ("lsu", "tlb")
TARGET = 90.0
TEST_PLAN = ROOT / "doc" / "verification.rst"
COVER_MODULE = ROOT / "dv" / "cover" / "mfl_lsu_cover.sv"
COVER_PAGE = "v_user/mfl_lsu_cover"

HIERARCHY = re.compile("\x01h\x02[^\x01']*")
PARAMETER_SET = re.compile("(\x01page\x02v_[a-z]+/[a-z0-9_]+?)__[^\x01']*")
POINT = re.compile(r"^C '((?:\x01[a-zA-Z]+\x02[^\x01']*)+)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)$")
HEADING = re.compile(r"^([-=~^])\1{3,}$")
PLAN_POINT = re.compile(r"^\s*\* - ``(c_\w+)``\s*$")
MODULE_POINT = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")


class CoverageError(Exception):
    pass


def build_sources(build, block="lsu"):
    sources = []
    for line in (ROOT / "rtl" / f"mfl_{block}_{build}.f").read_text().splitlines():
        line = line.strip()
        if line.endswith(".sv"):
            sources.append(line)
    return sources


def find_runs(root):
    """Coverage files per block and build. A run names its block in coverage.block, the LSU's runs need not."""
    runs = {(block, build): [] for block in BLOCKS for build in BUILDS}
    results = sorted(path for path in root.glob("*/*/*/results.xml") if path.parts[-4] != "sim")
    if not results:
        raise CoverageError(f"no test runs under {root}")
    for result in results:
        build = result.parent.parent.name
        if build not in BUILDS:
            raise CoverageError(f"{result.parent}: unknown build")
        marker = result.parent / "coverage.block"
        block = marker.read_text().strip() if marker.is_file() else "lsu"
        if block not in BLOCKS:
            raise CoverageError(f"{result.parent}: unknown block {block}")
        data = result.parent / "coverage.dat"
        if not data.is_file() or data.stat().st_size == 0:
            raise CoverageError(f"{result.parent}: no coverage data")
        runs[(block, build)].append(data)
    for (block, build), files in runs.items():
        if not files:
            raise CoverageError(f"no test runs of the {block} {build} build")
    return runs


def verilator_coverage(*args):
    result = subprocess.run(["verilator_coverage", *map(str, args)], capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage {' '.join(map(str, args))}: {result.stderr.strip()}")
    return result.stdout


def merge(build, files, work):
    # Drop the instance path and the parameter set from every point before
    # merging. A unit testbench and the top level then count towards the same
    # point of a module, as the instances of one simulation already do.
    work.mkdir(parents=True, exist_ok=True)
    points = []
    for index, source in enumerate(files):
        target = work / f"run{index}.dat"
        text = source.read_text(errors="strict")
        if not text.startswith("# SystemC::Coverage"):
            raise CoverageError(f"{source}: not a coverage file")
        target.write_text(PARAMETER_SET.sub(r"\1", HIERARCHY.sub("\x01h\x02*", text)))
        points.append(target)
    merged = work / "merged.dat"
    verilator_coverage("--write", merged, *points)
    for target in points:
        target.unlink()
    return merged


def read_info(path):
    """Per source file: line hits, and branch hits as a list."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        tag, _, value = line.partition(":")
        if tag == "TN" or line == "end_of_record":
            continue
        if tag == "SF":
            current = files.setdefault(value, {"lines": {}, "branches": [], "found": 0, "hit": 0})
        elif current is None:
            raise CoverageError(f"{path}: record before SF: {line}")
        elif tag == "DA":
            number, count = value.split(",")
            current["lines"][int(number)] = max(int(count), current["lines"].get(int(number), 0))
        elif tag == "BRDA":
            number, _, rest = value.partition(",")
            count = rest.rsplit(",", 1)[1]
            current["branches"].append((int(number), int(count)))
        elif tag == "BRF":
            current["found"] = int(value)
        elif tag == "BRH":
            current["hit"] = int(value)
        else:
            raise CoverageError(f"{path}: unparsed line: {line}")
    for name, record in files.items():
        hits = sum(1 for _, count in record["branches"] if count > 0)
        if (record["found"], record["hit"]) != (len(record["branches"]), hits):
            raise CoverageError(f"{path}: BRF/BRH of {name} disagree with its BRDA lines")
    return files


def read_points(path):
    """Fields and count of every point of a coverage file."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2))))
    return points


def read_branches(path):
    """Per source file: the count of every branch point."""
    files = {}
    for fields, count in read_points(path):
        if fields.get("t") == "branch":
            files.setdefault(fields["f"], []).append(count)
    return files


def plan_cover_points():
    """Names in the list table of the section "Cover points" of the verification notes."""
    lines = TEST_PLAN.read_text().splitlines()
    starts = [index for index in range(len(lines) - 1)
              if lines[index].strip() == "Cover points" and HEADING.match(lines[index + 1])]
    if len(starts) != 1:
        raise CoverageError(f"{relative(TEST_PLAN)}: no single section \"Cover points\"")
    names = []
    for index in range(starts[0] + 2, len(lines)):
        if index + 1 < len(lines) and lines[index].strip() and HEADING.match(lines[index + 1]):
            break
        match = PLAN_POINT.match(lines[index])
        if match:
            names.append(match.group(1))
    if not names:
        raise CoverageError(f"{relative(TEST_PLAN)}: the section \"Cover points\" lists no point")
    if len(set(names)) != len(names):
        raise CoverageError(f"{relative(TEST_PLAN)}: a cover point is listed twice")
    return names


def module_cover_points():
    names = MODULE_POINT.findall(COVER_MODULE.read_text())
    if not names:
        raise CoverageError(f"{relative(COVER_MODULE)}: no cover property")
    if len(set(names)) != len(names):
        raise CoverageError(f"{relative(COVER_MODULE)}: a cover point is named twice")
    return names


def check_cover_lists():
    plan = plan_cover_points()
    module = set(module_cover_points())
    only_plan = sorted(set(plan) - module)
    only_module = sorted(module - set(plan))
    if only_plan or only_module:
        raise CoverageError("the test plan and the cover module disagree: "
                            f"only in the plan {only_plan or 'none'}, only in the module {only_module or 'none'}")
    return plan


def cover_report(build, merged, names):
    """Print the count of every cover point and return the points not hit."""
    counts = {}
    for fields, count in read_points(merged):
        if fields.get("t") == "user" and fields.get("page") == COVER_PAGE:
            name = fields.get("o")
            counts[name] = counts.get(name, 0) + count
    missing = [name for name in names if name not in counts]
    if missing:
        raise CoverageError(f"{build}: cover points missing from the merged data: {', '.join(missing)}")
    unknown = sorted(set(counts) - set(names))
    if unknown:
        raise CoverageError(f"{build}: cover points in the data but not in the test plan: {', '.join(unknown)}")

    print(f"\ncover points, {build} build")
    for name in names:
        print(f"  {name:<40}{counts[name]:>10}")
    return [name for name in names if counts[name] == 0]


def tool_summary(text):
    totals = {}
    for line in text.splitlines():
        match = SUMMARY.match(line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(totals) != {"line", "branch"}:
        raise CoverageError("verilator_coverage printed no line and branch summary")
    return totals


def relative(name):
    path = Path(name)
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(build, merged, work, block="lsu"):
    # Lines come from the lcov export, which marks a source line with the
    # highest count of the points that span it. Its branch records repeat a
    # point on every line of its span, so branches are counted from the
    # merged points instead.
    lines_info = work / "lines.info"
    verilator_coverage("--annotate-min", "1", "--write-info", lines_info, merged)
    verilator_coverage("--annotate-min", "1", "--annotate", work / "annotated", merged)
    summary = tool_summary(verilator_coverage(merged))
    lines = {relative(name): record for name, record in read_info(lines_info).items()}
    branches = {relative(name): counts for name, counts in read_branches(merged).items()}

    # Cross-check the parsed branches against the tool's own count.
    found = sum(len(counts) for counts in branches.values())
    hit = sum(1 for counts in branches.values() for count in counts if count > 0)
    if (hit, found) != summary["branch"]:
        raise CoverageError(f"{build}: parsed {hit}/{found} branches, verilator_coverage {summary['branch']}")

    rows = []
    totals = [0, 0, 0, 0]
    sources = build_sources(build, block)
    for name in sources:
        line_counts = list(lines.get(name, {"lines": {}})["lines"].values())
        branch_counts = branches.get(name, [])
        counts = [sum(1 for count in line_counts if count > 0), len(line_counts),
                  sum(1 for count in branch_counts if count > 0), len(branch_counts)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((name, counts))
    foreign = sorted(name for name in lines if not name.startswith("rtl/"))
    others = sorted(name for name in lines if name.startswith("rtl/") and name not in sources)
    if others:
        foreign += others

    title = f"{build} build" if block == "lsu" else f"{block} {build} build"
    print(f"\ncoverage, {title} ({len(sources)} RTL files)")
    print(f"  {'file':<28}{'lines':>18}{'branches':>18}")
    for name, (line_hit, line_found, branch_hit, branch_found) in rows + [("total", totals)]:
        cells = []
        for hit, found in ((line_hit, line_found), (branch_hit, branch_found)):
            cells.append(f"{hit:>5}/{found:<5} {percent(hit, found):5.1f}%" if found else f"{'no points':>17}")
        print(f"  {name:<28}{cells[0]:>18}{cells[1]:>18}")
    if foreign:
        print(f"  not counted (not RTL): {', '.join(foreign)}")
    if totals[1] == 0 or totals[3] == 0:
        raise CoverageError(f"{build}: no line or branch points in the RTL")
    return percent(totals[0], totals[1]), percent(totals[2], totals[3])


def main():
    root = Path(sys.argv[1]).resolve()
    failed = False
    try:
        names = check_cover_lists()
        runs = find_runs(root)
        for block in BLOCKS:
            for build in BUILDS:
                files = runs[(block, build)]
                label = build if block == "lsu" else f"{block} {build}"
                work = root / "report" / (build if block == "lsu" else f"{block}_{build}")
                merged = merge(build, files, work)
                print(f"\n{label}: {len(files)} runs merged into {relative(merged)}")
                line_percent, branch_percent = report(build, merged, work, block)
                for kind, value in (("lines", line_percent), ("branches", branch_percent)):
                    if value < TARGET:
                        print(f"coverage: {label} {kind} {value:.1f}% is below {TARGET:.0f}%")
                        failed = True
                # The test plan's cover points are the LSU's
                if block != "lsu":
                    continue
                not_hit = cover_report(build, merged, names)
                if not_hit:
                    print(f"coverage: {build} cover points not hit: {', '.join(not_hit)}")
                    failed = True
    except (CoverageError, OSError, ValueError, IndexError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
