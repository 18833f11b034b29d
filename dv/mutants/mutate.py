#!/usr/bin/env python3
# =============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""draw:  pick lines of the unit RTL with shuf and write the mutant table;
       an optional list of files limits the draw to lines of those files.
apply: copy rtl/ to a folder and apply one row of the table to the copy.
check: fail when a row's line no longer holds its text."""

import csv
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![!=<>])!(?!=)", ""),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|state|grant|req\b|ack|nak|busy|full|empty")

UNIT_OF = [
    ("mc_sbfc", "sbfc"), ("mc_crc8", "sbfc"), ("mc_async_fifo", "sbfc"),
    ("mc_sync_handshake", "sbfc"), ("mc_train_tx", "trainb"), ("mc_train_rx", "trainb"),
    ("mc_stats", "stats"),
    ("mc_txbuf", "txbuf"), ("mc_sched", "sched"), ("mc_txcred", "sched"),
    ("mc_pack", "pack"), ("mc_replay", "replay"), ("mc_lane", "lane"),
    ("mc_train", "train"), ("mc_rxbuf", "rxbuf"), ("mc_rxchk", "rxchk"),
    ("mc_credgen", "credgen"), ("mc_csr", "csr"),
]


NOTE = ("# Deliberate test faults. Each row is applied only to a copy of rtl/ by "
        "mutate.py apply, never to the design, to check that its unit test fails.\n")


def table_lines(handle):
    return (line for line in handle if not line.startswith("#"))


def unit_of(name):
    for prefix, unit in UNIT_OF:
        if name.startswith(prefix):
            return unit
    return None


def code_part(text):
    return text.split("//", 1)[0]


def mutation(text):
    body = code_part(text)
    if re.search(r"^\s*(assert|assume|cover|localparam|parameter|typedef|import|`)", body):
        return None
    if "assert property" in body or "|->" in body or "|=>" in body or not body.strip():
        return None
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, body)
        if match:
            return body[:match.start()] + replacement + body[match.end():] + text[len(body):]
    return None


def in_assertion_block(lines, index):
    # Lines after the assertion banner at the end of a module are not design
    for earlier in range(index, -1, -1):
        if re.match(r"\s*//\s*(Assertions|Properties)\s*$", lines[earlier], re.I):
            return True
        if re.match(r"\s*endmodule", lines[earlier]) and earlier != index:
            return False
    return False


def candidates(units, files=None):
    control, data = [], []
    for path in sorted(Path("rtl").glob("mc_*.sv")):
        unit = unit_of(path.name)
        if unit not in units or (files and str(path) not in files):
            continue
        lines = path.read_text().splitlines()
        for number, text in enumerate(lines, 1):
            new = mutation(text)
            if new is None or in_assertion_block(lines, number - 1):
                continue
            row = {"file": str(path), "line": number, "old": text.strip(),
                   "new": new.strip(), "test": f"unit.{unit}"}
            (control if CONTROL.search(code_part(text)) else data).append(row)
    return control, data


def shuf(rows, count, seed):
    listing = "\n".join(str(i) for i in range(len(rows)))
    source = subprocess.run(
        ["bash", "-c", f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 < /dev/zero 2>/dev/null | head -c 1048576"],
        capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_source.name}"],
                                input=listing, capture_output=True, text=True, check=True).stdout
    return [rows[int(i)] for i in picked.split()]


def draw(units, total, seed, files=None):
    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(table_lines(handle), delimiter="\t"))
    taken = {(row["file"], str(row["line"])) for row in existing}

    # Spread the rows over the units, half of them on control lines
    rows = []
    per_unit = total // len(units)
    for index, unit in enumerate(units):
        control, data = candidates([unit], files)
        control = [r for r in control if (r["file"], str(r["line"])) not in taken]
        data = [r for r in data if (r["file"], str(r["line"])) not in taken]
        want_control = (per_unit + 1) // 2 if index % 2 == 0 else per_unit // 2
        for row in shuf(control, want_control, f"{seed}-{unit}-control"):
            rows.append({"kind": "control", **row})
        for row in shuf(data, per_unit - want_control, f"{seed}-{unit}-data"):
            rows.append({"kind": "data", **row})

    # Rows that left the table keep their numbers retired
    start = max((int(row["id"][1:]) for row in existing), default=0)
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for offset, row in enumerate(rows):
            writer.writerow({"id": f"M{start + offset + 1:02d}", **row})


def check():
    # Every row must name its line exactly, so a moved line is found at lint
    with TABLE.open() as handle:
        rows = list(csv.DictReader(table_lines(handle), delimiter="\t"))
    moved = 0
    for row in rows:
        lines = Path(row["file"]).read_text().splitlines()
        index = int(row["line"]) - 1
        if index >= len(lines) or not same_text(lines[index], row["old"]):
            print(f"{row['id']}: {row['file']} line {row['line']} no longer holds its text")
            moved += 1
    return 1 if moved else 0


def same_text(line, text):
    # Formatting may realign a line, so runs of blanks compare equal
    return " ".join(line.split()) == " ".join(text.split())


def apply(mutant_id, folder):
    with TABLE.open() as handle:
        rows = {row["id"]: row for row in csv.DictReader(table_lines(handle), delimiter="\t")}
    row = rows[mutant_id]
    target = Path(folder)
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree("rtl", target / "rtl")
    path = target / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or not same_text(lines[index], row["old"]):
        print(f"{mutant_id}: line gone")
        return 3
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return 0


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        files = sys.argv[5].split(",") if len(sys.argv) > 5 else None
        draw(sys.argv[4].split(","), int(sys.argv[2]), sys.argv[3], files)
    elif sys.argv[1] == "check":
        sys.exit(check())
    elif sys.argv[1] == "apply":
        sys.exit(apply(sys.argv[2], sys.argv[3]))
    else:
        print(__doc__)
        sys.exit(2)
