#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = {"max": "setup", "min": "hold"}

SLACK = re.compile(r"^corner (\w+) (max|min) wns (-?[\d.]+) tns (-?[\d.]+)$")
UNROUTED = re.compile(r"^unrouted nets (\d+)$")
UNLOADED = re.compile(r"^unloaded outputs (\d+)$")
UNANNOTATED = re.compile(r"^Found (\d+) (unannotated|partially unannotated) drivers\.$")
SECTION = re.compile(r"^[A-Z][a-z]")


class ReportError(Exception):
    pass


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    metrics = json.loads(path.read_text())
    values = {}
    for key in keys:
        value = metrics.get(key)
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path.name}: no number for {key}")
        values[key] = value
    return values


def read_routing(path):
    """Unrouted nets, and drivers without or with partial extracted parasitics.

    A driver without parasitics counts only when it has a load: the flow's
    list of outputs that drive nothing sets the others apart.
    """
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    lines = iter(path.read_text().splitlines())
    for line in lines:
        if line == "Routing":
            break
    else:
        raise ReportError(f"{path.name}: no routing section")
    counts = {}
    lists = {}
    current = None
    for line in lines:
        if line.startswith("Slack per corner"):
            break
        if not line.strip():
            continue
        if line.startswith(" ") and current is not None:
            lists[current].append(line.strip())
            continue
        match = UNROUTED.match(line) or UNLOADED.match(line) or UNANNOTATED.match(line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line: {line}")
        key = "unrouted" if match.re is UNROUTED else "unloaded" if match.re is UNLOADED else match.group(2)
        counts[key] = int(match.group(1))
        current = key
        lists[key] = []
    for key in ("unrouted", "unloaded", "unannotated", "partially unannotated"):
        if key not in counts:
            raise ReportError(f"{path.name}: no count of {key} in the routing section")
        if key != "unrouted" and len(lists[key]) != counts[key]:
            raise ReportError(f"{path.name}: {counts[key]} {key} given, {len(lists[key])} listed")
    unloaded = set(lists["unloaded"])
    return {
        "unrouted": counts["unrouted"],
        "unloaded": counts["unloaded"],
        "unannotated": len([pin for pin in lists["unannotated"] if pin not in unloaded]),
        "partly routed": counts["partially unannotated"],
    }


def read_slack(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    slack = {}
    lines = iter(path.read_text().splitlines())
    for line in lines:
        if line == "Slack per corner":
            break
    else:
        raise ReportError(f"{path.name}: no slack per corner section")

    # Every line up to the next section is one corner and check.
    for line in lines:
        if not line.strip() or SECTION.match(line):
            break
        match = SLACK.match(line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line: {line}")
        corner, check, worst, total = match.groups()
        slack[corner, CHECKS[check]] = (float(worst), float(total))

    for corner in CORNERS:
        for check in CHECKS.values():
            if (corner, check) not in slack:
                raise ReportError(f"{path.name}: no {check} slack at {corner}")
    return slack


def main(log_dir, report_dir):
    route = read_metrics(log_dir / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = read_metrics(
        log_dir / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__area__stdcell",
            "finish__design__instance__utilization",
        ],
    )
    routing = read_routing(log_dir / "7_corners.log")
    slack = read_slack(log_dir / "7_corners.log")
    if not (report_dir / "6_finish.rpt").is_file():
        raise ReportError("missing 6_finish.rpt")

    drc = int(route["detailedroute__route__drc_errors"])
    print(f"{'cells':<24} {final['finish__design__instance__count__stdcell']:>12,}")
    print(f"{'area (um2)':<24} {final['finish__design__instance__area__stdcell']:>12,.1f}")
    print(f"{'utilization (%)':<24} {100 * final['finish__design__instance__utilization']:>12.1f}")
    print(f"{'router DRC violations':<24} {drc:>12}")
    print(f"{'unrouted nets':<24} {routing['unrouted']:>12}")
    print(f"{'unloaded outputs':<24} {routing['unloaded']:>12}")
    print(f"{'loaded, unannotated':<24} {routing['unannotated']:>12}")
    print(f"{'partly routed drivers':<24} {routing['partly routed']:>12}")
    for (corner, check), (worst, total) in sorted(slack.items()):
        print(f"{check + ' WNS / TNS, ' + corner + ' (ps)':<24} {worst:>12.2f} {total:>12.2f}")

    failures = []
    if drc:
        failures.append(f"{drc} router DRC violations")
    if routing["unrouted"] or routing["unannotated"]:
        failures.append(f"{routing['unrouted']} unrouted nets, "
                        f"{routing['unannotated']} drivers without extracted parasitics")
    if routing["partly routed"]:
        failures.append(f"{routing['partly routed']} partly routed drivers")
    for (corner, check), (worst, _) in sorted(slack.items()):
        if worst < 0:
            failures.append(f"negative {check} slack at {corner}")
    for failure in failures:
        print(f"pnr: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py LOG_DIR REPORT_DIR")
    try:
        sys.exit(main(Path(sys.argv[1]), Path(sys.argv[2])))
    except (ReportError, json.JSONDecodeError) as error:
        sys.exit(f"pnr: {error}")
