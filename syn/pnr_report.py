#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of one flow run
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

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
            slack[check] = (corner, float(wns), float(tns))
        elif re.fullmatch(r"unrouted \d+", line.strip()):
            unrouted = int(line.split()[1])
        elif line.strip():
            fail(f"cannot parse '{line}' in {path.name}")
    if set(slack) != {"setup", "hold"} or unrouted is None:
        fail(f"{path.name} lacks the setup, hold or unrouted line")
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
    setup_corner, setup_wns, setup_tns = slack["setup"]
    hold_corner, hold_wns, hold_tns = slack["hold"]

    # Table
    rows = [
        ("Cells", f"{cells:,.0f}"),
        ("Area um2", f"{area:,.1f}"),
        ("Utilization %", f"{100 * utilization:.1f}"),
        (f"Setup WNS ps ({setup_corner})", f"{setup_wns:,.1f}"),
        (f"Setup TNS ps ({setup_corner})", f"{setup_tns:,.1f}"),
        (f"Hold WNS ps ({hold_corner})", f"{hold_wns:,.1f}"),
        (f"Hold TNS ps ({hold_corner})", f"{hold_tns:,.1f}"),
        ("DRC violations", f"{drc:.0f}"),
        ("Unrouted nets", f"{unrouted}"),
    ]
    print(f"== pnr {args.design}")
    for name, value in rows:
        print(f"{name:<22} {value:>12}")

    # Verdict
    faults = []
    if setup_wns < 0:
        faults.append("setup")
    if hold_wns < 0:
        faults.append("hold")
    if drc > 0:
        faults.append("DRC")
    if unrouted > 0:
        faults.append("unrouted nets")
    if faults:
        fail(f"{args.design}: {', '.join(faults)}")
    print(f"PASS pnr {args.design}")


if __name__ == "__main__":
    main()
