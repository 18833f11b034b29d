#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of one flow run
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CHECKS = [("setup", "WC"), ("hold", "WC"), ("setup", "BC"), ("hold", "BC")]
SIGNOFF_LINE = re.compile(r"^(setup|hold)\s+(\w+)\s+wns\s+(-?[\d.]+)\s+tns\s+(-?[\d.]+)$")


def fail(message):
    sys.exit(f"FAIL pnr: {message}")


def read_metrics(path, keys):
    if not path.is_file():
        fail(f"no metrics file {path}")
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        fail(f"{path.name} has no {', '.join(missing)}")
    return [float(metrics[key]) for key in keys]


def read_signoff(path):
    if not path.is_file():
        fail(f"no signoff report {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        match = SIGNOFF_LINE.match(line.strip())
        if match:
            check, corner, wns, tns = match.groups()
            slack[(check, corner)] = (float(wns), float(tns))
        elif re.fullmatch(r"unrouted \d+", line.strip()):
            unrouted = int(line.split()[1])
        elif line.strip():
            fail(f"cannot parse '{line}' in {path.name}")
    missing = [f"{check} {corner}" for check, corner in CHECKS if (check, corner) not in slack]
    if missing or unrouted is None:
        fail(f"{path.name} lacks the line of {', '.join(missing) or 'unrouted nets'}")
    return slack, unrouted


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="flow work folder of the run")
    parser.add_argument("design")
    args = parser.parse_args()

    logs = args.work / "logs/asap7" / args.design / "base"
    reports = args.work / "reports/asap7" / args.design / "base"

    # Gather
    cells, area, utilization = read_metrics(logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
    ])
    (drc,) = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    slack, unrouted = read_signoff(reports / "6_signoff.rpt")

    # Table
    rows = [
        ("Cells", f"{cells:,.0f}"),
        ("Area um2", f"{area:,.1f}"),
        ("Utilization %", f"{100 * utilization:.1f}"),
    ]
    for check, corner in CHECKS:
        wns, tns = slack[(check, corner)]
        rows += [
            (f"{check.capitalize()} WNS ps ({corner})", f"{wns:,.1f}"),
            (f"{check.capitalize()} TNS ps ({corner})", f"{tns:,.1f}"),
        ]
    rows += [
        ("DRC violations", f"{drc:.0f}"),
        ("Unrouted nets", f"{unrouted}"),
    ]
    print(f"== pnr {args.design}")
    for name, value in rows:
        print(f"{name:<22} {value:>12}")

    # Verdict
    faults = []
    for check, corner in CHECKS:
        if slack[(check, corner)][0] < 0:
            faults.append(f"{check} at {corner}")
    if drc > 0:
        faults.append("DRC")
    if unrouted > 0:
        faults.append("unrouted nets")
    if faults:
        fail(f"{args.design}: {', '.join(faults)}")
    print(f"PASS pnr {args.design}")


if __name__ == "__main__":
    main()
