#!/usr/bin/env python3
# =============================================================================
# coverage.py : RTL line, branch and cover-point totals from Verilator
# =============================================================================
"""coverage.py <merged coverage.dat> <report file>

Sums the line and branch points of rtl/ and the cover points of the
testbenches (cover properties and covergroup bins), writes a table per file, and exits 1 when line or branch
coverage is under 90%, no cover point was found or one was never hit."""

import re
import sys
from collections import defaultdict

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def points(path):
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = POINT.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            yield fields, int(match.group(2))


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    hit = defaultdict(lambda: [0, 0])
    covers = {}
    for fields, count in points(sys.argv[1]):
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind in ("line", "branch") and name.startswith("rtl/"):
            total = hit[(name, kind)]
            total[0] += 1
            total[1] += 1 if count else 0
        elif kind == "covergroup":
            key = f"{name}:{fields.get('l', '?')} {fields.get('h', '')}"
            covers[key] = covers.get(key, 0) + count
        elif kind == "user":
            key = f"{name}:{fields.get('l', '?')} {fields.get('o', '')}".strip()
            covers[key] = covers.get(key, 0) + count

    if not hit:
        print("no RTL coverage points found")
        return 1

    lines = []
    sums = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted({name for name, _ in hit}):
        row = [name]
        for kind in ("line", "branch"):
            points_all, points_hit = hit.get((name, kind), [0, 0])
            sums[kind][0] += points_all
            sums[kind][1] += points_hit
            row.append(f"{points_hit:6d}/{points_all:<6d} {100.0 * points_hit / max(points_all, 1):5.1f}%")
        lines.append(f"{row[0]:40s} {row[1]:>22s} {row[2]:>22s}")

    missed = sorted(key for key, count in covers.items() if count == 0)
    line_pct = 100.0 * sums["line"][1] / max(sums["line"][0], 1)
    branch_pct = 100.0 * sums["branch"][1] / max(sums["branch"][0], 1)
    summary = [
        f"{'file':40s} {'lines hit/all':>22s} {'branches hit/all':>22s}",
        *lines,
        f"{'total':40s} {line_pct:21.1f}% {branch_pct:21.1f}%",
        f"cover points: {len(covers) - len(missed)} of {len(covers)} hit",
        *(f"  never hit: {key}" for key in missed),
    ]
    with open(sys.argv[2], "w") as report:
        report.write("\n".join(summary) + "\n")
    print("\n".join(summary[-2 - len(missed):]))

    # A suite without cover points has not shown its test plan
    ok = line_pct >= TARGET and branch_pct >= TARGET and covers and not missed
    print(f"coverage {'PASS' if ok else 'FAIL'}: lines {line_pct:.1f}%, branches {branch_pct:.1f}% (target {TARGET:.0f}%)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
