#!/usr/bin/env python3
# =============================================================================
# rtl_check.py : bench comparing a netlist with its netlist_rtl.py copy
# =============================================================================

import argparse
import sys
from pathlib import Path

# The port reader comes from the script next to this one, and no byte code is
# left in the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import gate_tb  # noqa: E402

CLOCK = "clk"
RESET = "rst_n"
RESET_CYCLES = 4
SEED = "64'h0123456789abcdef"


# The port list is read as the reset check from X reads it, and only inputs
# and outputs take part
def read_ports(netlist, top):
    ports = [(direction, width, name) for direction, name, width in gate_tb.read_ports(netlist, top)
             if direction in ("input", "output")]
    if not ports:
        sys.exit(f"rtl_check: no ports of {top} in {netlist}")
    return ports


# Both copies take the same inputs from one xorshift generator, updated at
# the falling edge after the outputs have been compared
def write_bench(top, prefix, ports, cycles):
    names = [name for _, _, name in ports]
    if CLOCK not in names or RESET not in names:
        sys.exit(f"rtl_check: {top} needs the ports {CLOCK} and {RESET}")
    lines = ["module tb_rtl;", "", f"  logic {CLOCK} = 1'b0;", f"  logic {RESET} = 1'b0;",
             f"  logic [63:0] state = {SEED};", "  int cycle = 0;", "  int errors = 0;", "",
             "  function logic [31:0] draw();", "    state = state ^ (state << 13);",
             "    state = state ^ (state >> 7);", "    state = state ^ (state << 17);",
             "    return state[31:0] ^ state[63:32];", "  endfunction", ""]
    drives = []
    checks = []
    for direction, width, name in ports:
        if name in (CLOCK, RESET):
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            lines.append(f"  logic {vector}{name};")
            words = ", ".join(["draw()"] * ((width + 31) // 32))
            drives.append(f"    {name} <= {width}'({{{words}}});")
        else:
            lines += [f"  logic {vector}{name}_netlist;", f"  logic {vector}{name}_rtl;"]
            checks += [
                f"      if ({name}_netlist !== {name}_rtl) begin",
                "        errors++;",
                f"        if (errors <= 20) $display(\"MISMATCH {name} cycle %0d netlist %h rtl %h\",",
                f"                                   cycle, {name}_netlist, {name}_rtl);",
                "      end",
            ]

    for module, suffix in ((top, "netlist"), (prefix + top, "rtl")):
        pins = []
        for direction, _, name in ports:
            net = name if direction == "input" else f"{name}_{suffix}"
            pins.append(f"      .{name}({net})")
        lines += ["", f"  {module} u_{suffix} (", ",\n".join(pins), "  );"]

    lines += [
        "",
        "  always #5 clk = ~clk;",
        "",
        "  always @(negedge clk) begin",
        f"    if (cycle >= {RESET_CYCLES}) begin",
    ] + checks + [
        "    end",
        f"    {RESET} <= cycle >= {RESET_CYCLES - 1};",
    ] + drives + [
        "    cycle++;",
        f"    if (cycle == {cycles}) begin",
        f"      if (errors == 0) $display(\"PASS gatertl {top} %0d cycles\", cycle);",
        f"      else $display(\"FAIL gatertl {top} %0d mismatches\", errors);",
        "      $finish;",
        "    end",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--prefix", required=True, help="module prefix of the netlist_rtl.py copy")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cycles", type=int, default=3000)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    Path(args.out).write_text(write_bench(args.top, args.prefix, ports, args.cycles))
    print(f"rtl_check: {len(ports)} ports of {args.top}")


if __name__ == "__main__":
    main()
