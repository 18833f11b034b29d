#!/usr/bin/env python3
# =============================================================================
# cpu_time.py : CPU seconds of each CI step from a build folder
# =============================================================================
"""cpu_time.py <build> [--coverage <folder>] [--all]

Sums the CPU seconds (user and system, the .cpu files that the Makefile and
the runners write) of lint, elab, the testbench builds, the runs, the
mutants and the proofs found in the build folder. A step that ran but left
no .cpu file, or one that cannot be read, fails the report."""

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

VERILATE = re.compile(r"- Verilator: Walltime .*; cpu ([0-9.]+) s")


class DataError(Exception):
    pass


def seconds(path):
    try:
        with open(path) as handle:
            words = handle.read().split()
    except OSError:
        raise DataError(f"{path}: missing")
    if not words:
        raise DataError(f"{path}: empty")
    try:
        return sum(float(word) for word in words)
    except ValueError:
        raise DataError(f"{path}: not a CPU time")


def verilate_seconds(log):
    try:
        with open(log, errors="replace") as handle:
            found = VERILATE.findall(handle.read())
    except OSError:
        raise DataError(f"{log}: missing")
    if not found:
        raise DataError(f"{log}: no Verilator time line")
    return float(found[-1])


# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------

def builds(folder):
    rows = []
    for cpu in sorted(glob.glob(os.path.join(folder, "unit", "*", "build.cpu")) +
                      glob.glob(os.path.join(folder, "top*", "build.cpu"))):
        place = os.path.dirname(cpu)
        name = os.path.relpath(place, folder).replace("/", ".")
        total = seconds(cpu)
        verilate = verilate_seconds(os.path.join(place, "build.log"))
        rows.append(("verilate", name, verilate))
        rows.append(("c++", name, total - verilate))
    return rows


def runs(folder):
    rows = []
    listing = os.path.join(folder, "regress.list")
    with open(listing) as handle:
        for text in handle:
            words = text.split()
            if len(words) < 3:
                continue
            kind = "run." + words[0].split(".", 1)[0]
            rows.append((kind, words[0], seconds(words[2] + ".cpu")))
    return rows


def mutants(folder):
    rows = []
    for result in sorted(glob.glob(os.path.join(folder, "*.result"))):
        base = result[:-len(".result")]
        name = os.path.basename(base)
        with open(result) as handle:
            state = handle.read().split("\t")[-1].strip()
        if state != "gone":
            rows.append(("mutant.build", name, seconds(base + ".build.cpu")))
        if os.path.exists(base + ".run.cpu") or state not in ("gone", "build-error"):
            rows.append(("mutant.run", name, seconds(base + ".run.cpu")))
    return rows


def plain(folder, kind, pattern):
    return [(kind, os.path.basename(cpu)[:-len(".cpu")], seconds(cpu))
            for cpu in sorted(glob.glob(os.path.join(folder, pattern)))]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--coverage", help="test folder, default <build>/cov")
    parser.add_argument("--all", action="store_true", help="print every step, not only the sums")
    args = parser.parse_args()
    tests = args.coverage or os.path.join(args.build, "cov")

    rows = []
    try:
        rows += plain(os.path.join(args.build, "lint"), "lint", "*.cpu")
        rows += plain(os.path.join(args.build, "elab"), "elab", "*.cpu")
        if os.path.isdir(tests):
            rows += builds(tests)
            rows += runs(tests)
        rows += mutants(os.path.join(args.build, "mutants"))
        rows += plain(os.path.join(args.build, "formal"), "formal", "*.cpu")
    except (DataError, OSError) as error:
        print(f"FAIL cpu_time: {error}")
        return 1
    if not rows:
        print(f"FAIL cpu_time: no CPU times under {args.build}")
        return 1

    sums = defaultdict(float)
    counts = defaultdict(int)
    for kind, name, value in rows:
        sums[kind] += value
        counts[kind] += 1
        if args.all:
            print(f"{kind:<14} {name:<48} {value:9.1f}")
    if args.all:
        print()
    for kind in sorted(sums):
        print(f"{kind:<14} {counts[kind]:4d} steps {sums[kind]:9.1f} s")
    print(f"{'total':<14} {len(rows):4d} steps {sum(sums.values()):9.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
