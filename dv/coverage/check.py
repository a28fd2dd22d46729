#!/usr/bin/env python3
"""Coverage targets, read from the lcov summary and the cover checker's lcov data."""

import argparse
import glob
import os
import re
import sys

TARGET = 90.0
PLAN = "doc/verification_plan.rst"
CHECKER = "dv/checkers/mg_cover_checker.sv"
VLT = "dv/coverage/coverage.vlt"

# Verilator keeps the counter of a cover property whatever coverage_off says,
# so these points are held here. Each must stay unhit, because a hit means the
# design let through an operation it should not.
UNREACHABLE = {
    "c_fault_in_clear": "no operation that reads a stored word issues during the clear pass",
    "c_fault_in_settle": "no operation that reads a stored word issues while clearing settles",
    "c_fault_in_ready": "no operation that reads a stored word issues before SNAP_BEGIN",
}


def read(root, name):
    with open(os.path.join(root, name), encoding="utf-8") as source:
        return source.read()


def summary_figures(path, failures):
    figures = {}
    with open(path, encoding="utf-8") as summary:
        for line in summary:
            match = re.match(r"\s*(lines|branches)\.*: ([\d.]+)% \((\d+) of (\d+) \w+\)$", line)
            if match:
                figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in ("lines", "branches"):
        if kind not in figures or not figures[kind][1]:
            failures.append(f"no {kind} figure in {path}")
            continue
        hit, total = figures[kind]
        percent = 100.0 * hit / total
        print(f"coverage: {kind} {percent:.1f} % ({hit} of {total})")
        if percent < TARGET:
            failures.append(f"{kind} {percent:.1f} % is below {TARGET:.0f} %")


def line_counts(path, failures):
    """DA counts of every source file of an lcov tracefile."""
    counts = {}
    source = None
    with open(path, encoding="utf-8") as info:
        for number, line in enumerate(info, 1):
            line = line.rstrip("\n")
            if line.startswith("SF:"):
                source = counts.setdefault(line[3:], {})
            elif line.startswith("DA:") and source is not None:
                fields = line[3:].split(",")
                source[int(fields[0])] = source.get(int(fields[0]), 0) + int(fields[1])
            elif not re.match(r"(TN|FNF|FNH|BRDA|BRF|BRH|LF|LH):|end_of_record$", line):
                failures.append(f"{path}:{number}: unparsed line: {line}")
    return counts


def plan_points(root):
    """Point names of the plan's Cover points section, with "c_x_a, _b" read as c_x_a and c_x_b."""
    match = re.search(r"^Cover points\n-+\n(.*?)^\S[^\n]*\n-+\n", read(root, PLAN), re.MULTILINE | re.DOTALL)
    names = set()
    for group in re.finditer(r"\b(c_\w+)((?:,\s*_\w+)+)?", match.group(1) if match else ""):
        first = group.group(1)
        names.add(first)
        for suffix in re.findall(r"_\w+", group.group(2) or ""):
            names.add(first[: first.rindex("_")] + suffix)
    return names


def checker_points(root):
    """Line of each cover property, and whether a generate condition may leave it out."""
    points = {}
    depth = 0
    for number, line in enumerate(read(root, CHECKER).splitlines(), 1):
        code = line.split("//", 1)[0]
        depth += bool(re.match(r"\s*generate\b", code)) - bool(re.match(r"\s*endgenerate\b", code))
        label = re.match(r"\s*(c_\w+)\s*:\s*cover\b", code)
        if label:
            points[label.group(1)] = (number, depth > 0)
    return points


def check_vlt(root, failures):
    """A line range of the .vlt must still span a function or a default item."""
    for number, line in enumerate(read(root, VLT).splitlines(), 1):
        if "-lines" not in line.split("//", 1)[0]:
            continue
        rule = re.match(r'\s*coverage_off\s+-file\s+"\*([^"]+)"\s+-lines\s+(\d+)(?:-(\d+))?\s*$', line)
        if not rule:
            failures.append(f"{VLT}:{number}: unparsed line range: {line}")
            continue
        name, first, last = rule.group(1), int(rule.group(2)), int(rule.group(3) or rule.group(2))
        body = read(root, name).splitlines()
        opens = first <= len(body) and re.match(r"\s*(function\b|default\s*:)", body[first - 1])
        closes = last <= len(body) and re.match(r"\s*(endfunction|end)\b", body[last - 1])
        if not (opens and closes):
            failures.append(f"{VLT}:{number}: lines {first}-{last} of {name} no longer hold a function or a default item")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--summary", required=True, help="lcov --summary output of the RTL")
    parser.add_argument("--rtl", required=True, help="lcov tracefile of the RTL")
    parser.add_argument("--cover", required=True, help="lcov tracefile of the cover checker")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    failures = []

    try:
        summary_figures(args.summary, failures)
        check_vlt(root, failures)

        # Every RTL file with an always block must have reached a bench
        measured = line_counts(args.rtl, failures)
        for path in sorted(glob.glob(os.path.join(root, "rtl/**/*.v"), recursive=True)):
            name = os.path.relpath(path, root)
            if not name.startswith("rtl/ram/asap7/models/") and re.search(r"\balways\b", read(root, name)):
                if name not in measured:
                    failures.append(f"no line data for {name}")

        # Cover points of the plan
        counts = line_counts(args.cover, failures).get(CHECKER, {})
        planned = plan_points(root)
        points = checker_points(root)
        if not planned:
            failures.append(f"no cover points in the Cover points section of {PLAN}")
        for name in sorted(planned - set(points)):
            failures.append(f"cover point {name} has no cover property in {CHECKER}")
        for name in sorted(set(points) - planned):
            failures.append(f"cover property {name} is not a point of the plan")
        for name in sorted(set(UNREACHABLE) - set(points)):
            failures.append(f"excluded cover point {name} has no cover property in {CHECKER}")
        hit = 0
        for name, (line, conditional) in sorted(points.items()):
            if line not in counts:
                if conditional:
                    print(f"coverage: {name} not built, left out by its generate condition")
                else:
                    failures.append(f"cover point {name} is missing from the data")
            elif name in UNREACHABLE:
                print(f"coverage: {name} excluded, {UNREACHABLE[name]}")
                if counts[line]:
                    failures.append(f"excluded cover point {name} was hit {counts[line]} times")
            elif counts[line]:
                hit += 1
            else:
                failures.append(f"cover point {name} missed")
        counted = sum(1 for name, (line, _) in points.items() if line in counts and name not in UNREACHABLE)
        print(f"coverage: cover points {hit} of {counted} hit, {len(UNREACHABLE)} excluded")
    except (OSError, ValueError, IndexError) as error:
        failures.append(str(error))

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
