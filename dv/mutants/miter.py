#!/usr/bin/env python3
# Writes the miter of a reset-value mutant from the module with every register exposed
import argparse
import json
import re

parser = argparse.ArgumentParser()
parser.add_argument("ports", help="write_json of the module as it is")
parser.add_argument("json", help="write_json of the module after flatten, memory_map and expose -dff")
parser.add_argument("module")
parser.add_argument("register", help="the register whose reset value the mutant changes")
parser.add_argument("output")
parser.add_argument("--assume", action="append", default=[], help="a statement added to the assumptions")
parser.add_argument("--register-when", default="rst_n && !after_reset",
                    help="the condition under which the two copies of the register must agree")
parser.add_argument("--when", action="append", default=[], help="PORT=CONDITION, compare PORT only then")
args = parser.parse_args()

original = json.load(open(args.ports))["modules"][args.module]["ports"]
ports = json.load(open(args.json))["modules"][args.module]["ports"]
inputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "input"]
outputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "output"]
when = dict(item.split("=", 1) for item in args.when)


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else "\\" + name + " "


def local(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def width(bits):
    return "" if bits == 1 else "[%d:0] " % (bits - 1)


options = " ".join("--when '%s'" % item for item in args.when)
if args.register_when != parser.get_default("register_when"):
    options += " --register-when '%s'" % args.register_when
lines = ["// Written by dv/mutants/miter.py for %s %s" % (args.register, options), ""]
lines += ["module %s_miter (" % args.module]
lines.append(",\n".join("    input %s%s" % (width(w), n) for n, w in inputs))
lines += [");", ""]
for side in ("gold", "gate"):
    for n, w in outputs:
        lines.append("  wire %s%s_%s;" % (width(w), side, local(n)))
    lines.append("")
for side in ("gold", "gate"):
    lines.append("  %s_%s %s (" % (args.module, side, side))
    connections = ["      .%s(%s)" % (n, n) for n, w in inputs]
    connections += ["      .%s(%s_%s)" % (escaped(n), side, local(n)) for n, w in outputs]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

# Reset in the first cycle, then free. The mutated register may differ in
# reset and in the first cycle after it, every other register never.
lines += [
    "  reg init = 1'b1;",
    "  reg after_reset = 1'b1;",
    "  always @(posedge clk) begin",
    "    init <= 1'b0;",
    "    after_reset <= !rst_n;",
    "  end",
    "",
    "  always @* begin",
    "    if (init) assume (!rst_n);",
]
for statement in args.assume:
    lines.append("    " + statement)
lines.append("")
lines.append("    // registers without a reset power up the same in both copies")
lines.append("    if (init) begin")
for n, w in outputs:
    if n != args.register and n not in original:
        lines.append("      assume (gold_%s == gate_%s);" % (local(n), local(n)))
lines += ["    end", "", "    if (!init) begin"]
found = False
for n, w in outputs:
    check = "gold_%s == gate_%s" % (local(n), local(n))
    if n == args.register:
        found = True
        lines.append("      if (%s) assert (%s);" % (args.register_when, check))
    elif n in when:
        lines.append("      if (%s) assert (%s);" % (when.pop(n), check))
    else:
        lines.append("      assert (%s);" % check)
lines += ["    end", "  end", "", "endmodule"]
if not found or when:
    raise SystemExit("miter.py: no register %s or no port %s" % (args.register, ", ".join(when)))
open(args.output, "w").write("\n".join(lines) + "\n")
