#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = {"max": "setup", "min": "hold"}

SLACK = re.compile(r"^corner (\w+) (max|min) wns (-?[\d.]+) tns (-?[\d.]+)$")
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
    slack = read_slack(log_dir / "7_corners.log")
    if not (report_dir / "6_finish.rpt").is_file():
        raise ReportError("missing 6_finish.rpt")

    drc = int(route["detailedroute__route__drc_errors"])
    print(f"{'cells':<24} {final['finish__design__instance__count__stdcell']:>12,}")
    print(f"{'area (um2)':<24} {final['finish__design__instance__area__stdcell']:>12,.1f}")
    print(f"{'utilization (%)':<24} {100 * final['finish__design__instance__utilization']:>12.1f}")
    print(f"{'router DRC violations':<24} {drc:>12}")
    for (corner, check), (worst, total) in sorted(slack.items()):
        print(f"{check + ' WNS / TNS, ' + corner + ' (ps)':<24} {worst:>12.2f} {total:>12.2f}")

    failures = []
    if drc:
        failures.append(f"{drc} router DRC violations")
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
