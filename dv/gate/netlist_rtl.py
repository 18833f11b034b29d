#!/usr/bin/env python3
# =============================================================================
# netlist_rtl.py : netlist with cells written out as their models
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# The models come from the script next to this one, and no byte code is left
# in the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from cell_models import read_cells, verilog, write_state  # noqa: E402

ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")
MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\((.*)$")
INSTANCE_OPEN = re.compile(r"^\s+(\\\S+|[A-Za-z_]\w*)\s+(\\\S+ |[A-Za-z_]\w*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
INSTANCE_CLOSE = re.compile(r"^\s*\);\s*$")
IDENTIFIER = re.compile(r"(?<!['\w\\])[A-Za-z_]\w*")
CONSTANT = re.compile(r"^\d+'[bh][01xz]+$")


# =============================================================================
# Names
# =============================================================================

# Escaped module names of a hierarchical netlist become plain identifiers,
# which keeps the names of the generated C++ readable
def plain(name):
    return re.sub(r"\W", "_", name.lstrip("\\").strip())


def rename_modules(lines, prefix):
    names = {}
    for line in lines:
        match = MODULE_LINE.match(line)
        if match:
            original = match.group(1).lstrip("\\")
            names[original] = prefix + plain(original)
    if len(set(names.values())) != len(names):
        sys.exit("netlist_rtl: two module names map to one identifier")
    return names


# =============================================================================
# Cells
# =============================================================================

class Writer:

    def __init__(self):
        self.count = 0

    # Pins become their nets and the state variables get names of their own,
    # in one pass so that an inserted net is never substituted again. An
    # escaped net keeps the space that ends it.
    def substitute(self, text, names):
        return IDENTIFIER.sub(lambda match: names.get(match.group(0), match.group(0)), text)

    def cell(self, cell, instance, pins):
        self.count += 1
        names = {}
        lines = []
        for pin in cell.pins.values():
            if pin.get("direction") != "input":
                continue
            net = pins.get(pin["name"], "").lstrip()
            if not net.strip():
                sys.exit(f"netlist_rtl: {instance.strip()} leaves input {pin['name']} open")
            names[pin["name"]] = net

        if cell.state:
            for variable in cell.state["vars"]:
                names[variable] = f"cell_{self.count}_{variable}"

            # An edge needs a net, so a tied control gets a wire of its own
            for key in ("clocked_on", "clear", "preset"):
                expression = cell.state.get(key)
                if not expression:
                    continue
                pin = expression.strip().lstrip("!").strip()
                if CONSTANT.match(names[pin].strip()):
                    tie = f"cell_{self.count}_{pin}"
                    lines.append(f"  wire {tie} = {names[pin]};")
                    names[pin] = tie

            functions = [pin.get("function", "") for pin in cell.pins.values()]
            for line in write_state(cell.state, functions):
                lines.append(self.substitute(line, names))

        for pin in cell.pins.values():
            net = pins.get(pin["name"], "").lstrip()
            if pin.get("direction") == "output" and net.strip():
                expression = self.substitute(verilog(pin["function"]), names)
                lines.append(f"  assign {net} = {expression};")
        return lines


# =============================================================================
# Netlist
# =============================================================================

def convert(netlist, cells, prefix):
    lines = Path(netlist).read_text().splitlines()
    modules = rename_modules(lines, prefix)
    writer = Writer()
    output = []
    index = 0
    while index < len(lines):
        line = lines[index]
        index += 1
        if ATTRIBUTE_LINE.match(line):
            continue

        match = MODULE_LINE.match(line)
        if match:
            output.append(f"module {modules[match.group(1).lstrip(chr(92))]}({match.group(2)}")
            continue

        match = INSTANCE_OPEN.match(line)
        if not match:
            output.append(line)
            continue

        kind, instance = match.group(1).lstrip("\\"), match.group(2)
        body = []
        while not INSTANCE_CLOSE.match(lines[index]):
            body.append(lines[index])
            index += 1
        index += 1

        if kind in cells:
            pins = {}
            for connection in body:
                pin = CONNECTION.match(connection)
                if not pin:
                    sys.exit(f"netlist_rtl: cannot read {connection.strip()!r}")
                pins[pin.group(1)] = pin.group(2)
            output += writer.cell(cells[kind], instance, pins)
        else:
            output.append(f"  {modules.get(kind, kind)} {instance}(")
            output += body
            output.append("  );")
    return output, modules, writer.count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--prefix", default="", help="put in front of every module name")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        read_cells(path, cells)
    unsupported = {name for name, cell in cells.items() if cell.unsupported}
    for name in unsupported:
        del cells[name]

    output, modules, written = convert(args.netlist, cells, args.prefix)
    used = set(re.findall(r"^\s+(\w+_ASAP7_\w+)\s", "\n".join(output), re.M))
    if used:
        sys.exit(f"netlist_rtl: cells without a model: {' '.join(sorted(used))}")

    header = [
        f"// Generated by dv/gate/netlist_rtl.py from {Path(args.netlist).name}. Do not edit.",
        "// Each cell is written out as its model from cell_models.py.",
        "",
    ]
    Path(args.out).write_text("\n".join(header + output) + "\n")
    print(f"netlist_rtl: {written} cells in {len(modules)} modules")


if __name__ == "__main__":
    main()
