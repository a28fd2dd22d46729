#!/usr/bin/env python3
# Top of a reset-value proof, with the module behind a power-on reset of its own

import argparse
import json
import re

parser = argparse.ArgumentParser()
parser.add_argument("ports", help="write_json of the module")
parser.add_argument("module")
parser.add_argument("output")
parser.add_argument("--hold", action="append", default=[],
                    help="an input held low in reset and in the cycle after it")
parser.add_argument("--when", action="append", default=[],
                    help="OUTPUT=CONDITION, show OUTPUT only while CONDITION holds, else 0")
args = parser.parse_args()

ports = json.load(open(args.ports))["modules"][args.module]["ports"]
inputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "input"]
outputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "output"]
names = set(n for n, w in inputs + outputs)
when = dict(item.split("=", 1) for item in args.when)
unknown = [n for n in args.hold + list(when) if n not in names]
if unknown or "clk" not in names or "rst_n" not in names:
    raise SystemExit("reset_top.py: %s has no port %s" % (args.module, ", ".join(unknown or ["clk or rst_n"])))


def width(bits):
    return "" if bits == 1 else "[%d:0] " % (bits - 1)


def unit_side(condition):
    return re.sub(r"\b[A-Za-z_][A-Za-z0-9_]*\b",
                  lambda m: "unit_" + m.group(0) if m.group(0) in names else m.group(0), condition)


lines = ["// Written by dv/mutants/reset_top.py for %s" % args.module, ""]
lines.append("module %s_reset (" % args.module)
lines.append(",\n".join(["    input %s%s" % (width(w), n) for n, w in inputs] +
                        ["    output %s%s" % (width(w), n) for n, w in outputs]))
lines += [");", ""]

# The reset is made here rather than assumed, because eqy drops assumptions
# when it cuts the design into partitions. reset_first has an initial value,
# so eqy leaves it alone in both copies.
lines += [
    "  reg reset_first = 1'b1;",
    "  reg reset_after = 1'b1;",
    "  wire reset_n = rst_n & ~reset_first;",
    "",
    "  always @(posedge clk) begin",
    "    reset_first <= 1'b0;",
    "    reset_after <= ~reset_n;",
    "  end",
    "",
    "  wire reset_free = reset_n & ~reset_after;",
    "",
]

for n, w in inputs:
    if n in args.hold:
        lines.append("  wire %sunit_%s = %s & {%d{reset_free}};" % (width(w), n, n, w))
for n, w in outputs:
    lines.append("  wire %sunit_%s;" % (width(w), n))
lines.append("")

connections = []
for n, w in inputs:
    if n == "rst_n":
        connections.append("      .rst_n(reset_n)")
    elif n in args.hold:
        connections.append("      .%s(unit_%s)" % (n, n))
    else:
        connections.append("      .%s(%s)" % (n, n))
connections += ["      .%s(unit_%s)" % (n, n) for n, w in outputs]
lines.append("  %s unit (" % args.module)
lines.append(",\n".join(connections))
lines += ["  );", ""]

for n, w in outputs:
    if n in when:
        lines.append("  assign %s = (%s) ? unit_%s : %d'd0;" % (n, unit_side(when[n]), n, w))
    else:
        lines.append("  assign %s = unit_%s;" % (n, n))
lines += ["", "endmodule"]
open(args.output, "w").write("\n".join(lines) + "\n")
