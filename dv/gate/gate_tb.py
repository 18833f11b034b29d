#!/usr/bin/env python3
# =============================================================================
# gate_tb.py : Icarus reset-from-X testbench for a netlist
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# Clock periods in ns, core 333 MHz and sideband 125 MHz
CORE_CLOCK = "clk"
CORE_PERIOD = 3.0
SIDEBAND_PERIOD = 8.0

# Edge offsets in ns. No edge of one clock meets an edge of the other, a
# reset change or a sample, because zero-delay cells would race there.
CORE_RISE = 1.0
SIDEBAND_RISE = 2.3
RELEASE_OFFSET = 0.5
SAMPLE_OFFSET = 0.9

# Core cycles with every input X before reset is asserted
POWER_UP_CYCLES = 2

# Outputs qualified by a valid or sync output are data and are only reported
DATA_SUFFIXES = ("data", "keep", "dest", "user", "last", "body")

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([\\\w.$\[\]]+)\s*;")


def read_ports(netlist, top):
    module_start = re.compile(r"^\s*module\s+" + re.escape(top) + r"\s*\(")
    ports = []
    inside = False
    with open(netlist) as source:
        for line in source:
            if not inside:
                inside = bool(module_start.match(line))
                continue
            if line.lstrip().startswith("endmodule"):
                break
            match = PORT_DECL.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not inside:
        sys.exit(f"gate_tb: module {top} not found in {netlist}")
    return ports


def is_clock(name):
    return name == CORE_CLOCK or name.endswith("_clk")


def is_reset(name):
    return name.endswith("rst_n")


def is_data(name):
    return name.endswith(DATA_SUFFIXES)


def declare(kind, name, width):
    vector = f"[{width - 1}:0] " if width > 1 else ""
    return f"  {kind} {vector}{name};"


def write_testbench(top, ports, reset_cycles, run_cycles):
    inputs = [p for p in ports if p[0] == "input"]
    outputs = [p for p in ports if p[0] == "output"]
    clocks = [p[1] for p in inputs if is_clock(p[1])]
    resets = [p[1] for p in inputs if is_reset(p[1])]
    idles = [p for p in inputs if p[1] not in clocks and p[1] not in resets]
    control_outputs = [p for p in outputs if not is_data(p[1])]
    data_outputs = [p for p in outputs if is_data(p[1])]

    if CORE_CLOCK not in clocks:
        sys.exit(f"gate_tb: {top} has no input {CORE_CLOCK}")
    if not resets:
        sys.exit(f"gate_tb: {top} has no active-low reset")
    if not control_outputs:
        sys.exit(f"gate_tb: {top} has no control output to check")
    if any(p[0] == "inout" for p in ports):
        sys.exit(f"gate_tb: {top} has an inout port")
    if any(p[2] > 4096 for p in outputs):
        sys.exit(f"gate_tb: {top} has an output wider than 4096 bits")

    lines = ["`timescale 1ns / 10ps", "", "module tb_gate;", ""]

    # Declarations
    lines += [declare("reg", p[1], p[2]) for p in inputs]
    lines += [declare("wire", p[1], p[2]) for p in outputs]
    lines += [
        "",
        "  integer cycle;",
        "  integer index;",
        "  integer failures;",
        f"  integer first_unknown[0:{len(control_outputs) - 1}];",
        f"  integer unknown_samples[0:{len(control_outputs) - 1}];",
        "",
        "  function integer unknown_bits(input [4095:0] value, input integer width);",
        "    integer bit_index;",
        "    begin",
        "      unknown_bits = 0;",
        "      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)",
        "        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1)",
        "          unknown_bits = unknown_bits + 1;",
        "    end",
        "  endfunction",
        "",
    ]

    # Netlist
    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"      .{p[1]}({p[1]})" for p in ports))
    lines += ["  );", ""]

    # Clocks
    for name in clocks:
        period = CORE_PERIOD if name == CORE_CLOCK else SIDEBAND_PERIOD
        rise = CORE_RISE if name == CORE_CLOCK else SIDEBAND_RISE
        lines += [
            "  initial begin",
            f"    {name} = 1'b0;",
            f"    #{rise:.1f} forever begin",
            f"      {name} = 1'b1;",
            f"      #{period / 2:.1f} {name} = 1'b0;",
            f"      #{period / 2:.1f};",
            "    end",
            "  end",
            "",
        ]

    # Power-up X, then reset with idle inputs
    assert_time = RELEASE_OFFSET + POWER_UP_CYCLES * CORE_PERIOD
    lines += ["  initial begin", f"    #{assert_time:.1f};"]
    lines += [f"    {name} = 1'b0;" for name in resets]
    lines += [f"    {p[1]} = {p[2]}'d0;" for p in idles]
    lines += [f"    #{reset_cycles * CORE_PERIOD:.1f};"]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += ["  end", ""]

    # Control outputs after release
    first_sample = SAMPLE_OFFSET + (POWER_UP_CYCLES + reset_cycles + 1) * CORE_PERIOD
    lines += [
        "  initial begin",
        "    failures = 0;",
        f"    for (index = 0; index < {len(control_outputs)}; index = index + 1) begin",
        "      first_unknown[index] = 0;",
        "      unknown_samples[index] = 0;",
        "    end",
        "",
        f"    #{first_sample:.1f};",
        f"    for (cycle = 1; cycle <= {run_cycles}; cycle = cycle + 1) begin",
    ]
    for index, (_, name, width) in enumerate(control_outputs):
        lines += [
            f"      if (unknown_bits({name}, {width}) != 0) begin",
            f"        if (unknown_samples[{index}] == 0) first_unknown[{index}] = cycle;",
            f"        unknown_samples[{index}] = unknown_samples[{index}] + 1;",
            "      end",
        ]
    lines += [f"      #{CORE_PERIOD:.1f};", "    end", ""]

    # Report
    for index, (_, name, width) in enumerate(control_outputs):
        lines += [
            f"    if (unknown_samples[{index}] != 0) begin",
            "      failures = failures + 1;",
            f"      $display(\"X    {name} [{width}] unknown from cycle %0d in %0d cycles, %0d bits at the end\",",
            f"               first_unknown[{index}], unknown_samples[{index}], unknown_bits({name}, {width}));",
            "    end",
        ]
    for _, name, width in data_outputs:
        lines.append(f"    $display(\"data {name} [{width}] %0d bits unknown at the end\", unknown_bits({name}, {width}));")

    control_bits = sum(p[2] for p in control_outputs)
    summary = f"{top}: {len(control_outputs)} control ports, {control_bits} bits, {run_cycles} cycles after reset"
    lines += [
        "    if (failures == 0) $display(\"PASS gatex " + summary + "\");",
        "    else $display(\"FAIL gatex " + summary + ", %0d ports unknown\", failures);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n", control_outputs, data_outputs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--run-cycles", type=int, default=48)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    text, control_outputs, data_outputs = write_testbench(args.top, ports, args.reset_cycles, args.run_cycles)
    Path(args.out).write_text(text)

    print(f"control: {' '.join(p[1] for p in control_outputs)}")
    print(f"data:    {' '.join(p[1] for p in data_outputs) or '-'}")


if __name__ == "__main__":
    main()
