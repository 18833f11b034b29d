#!/usr/bin/env python3
# =============================================================================
# cell_models.py : Verilator cell models from Liberty functions
# =============================================================================

import argparse
import gzip
import re
import sys
from pathlib import Path

GROUP_OPEN = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*(?:"([^"]*)"|([^;]*?))\s*;')
QUOTED = re.compile(r'"[^"]*"')
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[!'*&+|^()])")
CELL_NAME = re.compile(r"^\s*([A-Za-z_]\w*_ASAP7_\w+)\s+\S")

STATE_GROUPS = ("ff", "latch")
STATE_KEYS = ("clocked_on", "next_state", "enable", "data_in", "clear", "preset",
              "clear_preset_var1", "clear_preset_var2")


# =============================================================================
# Liberty reader
# =============================================================================

class Cell:

    def __init__(self, name):
        self.name = name
        self.pins = {}
        self.state = None
        self.unsupported = None


def open_text(path):
    if str(path).endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_cells(path, cells):
    stack = []
    cell = None
    pin = None
    with open_text(path) as source:
        for line in source:
            opened = GROUP_OPEN.match(line)
            if opened:
                kind, args = opened.group(1), opened.group(2).strip().strip('"')
                depth = len(stack)
                if kind == "cell" and depth == 1:
                    cell = Cell(args)
                    cells[args] = cell
                elif cell and depth == 2 and kind == "pin":
                    pin = {"name": args}
                    cell.pins[args] = pin
                elif cell and depth == 2 and kind in STATE_GROUPS:
                    names = [name.strip() for name in args.split(",")]
                    cell.state = {"kind": kind, "vars": names}
                elif cell and depth == 2 and kind in ("statetable", "bus", "bundle"):
                    cell.unsupported = kind
                stack.append(kind)
            else:
                attribute = ATTRIBUTE.match(line)
                if attribute and cell and len(stack) == 3:
                    key = attribute.group(1)
                    value = attribute.group(2) if attribute.group(2) is not None else attribute.group(3)
                    if stack[2] == "pin" and key in ("direction", "function"):
                        pin[key] = value
                    elif stack[2] in STATE_GROUPS and key in STATE_KEYS:
                        cell.state[key] = value

            closes = QUOTED.sub("", line).count("}")
            for _ in range(closes):
                kind = stack.pop()
                if kind == "cell":
                    cell = None
                elif kind == "pin":
                    pin = None


# =============================================================================
# Boolean functions
# =============================================================================

# Liberty precedence from loose to tight: | +, then & * and juxtaposition,
# then ^, then the prefix ! and postfix ' inversions
class Expression:

    def __init__(self, text):
        self.tokens = []
        position = 0
        while position < len(text):
            match = TOKEN.match(text, position)
            if not match:
                if text[position:].strip():
                    raise ValueError(f"bad function {text!r}")
                break
            self.tokens.append(match.group(1))
            position = match.end()
        self.index = 0

    def peek(self):
        return self.tokens[self.index] if self.index < len(self.tokens) else None

    def take(self):
        token = self.peek()
        self.index += 1
        return token

    def parse(self):
        result = self.parse_or()
        if self.peek() is not None:
            raise ValueError(f"trailing {self.peek()!r}")
        return result

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek() in ("+", "|"):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def parse_and(self):
        factors = [self.parse_xor()]
        while self.peek() is not None and self.peek() not in ("+", "|", ")"):
            if self.peek() in ("*", "&"):
                self.take()
            factors.append(self.parse_xor())
        return factors[0] if len(factors) == 1 else "(" + " & ".join(factors) + ")"

    def parse_xor(self):
        operands = [self.parse_unary()]
        while self.peek() == "^":
            self.take()
            operands.append(self.parse_unary())
        return operands[0] if len(operands) == 1 else "(" + " ^ ".join(operands) + ")"

    def parse_unary(self):
        token = self.take()
        if token == "!":
            result = "~" + self.parse_unary()
        elif token == "(":
            result = self.parse_or()
            if self.take() != ")":
                raise ValueError("unbalanced parentheses")
        elif token in ("0", "1"):
            result = "1'b" + token
        elif token and re.match(r"[A-Za-z_]", token):
            result = token
        else:
            raise ValueError(f"unexpected {token!r}")
        while self.peek() == "'":
            self.take()
            result = "~" + result
        return result


def verilog(text):
    return Expression(text).parse()


# An asynchronous control must be a single pin or its inverse
def edge_of(text):
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*", text)
    if not match:
        raise ValueError(f"asynchronous control {text!r} is not a single pin")
    return ("negedge " if match.group(1) else "posedge ") + match.group(2)


LEVELS = {"L": "1'b0", "H": "1'b1"}


# =============================================================================
# Module text
# =============================================================================

def write_state(state, functions):
    first, second = state["vars"][0], state["vars"][1]
    clear = state.get("clear")
    preset = state.get("preset")
    lines = [f"  reg {first};"]

    # A flip-flop with both clear and preset keeps the state of both
    # asserted when one is released, until its next clock or control edge.
    # The control that sets the state of both is tested first, so that every
    # branch tests one control pin, which Yosys needs to read the model.
    if state["kind"] == "ff":
        events = [edge_of(state["clocked_on"])]
        events += [edge_of(expression) for expression in (clear, preset) if expression]
        lines.append(f"  always @({' or '.join(events)}) begin")
        controls = [(clear, "1'b0"), (preset, "1'b1")]
        if clear and preset:
            both = LEVELS.get(state.get("clear_preset_var1"))
            if both is None:
                raise ValueError("clear and preset together need an L or H state")
            controls.sort(key=lambda control: control[1] != both)
        branch = "if"
        for control, level in controls:
            if control:
                lines.append(f"    {branch} ({verilog(control)}) {first} <= {level};")
                branch = "else if"
        update = f"{first} <= {verilog(state['next_state'])};"
        lines.append(f"    else {update}" if branch != "if" else f"    {update}")
        lines.append("  end")
    else:
        if clear or preset:
            raise ValueError("latch with clear or preset")
        lines += [
            "  always_latch begin",
            f"    if ({verilog(state['enable'])}) {first} = {verilog(state['data_in'])};",
            "  end",
        ]

    if any(re.search(rf"\b{second}\b", function) for function in functions):
        lines.append(f"  wire {second};")
        if clear and preset and state.get("clear_preset_var2") in LEVELS:
            both = f"{verilog(clear)} & {verilog(preset)}"
            lines.append(f"  assign {second} = ({both}) ? {LEVELS[state['clear_preset_var2']]} : ~{first};")
        else:
            lines.append(f"  assign {second} = ~{first};")
    return lines


def write_cell(cell):
    ports = [pin for pin in cell.pins.values() if pin.get("direction") in ("input", "output")]
    lines = [f"module {cell.name} ("]
    lines.append(",\n".join(f"    {pin['name']}" for pin in ports))
    lines.append(");")
    lines += [f"  {pin['direction']} {pin['name']};" for pin in ports]
    if cell.state:
        lines += write_state(cell.state, [pin.get("function", "") for pin in ports])
    for pin in ports:
        if pin["direction"] == "output":
            if "function" not in pin:
                raise ValueError(f"output {pin['name']} has no function")
            lines.append(f"  assign {pin['name']} = {verilog(pin['function'])};")
    lines += ["endmodule", ""]
    return lines


def used_cells(netlist):
    names = set()
    with open(netlist) as source:
        for line in source:
            match = CELL_NAME.match(line)
            if match:
                names.add(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--netlist", help="write only the cells this netlist uses")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        read_cells(path, cells)

    wanted = sorted(used_cells(args.netlist)) if args.netlist else sorted(cells)
    missing = [name for name in wanted if name not in cells]
    if missing:
        sys.exit(f"cell_models: no Liberty cell for {' '.join(missing)}")

    sources = " ".join(Path(path).name for path in args.liberty)
    lines = [
        f"// Generated by dv/gate/cell_models.py from {sources}",
        "// Zero-delay two-state models for Verilator. Do not edit.",
        "",
    ]
    skipped = []
    for name in wanted:
        cell = cells[name]
        if cell.unsupported:
            if args.netlist:
                sys.exit(f"cell_models: {name} uses a Liberty {cell.unsupported}")
            skipped.append(name)
            continue
        try:
            lines += write_cell(cell)
        except (KeyError, ValueError) as error:
            sys.exit(f"cell_models: {name}: {error}")
    Path(args.out).write_text("\n".join(lines))
    print(f"cell_models: {len(wanted) - len(skipped)} cells written, {len(skipped)} skipped")


if __name__ == "__main__":
    main()
