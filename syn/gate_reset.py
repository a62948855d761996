#!/usr/bin/env python3


import argparse
import re
import sys


def ports(netlist, top):
    """Return [(direction, msb, lsb, name)] of module top in a Yosys netlist."""
    text = open(netlist).read()
    match = re.search(r"^module\s+(\\?%s)\s*\(" % re.escape(top), text, re.M)
    if not match:
        sys.exit("gate_reset.py: module %s not in %s" % (top, netlist))
    body = text[match.end():text.index("endmodule", match.end())]
    found = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", body, re.M):
        found.append((direction, int(msb or 0), int(lsb or 0), name))
    return found


def main():
    parser = argparse.ArgumentParser(description="testbench for the gate-level reset check")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--control", required=True, nargs="+",
                        help="control outputs to check")
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--idle-cycles", type=int, default=16)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    port_list = ports(args.netlist, args.top)
    names = {name: (direction, msb, lsb) for direction, msb, lsb, name in port_list}
    for name in ("clk", "rst"):
        if names.get(name, ("",))[0] != "input":
            sys.exit("gate_reset.py: %s has no input %s" % (args.top, name))
    for name in args.control:
        if names.get(name, ("",))[0] != "output":
            sys.exit("gate_reset.py: %s has no output %s" % (args.top, name))

    def decl(kind, msb, lsb, name):
        width = "[%d:%d] " % (msb, lsb) if (msb, lsb) != (0, 0) else ""
        return "  %s %s%s;" % (kind, width, name)

    lines = ["`timescale 1ns/10ps", "module tb;"]
    for direction, msb, lsb, name in port_list:
        lines.append(decl("reg" if direction == "input" else "wire", msb, lsb, name))
    lines.append("  %s dut (%s);" % (args.top, ", ".join(
        ".%s(%s)" % (name, name) for _, _, _, name in port_list)))
    lines += [
        "  integer cycle;",
        "  integer failures;",
        "  initial begin",
        "    failures = 0;",
        "    clk = 1'b0;",
        "    rst = 1'b1;",
    ]
    for direction, _, _, name in port_list:
        if direction == "input" and name not in ("clk", "rst"):
            lines.append("    %s = 0;" % name)
    lines += [
        "    repeat (%d) begin #1 clk = 1'b1; #1 clk = 1'b0; end" % args.reset_cycles,
        "    rst = 1'b0;",
        "    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % args.idle_cycles,
        "      #0.5;",
    ]
    for name in args.control:
        lines += [
            "      if (^%s === 1'bx) begin" % name,
            "        failures = failures + 1;",
            '        $display("cycle %%0d after reset: %s = %%b", cycle, %s);' % (name, name),
            "      end",
        ]
    lines += [
        "      #0.5 clk = 1'b1; #1 clk = 1'b0;",
        "    end",
    ]
    for name in args.control:
        lines.append('    $display("%s after reset: %%b", %s);' % (name, name))
    lines += [
        '    if (failures == 0) $display("PASS: %d control outputs known in each of %d cycles after %d cycles of reset");'
        % (len(args.control), args.idle_cycles, args.reset_cycles),
        '    else $display("FAIL: %0d unknown control output samples", failures);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
