#!/usr/bin/env python3
"""Unit ports of mg_sweeper that meet a flop straight on the other side."""

import argparse
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Every flop's Q is a straight source, whatever its enable or reset. Only a
# flop without enable and without synchronous reset captures straight, because
# the platform has neither, so both become logic in front of D.
SOURCE_FLOPS = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce",
    "$aldff", "$aldffe", "$dffsr", "$dffsre",
}
CAPTURE_FLOPS = {"$dff", "$adff"}
MACRO_OUTPUT = "rdata_out"
MACRO_PREFIX = "fakeregfile_"

LIST_NAMES = {"inputs": "flop_inputs", "outputs": "flop_outputs"}
LIST_PATTERN = re.compile(r"^set (flop_inputs|flop_outputs)\((\w+)\) \{([^}]*)\}", re.M)
LIST_WRITE = re.compile(r"^\s*(set|lappend|append|unset|array)\s.*\bflop_(inputs|outputs)\b", re.M)
LINE_WIDTH = 80


def read_list(path):
    with open(os.path.join(ROOT, path)) as handle:
        return [line.strip() for line in handle if line.strip()]


def run_yosys(yosys, build):
    os.makedirs(build, exist_ok=True)
    netlist = os.path.join(build, "netlist.json")
    rtl = " ".join(os.path.join(ROOT, path) for path in read_list("rtl/mg_syn.f"))
    macros = " ".join(os.path.join(ROOT, path) for path in read_list("rtl/ram/asap7/models.f"))
    script = os.path.join(build, "netlist.ys")

    # The units keep their boundaries and everything below them is flattened.
    # Memories are left unmapped, so a write port or an asynchronous read
    # counts as logic, as it will once the flow has mapped it.
    with open(script, "w") as handle:
        handle.write(f"read_verilog -sv -I{ROOT}/rtl/include {rtl}\n")
        handle.write(f"read_verilog -lib {macros}\n")
        handle.write("hierarchy -check -top mg_sweeper\n")
        handle.write("proc\n")
        handle.write("setattr -set keep_hierarchy 1 mg_sweeper/c:*\n")
        handle.write("flatten\n")
        handle.write("opt\n")
        handle.write(f"write_json {netlist}\n")

    log = os.path.join(build, "yosys.log")
    status = subprocess.run(
        [yosys, "-q", "-l", log, "-s", script],
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
    )
    if status.returncode != 0:
        sys.exit(f"unit_ports: yosys failed, see {log}")
    with open(netlist) as handle:
        return json.load(handle)


def is_constant(bit):
    return isinstance(bit, str)


def module_of(cell_type):
    match = re.search(r"(?:^|\\)(mg_\w+)$", cell_type)
    return match.group(1) if match else cell_type


def outputs_of(cell):
    directions = cell.get("port_directions")
    if directions is None:
        sys.exit(f"unit_ports: no port directions for a cell of type {cell['type']}")
    return {port for port, direction in directions.items() if direction != "input"}


def unit_bits(module):
    """Per port bit: whether a unit output is driven straight and whether a
    unit input is captured straight (None when the bit has no load)."""
    drivers = {}
    loads = {}
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if is_constant(bit):
                continue
            if port["direction"] == "input":
                drivers[bit] = ("port", name)
            else:
                loads.setdefault(bit, []).append(("port", name))

    for cell in module["cells"].values():
        outputs = outputs_of(cell)
        for port, bits in cell["connections"].items():
            for bit in bits:
                if is_constant(bit):
                    continue
                if port in outputs:
                    drivers[bit] = (cell["type"], port)
                else:
                    loads.setdefault(bit, []).append((cell["type"], port))

    def straight_source(bit):
        if is_constant(bit):
            return True
        kind, port = drivers.get(bit, (None, None))
        if kind in SOURCE_FLOPS:
            return port == "Q"
        return kind is not None and kind.startswith(MACRO_PREFIX) and port == MACRO_OUTPUT

    def straight_capture(bit):
        if is_constant(bit) or bit not in loads:
            return None
        return all(kind in CAPTURE_FLOPS and port == "D" for kind, port in loads[bit])

    driven = {}
    captured = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            captured[name] = [straight_capture(bit) for bit in port["bits"]]
        else:
            driven[name] = [straight_source(bit) for bit in port["bits"]]
    return driven, captured


def flop_ports(design, units):
    modules = design["modules"]
    top = modules["mg_sweeper"]

    instances = top["cells"]
    for unit in units:
        cell = instances.get(f"u_{unit}")
        if cell is None or module_of(cell["type"]) != f"mg_{unit}":
            sys.exit(f"unit_ports: mg_sweeper has no instance u_{unit} of mg_{unit}")

    unit_of = {f"u_{unit}": unit for unit in units}
    driven = {}
    captured = {}
    for unit in units:
        driven[unit], captured[unit] = unit_bits(modules[instances[f"u_{unit}"]["type"]])

    # Nets of mg_sweeper, which has no logic of its own besides the reset
    # synchronizer, so a driver or load other than a unit port is never straight.
    sources = {}
    sinks = {}
    for name in top["ports"]:
        port = top["ports"][name]
        for bit in port["bits"]:
            if port["direction"] == "input":
                sources[bit] = None
            else:
                sinks.setdefault(bit, []).append(None)
    for name, cell in instances.items():
        outputs = outputs_of(cell)
        unit = unit_of.get(name)
        for port, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if is_constant(bit):
                    continue
                if port in outputs:
                    sources[bit] = (unit, port, index) if unit else None
                else:
                    sinks.setdefault(bit, []).append((unit, port, index) if unit else None)

    result = {}
    for unit in units:
        connections = instances[f"u_{unit}"]["connections"]
        inputs = []
        outputs = []

        # A bit without a load on the far side has no path in the block and is
        # left out, but a port needs at least one bit that does.
        for port, bits in connections.items():
            if port in captured[unit]:
                timed = [
                    bit for bit, load in zip(bits, captured[unit][port])
                    if load is not None and not is_constant(bit)
                ]
                if timed and all(input_straight(bit, unit, sources, driven) for bit in timed):
                    inputs.append(port)
            else:
                verdicts = [output_captured(bit, unit, sinks, captured) for bit in bits]
                timed = [verdict for verdict in verdicts if verdict is not None]
                if timed and all(timed):
                    outputs.append(port)

        result[unit] = {"inputs": sorted(inputs), "outputs": sorted(outputs)}
    return result


def input_straight(bit, unit, sources, driven):
    source = sources.get(bit)
    if source is None or source[0] == unit:
        return False
    other, port, index = source
    return driven[other][port][index]


def output_captured(bit, unit, sinks, captured):
    if is_constant(bit) or bit not in sinks:
        return None
    verdicts = []
    for sink in sinks[bit]:
        if sink is None or sink[0] == unit:
            return False
        other, port, index = sink
        verdicts.append(captured[other][port][index])
    timed = [verdict for verdict in verdicts if verdict is not None]
    return all(timed) if timed else None


def format_lists(result, units):
    lines = []
    for unit in units:
        for direction in ("inputs", "outputs"):
            head = f"set {LIST_NAMES[direction]}({unit}) {{"
            ports = result[unit][direction]
            if not ports:
                lines.append(head + "}")
                continue
            lines.append(head)
            line = " "
            for port in ports:
                if len(line) + 1 + len(port) > LINE_WIDTH:
                    lines.append(line)
                    line = " "
                line += " " + port
            lines.append(line)
            lines.append("}")
    return "\n".join(lines) + "\n"


def read_sdc(path):
    with open(path) as handle:
        text = handle.read()
    # A list written in any other form would be applied by the SDC but missed
    # here, so it stops the check.
    found = LIST_PATTERN.findall(text)
    if len(LIST_WRITE.findall(text)) != len(found):
        sys.exit(f"unit_ports: {path} sets a flop list in a form this check cannot read")
    lists = {}
    for name, unit, body in found:
        direction = "inputs" if name == "flop_inputs" else "outputs"
        if direction in lists.get(unit, {}):
            sys.exit(f"unit_ports: {path} sets {name}({unit}) twice")
        lists.setdefault(unit, {})[direction] = sorted(body.split())
    return lists


def check(result, sdc, units):
    lists = read_sdc(sdc)
    problems = []
    for unit in sorted(set(lists) - set(units)):
        problems.append(f"{unit} is not a unit")
    for unit in units:
        for direction in ("inputs", "outputs"):
            name = f"{LIST_NAMES[direction]}({unit})"
            if direction not in lists.get(unit, {}):
                problems.append(f"{name} is missing")
                continue
            listed = set(lists[unit][direction])
            found = set(result[unit][direction])
            for port in sorted(listed - found):
                problems.append(f"{name} has {port}, which does not meet a flop straight")
            for port in sorted(found - listed):
                problems.append(f"{name} lacks {port}, which meets a flop straight")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder for the netlist and its log")
    parser.add_argument("--units", required=True, help="layout units, as in syn/config.mk")
    parser.add_argument("--check", metavar="SDC", help="compare the lists of this SDC")
    parser.add_argument("--yosys", default=os.environ.get("YOSYS", "yosys"))
    args = parser.parse_args()

    units = args.units.split()
    if not units:
        sys.exit("unit_ports: no units given")
    result = flop_ports(run_yosys(args.yosys, args.build), units)

    if args.check is None:
        sys.stdout.write(format_lists(result, units))
        return
    problems = check(result, args.check, units)
    for problem in problems:
        print(f"unit_ports: {problem}")
    if problems:
        sys.exit(f"unit_ports: FAIL {args.check} disagrees with the RTL in {len(problems)} places")
    print(f"unit_ports: the flop ports of {args.check} match the RTL")


if __name__ == "__main__":
    main()
