#!/usr/bin/env python3
# =============================================================================
# cell_check.py : Icarus bench comparing generated and PDK cell models
# =============================================================================

import argparse
import re
from pathlib import Path

MODULE = re.compile(r"module (\w+) \((.*?)\);(.*?)endmodule", re.S)
CLOCK = "CLK"
ASYNC_CONTROLS = ("RESETN", "SETN")
SEQUENCE_STEPS = 2000
SETTLE_STEPS = 4


def read_models(path):
    models = []
    for name, _, body in MODULE.findall(Path(path).read_text()):
        inputs = re.findall(r"^\s*input (\w+);", body, re.M)
        outputs = re.findall(r"^\s*output (\w+);", body, re.M)
        models.append((name, inputs, outputs, "always" in body))
    return models


def compare(name, outputs, guard):
    lines = []
    for output in outputs:
        reference, generated = f"{name}_{output}_ref", f"{name}_{output}_gen"
        lines += [
            f"      if ({guard}{reference} !== {generated}) begin",
            "        errors = errors + 1;",
            f"        if (errors <= 20) $display(\"MISMATCH {name} {output} inputs %b pdk %b generated %b\",",
            f"                                   {name}_in, {reference}, {generated});",
            "      end",
        ]
    return lines


def write_bench(models):
    lines = ["`timescale 1ns / 1ps", "", "module tb_cells;", "", "  integer errors;", "  integer step;",
             "  integer draw;", ""]
    stimulus = []

    for name, inputs, outputs, sequential in models:
        width = len(inputs)
        lines.append(f"  reg [{width - 1}:0] {name}_in;")
        for output in outputs:
            lines.append(f"  wire {name}_{output}_ref;")
            lines.append(f"  wire {name}_{output}_gen;")
        for prefix, suffix in (("", "ref"), ("gen_", "gen")):
            pins = [f".{pin}({name}_in[{index}])" for index, pin in enumerate(inputs)]
            pins += [f".{output}({name}_{output}_{suffix})" for output in outputs]
            lines.append(f"  {prefix}{name} u_{suffix}_{name} ({', '.join(pins)});")
        lines.append("")

        # Every input combination of a gate
        if not sequential:
            stimulus += [
                f"    for (step = 0; step < {1 << width}; step = step + 1) begin",
                f"      {name}_in = step;",
                "      #1;",
            ]
            stimulus += compare(name, outputs, "")
            stimulus += ["    end", ""]
            continue

        # Random clocked sequences with one asynchronous control at a time,
        # data and controls changing away from the clock edge
        clock = inputs.index(CLOCK)
        controls = [index for index, pin in enumerate(inputs) if pin in ASYNC_CONTROLS]
        guard = f"step >= {SETTLE_STEPS} && "
        stimulus += [f"    {name}_in = 0;", f"    for (step = 0; step < {SEQUENCE_STEPS}; step = step + 1) begin",
                     "      draw = $random;"]
        for index, pin in enumerate(inputs):
            if index != clock and index not in controls:
                stimulus.append(f"      {name}_in[{index}] = draw[{index}];")
        for position, index in enumerate(controls):
            stimulus.append(f"      {name}_in[{index}] = !(draw[31:28] == {position});")
        stimulus.append("      #1;")
        stimulus += compare(name, outputs, guard)
        stimulus += [f"      {name}_in[{clock}] = !{name}_in[{clock}];", "      #1;"]
        stimulus += compare(name, outputs, guard)
        stimulus += ["    end", ""]

    lines += ["  initial begin", "    errors = 0;", ""] + stimulus
    lines += [
        "    if (errors == 0) $display(\"PASS gatecells %0d cells\", " + str(len(models)) + ");",
        "    else $display(\"FAIL gatecells %0d mismatches\", errors);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--models", required=True, help="output of cell_models.py")
    parser.add_argument("--out-dir", required=True)
    args = parser.parse_args()

    models = read_models(args.models)
    out = Path(args.out_dir)
    renamed = re.sub(r"^module (\w+) \(", r"module gen_\1 (", Path(args.models).read_text(), flags=re.M)
    (out / "cells_gen.v").write_text(renamed)
    (out / "tb_cells.v").write_text(write_bench(models))
    print(f"cell_check: {len(models)} cells")


if __name__ == "__main__":
    main()
