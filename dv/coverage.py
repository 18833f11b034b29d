#!/usr/bin/env python3
# =============================================================================
# coverage.py : RTL line, branch and cover-point totals from Verilator
# =============================================================================
"""coverage.py --runs <regress.list> --exclude <list> --plan <cover.sv>... <report>

Reads the coverage data of every passing run of the regression list, sums the
line and branch points of rtl/*.sv over all runs and instances, drops the
points of the exclusion list, and checks the cover properties of the plan
files. Exits 1 when lines or branches are under 90%, a cover point was never
hit, or any input is missing, stale or cannot be parsed."""

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
MODULE = re.compile(r"^\s*module\s+\w+", re.MULTILINE)
CODE = re.compile(r"\b(always\w*|initial|function|task)\b|\?")
COMMENT = re.compile(r"//.*$", re.MULTILINE)
EXCLUDE_KINDS = ("line", "if", "else", "cond_then", "cond_else")


class DataError(Exception):
    pass


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

def line_set(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def records(path):
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                raise DataError(f"{path}:{number}: not a coverage record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise DataError(f"{path}:{number}: field without a value")
                fields[key] = value
            if "t" not in fields and fields.get("page", "").startswith("v_"):
                fields["t"] = fields["page"][2:].split("/", 1)[0]
            for key in ("t", "f", "l"):
                if key not in fields:
                    raise DataError(f"{path}:{number}: record without '{key}'")
            yield fields, int(match.group(2))


def passing_runs(path):
    runs, left_out = [], []
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if len(words) < 3:
                continue
            name, log = words[0], words[2]
            try:
                with open(log + ".ok") as status:
                    passed = status.read().strip() == "1"
            except OSError:
                passed = False
            if not passed:
                left_out.append(name)
            elif not os.path.isfile(log + ".dat"):
                raise DataError(f"{name} passed but wrote no coverage data ({log}.dat)")
            else:
                runs.append((name, log + ".dat"))
    if not runs:
        raise DataError(f"no passing run in {path}")
    return runs, left_out


def exclusions(path):
    table = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.rstrip("\n").split("\t")
            if len(columns) != 4 or not columns[3].strip():
                raise DataError(f"{path}:{number}: need file:line, points, source text and a reason")
            place, kind, source, reason = (column.strip() for column in columns)
            name, _, line = place.rpartition(":")
            if kind not in EXCLUDE_KINDS:
                raise DataError(f"{path}:{number}: points must be one of {', '.join(EXCLUDE_KINDS)}")
            try:
                with open(name) as rtl:
                    lines = rtl.read().split("\n")
                actual = lines[int(line) - 1].strip()
            except (OSError, ValueError, IndexError):
                raise DataError(f"{path}:{number}: no line {place}")
            if actual != source:
                raise DataError(f"{path}:{number}: {place} now reads '{actual}', not '{source}'")
            table[(name, int(line), kind)] = reason
    return table


def plan_labels(paths):
    labels = set()
    for path in paths:
        with open(path) as handle:
            found = {(path, match.group(1)) for match in map(LABEL.match, handle) if match}
        if not found:
            raise DataError(f"{path}: no cover property")
        labels |= found
    return labels


# -----------------------------------------------------------------------------
# Sums
# -----------------------------------------------------------------------------

def gather(runs):
    points = defaultdict(int)
    spans = defaultdict(set)
    covers = defaultdict(int)
    for _, path in runs:
        for fields, count in records(path):
            kind, name = fields["t"], fields["f"]
            if kind in ("line", "branch"):
                if not name.startswith("rtl/"):
                    continue
                key = (name, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                points[key] += count
                spans[key] |= line_set(fields["S"]) if fields.get("S") else {int(fields["l"])}
            elif kind == "user":
                covers[(name, fields.get("o", "?"))] += count
            elif kind == "covergroup":
                covers[(name, fields.get("h", "?"))] += count
            else:
                raise DataError(f"{path}: unexpected point type '{kind}' in {name}")
    return points, spans, covers


# Verilator 5.052 never counts an arm whose statement is a return, so such a
# miss is flagged for a reader but still counted against the total
def uncounted(text):
    return "  [return arm, not counted by Verilator]" if re.search(r"\breturn\b", text) else ""


def main():
    parser = argparse.ArgumentParser(usage=__doc__)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", action="append", required=True)
    parser.add_argument("report")
    args = parser.parse_args()

    try:
        runs, left_out = passing_runs(args.runs)
        excluded = exclusions(args.exclude)
        labels = plan_labels(args.plan)
        points, spans, covers = gather(runs)
    except (DataError, OSError) as error:
        print(f"coverage FAIL: {error}")
        return 1

    problems = []
    sources = sorted(glob.glob("rtl/*.sv"))
    if not sources:
        problems.append("no rtl/*.sv found from the working folder")

    # Lines: a source line counts as hit only when every line point on it was
    line_points = defaultdict(lambda: defaultdict(list))
    branches = defaultdict(list)
    for key, count in points.items():
        name, kind, line, _, comment = key
        if kind == "line":
            for covered in spans[key]:
                line_points[name][covered].append(count)
        else:
            branches[name].append((line, comment, count))

    rows, missed_text, sums = [], [], {"line": [0, 0], "branch": [0, 0]}
    used = set()
    for name in sources:
        with open(name) as handle:
            text = handle.read()
        source = text.split("\n")
        if name not in line_points and name not in branches:
            # Verilator places no point on a continuous assignment without a
            # condition or on an instance, so such a module has no data
            code = COMMENT.sub("", text)
            if MODULE.search(code) and CODE.search(code):
                problems.append(f"{name}: module without coverage data")
            else:
                rows.append(f"{name:36s} {'no code points':>20s}")
            continue

        totals = {"line": [0, 0], "branch": [0, 0]}
        for line, counts in sorted(line_points[name].items()):
            hit = min(counts) > 0
            if (name, line, "line") in excluded:
                used.add((name, line, "line"))
                if hit:
                    problems.append(f"{name}:{line}: excluded line was hit")
                continue
            totals["line"][0] += 1
            totals["line"][1] += hit
            if not hit:
                missed_text.append(f"{name}:{line} line {source[line - 1].strip()}{uncounted(source[line - 1])}")
        for line, comment, count in sorted(branches[name]):
            rule = (name, line, comment)
            if rule in excluded:
                used.add(rule)
                if count:
                    problems.append(f"{name}:{line}: excluded {comment} arm was hit")
                continue
            totals["branch"][0] += 1
            totals["branch"][1] += count > 0
            if not count:
                missed_text.append(f"{name}:{line} {comment} {source[line - 1].strip()}{uncounted(source[line - 1])}")

        cells = []
        for kind in ("line", "branch"):
            every, hit = totals[kind]
            sums[kind][0] += every
            sums[kind][1] += hit
            share = f"{100.0 * hit / every:5.1f}%" if every else "   -  "
            cells.append(f"{hit:5d}/{every:<5d} {share}")
        rows.append(f"{name:36s} {cells[0]:>20s} {cells[1]:>20s}")

    unknown = {name for name, _, _, _, _ in points} - set(sources)
    problems += [f"{name}: coverage data for a file that is not in rtl/" for name in sorted(unknown)]
    problems += [f"{name}:{line}: exclusion of '{kind}' matches no point" for name, line, kind in sorted(set(excluded) - used)]

    # Cover points of the plan files must be present, and every one hit
    problems += [f"{path}: {label} has no coverage data" for path, label in sorted(labels - set(covers))]
    if not covers:
        problems.append("no cover points found")
    missed = sorted(key for key, count in covers.items() if count == 0)

    line_pct = 100.0 * sums["line"][1] / max(sums["line"][0], 1)
    branch_pct = 100.0 * sums["branch"][1] / max(sums["branch"][0], 1)
    total = [f"{sums[kind][1]:5d}/{sums[kind][0]:<5d} {share:5.1f}%"
             for kind, share in (("line", line_pct), ("branch", branch_pct))]
    report = [
        f"runs: {len(runs)} passing runs summed, {len(left_out)} failing left out",
        *(f"  left out: {name}" for name in left_out),
        "",
        f"{'file':36s} {'lines hit/all':>20s} {'branches hit/all':>20s}",
        *rows,
        f"{'total':36s} {total[0]:>20s} {total[1]:>20s}",
        f"excluded: {len(used)} entries of {args.exclude}",
        "",
        f"cover points: {len(covers) - len(missed)} of {len(covers)} hit",
        *(f"  {count:10d}  {name}:{label}" for (name, label), count in sorted(covers.items())),
        "",
        "never hit:",
        *(f"  {name}:{label}" for name, label in missed),
        "",
        "problems:",
        *(f"  {problem}" for problem in problems),
        "",
        "uncovered:",
        *(f"  {item}" for item in missed_text),
    ]
    with open(args.report, "w") as handle:
        handle.write("\n".join(report) + "\n")

    for problem in problems:
        print(f"coverage problem: {problem}")
    for name, label in missed:
        print(f"cover point never hit: {name}:{label}")
    ok = line_pct >= TARGET and branch_pct >= TARGET and not missed and not problems
    print(f"coverage {'PASS' if ok else 'FAIL'}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%"
          f" (target {TARGET:.0f}%), cover points {len(covers) - len(missed)} of {len(covers)},"
          f" report {args.report}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
