#!/usr/bin/env python3
"""Merged RTL line and branch coverage and the cover points of the plan."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILE = "dv/checkers/mg_cover_checker.sv"
PLAN_FILE = "doc/verification_plan.rst"
MODEL_DIR = "rtl/ram/asap7/models/"


def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '") or "' " not in line:
                raise ValueError(f"{path}:{number}: unparsed line")
            body, count = line[3:].rsplit("' ", 1)
            points.append((parse_point(body), int(count)))
    return points


def repo_path(name, root):
    """Map a file name as the build saw it onto the repository."""
    name = name.replace("\\", "/")
    for marker in ("/rtl/", "/dv/"):
        if marker in name:
            name = name[name.rindex(marker) + 1:]
            break
    if name.startswith("./"):
        name = name[2:]
    return name if os.path.isfile(os.path.join(root, name)) else None


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


class Rule:
    def __init__(self, origin, file, start, end, reason):
        self.origin = origin
        self.file = file
        self.start = start
        self.end = end
        self.reason = reason
        self.lines = None
        self.used = 0


def read_rules(path, root):
    rules = []
    errors = []
    with open(path, encoding="utf-8") as table:
        for number, raw in enumerate(table, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            origin = f"{path}:{number}"
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                errors.append(f"{origin}: expected 'file | text | reason'")
                continue
            file, text, reason = parts
            start, _, end = (part.strip() for part in text.partition(" ... "))
            rule = Rule(origin, file, start, end or None, reason)
            source = os.path.join(root, file)
            if not os.path.isfile(source):
                errors.append(f"{origin}: no file {file}")
                continue
            with open(source, encoding="utf-8", errors="replace") as handle:
                body = handle.read().splitlines()
            hits = [i + 1 for i, text_line in enumerate(body) if start in text_line]
            if len(hits) != 1:
                errors.append(f"{origin}: '{start}' found {len(hits)} times in {file}")
                continue
            first = last = hits[0]
            if rule.end:
                ends = [i + 1 for i in range(first - 1, len(body)) if rule.end in body[i]]
                if not ends:
                    errors.append(f"{origin}: no '{rule.end}' after '{start}' in {file}")
                    continue
                last = ends[0]
            rule.lines = set(range(first, last + 1))
            rules.append(rule)
    return rules, errors


def plan_points(root):
    """Cover point names of the plan's Cover points section.

    A name may be shortened after the first of a group, as in
    "c_insert_time, _day, _gtd".
    """
    with open(os.path.join(root, PLAN_FILE), encoding="utf-8") as plan:
        text = plan.read()
    match = re.search(r"^Cover points\n-+\n(.*?)^\S[^\n]*\n-+\n", text, re.MULTILINE | re.DOTALL)
    if not match:
        raise ValueError(f"no Cover points section in {PLAN_FILE}")
    names = set()
    for group in re.finditer(r"\b(c_\w+)((?:,\s*_\w+)+)?", match.group(1)):
        first = group.group(1)
        names.add(first)
        for suffix in re.findall(r"_\w+", group.group(2) or ""):
            names.add(first[:first.rindex("_")] + suffix)
    if not names:
        raise ValueError(f"no cover points in the Cover points section of {PLAN_FILE}")
    return names


def checker_points(root):
    """Labels of the cover checker, and those built only under a generate condition."""
    labels = set()
    conditional = set()
    depth = 0
    with open(os.path.join(root, COVER_FILE), encoding="utf-8") as checker:
        for line in checker:
            code = line.split("//", 1)[0]
            if re.match(r"\s*generate\b", code):
                depth += 1
            elif re.match(r"\s*endgenerate\b", code):
                depth -= 1
            label = re.match(r"\s*(c_\w+)\s*:\s*cover\b", code)
            if label:
                labels.add(label.group(1))
                if depth:
                    conditional.add(label.group(1))
    return labels, conditional


def rtl_modules(root):
    """Module names of the RTL, each with whether its source holds an always block."""
    modules = {}
    for path in glob.glob(os.path.join(root, "rtl/**/*.v"), recursive=True):
        if os.path.relpath(path, root).startswith(MODEL_DIR):
            continue
        with open(path, encoding="utf-8", errors="replace") as source:
            text = source.read()
        for name in re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE):
            modules[name] = modules.get(name, False) or bool(re.search(r"\balways\b", text))
    return modules


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def run_tool(command, cwd=None):
    try:
        return subprocess.run(command, capture_output=True, text=True, cwd=cwd)
    except OSError as error:
        return subprocess.CompletedProcess(command, 1, "", str(error))


def point_key(fields, root, modules):
    """Key of an RTL line or branch point or a plan cover point, else None."""
    kind = fields.get("t", "")
    name = repo_path(fields.get("f", ""), root)
    if name is None:
        return None
    if kind == "user" and name == COVER_FILE:
        return ("cover", fields.get("o", "?"))
    if kind not in ("line", "branch") or not name.startswith("rtl/") or name.startswith(MODEL_DIR):
        return None
    # Verilator names a module built with other parameters after them
    # (mg_audit__N4_L2..., mg_errlog__W56, mg_fe_results__pi14), and no RTL
    # module name holds a double underscore.
    module = fields.get("page", "/").split("/", 1)[1].split("__", 1)[0]
    if module not in modules:
        return None
    return (module, name, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))


def run_name(path):
    """Bench folder and program, test and seed, from a dump file name."""
    base = os.path.basename(path)
    match = re.match(r"cov-(.+)-\d+-\d+\.dat$", base)
    folder = os.path.basename(os.path.dirname(path))
    return f"{folder}/{match.group(1) if match else base}"


def write_runs(files, root, modules, path):
    """Points each run hits and the points that no other run hits."""
    hits = collections.defaultdict(set)
    for file in files:
        run = run_name(file)
        for fields, count in read_points(file):
            if count:
                key = point_key(fields, root, modules)
                if key is not None:
                    hits[run].add(key)
    owners = collections.Counter(key for keys in hits.values() for key in keys)
    with open(path, "w", encoding="utf-8") as out:
        out.write(f"{'run':<48} {'hit':>6} {'only':>6}\n")
        rows = [(run, len(keys), sum(1 for key in keys if owners[key] == 1)) for run, keys in hits.items()]
        for run, hit, only in sorted(rows, key=lambda row: (-row[2], row[0])):
            out.write(f"{run:<48} {hit:>6} {only:>6}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("data", nargs="+", help="one folder of .dat files per bench")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    failures = []

    # Every bench must have left data behind
    files = []
    for folder in args.data:
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if not found:
            failures.append(f"no coverage data in {folder}")
        files += found
    expected = {"tests"} | {os.path.basename(os.path.dirname(m))
                            for m in glob.glob(os.path.join(root, "dv/unit/*/Makefile"))}
    present = {os.path.basename(os.path.normpath(f)).removeprefix("unit-") for f in args.data}
    for bench in sorted(expected - present):
        failures.append(f"no coverage data folder for {bench}")
    if not files:
        print("FAIL coverage: no coverage data")
        return 1

    # Merge with verilator_coverage, then read the merged file
    merged = os.path.join(args.build, "merged.dat")
    run = run_tool(["verilator_coverage", "--write", merged] + files)
    if run.returncode != 0:
        print(run.stdout + run.stderr)
        print("FAIL coverage: verilator_coverage merge")
        return 1
    try:
        points = read_points(merged)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1

    rules, errors = read_rules(args.exclusions, root)
    failures += errors

    # Fold instances, parameter sets and path spellings together
    modules = rtl_modules(root)
    code = collections.Counter()
    meta = {}
    covers = collections.Counter()
    cover_lines = {}
    for fields, count in points:
        key = point_key(fields, root, modules)
        if key is None:
            continue
        if key[0] == "cover":
            covers[key[1]] += count
            cover_lines[key[1]] = int(fields.get("l", 0))
            continue
        code[key] += count
        meta[key] = fields.get("S", fields.get("l", ""))

    excluded = set()
    for key in code:
        module, name, line, _, _, _ = key
        for rule in rules:
            if rule.file == name and line in rule.lines:
                rule.used += 1
                excluded.add(key)
                break

    # Cover points that no stimulus can reach are excluded the same way
    cover_reasons = {}
    for point, line in cover_lines.items():
        for rule in rules:
            if rule.file == COVER_FILE and line in rule.lines:
                rule.used += 1
                cover_reasons[point] = rule.reason
                break
    for rule in rules:
        if not rule.used:
            failures.append(f"{rule.origin}: exclusion matches no coverage point")

    # Filtered data for the annotated sources
    kept = os.path.join(args.build, "rtl.dat")
    with open(kept, "w", encoding="utf-8") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in sorted(code.items()):
            if key in excluded:
                continue
            module, name, line, column, kind, comment = key
            fields = [("f", name), ("l", str(line)), ("n", column), ("t", kind),
                      ("page", f"v_{kind}/{module}"), ("o", comment), ("S", meta[key]),
                      ("h", f"TOP.{module}")]
            body = "".join(f"\x01{k}\x02{v}" for k, v in fields)
            out.write(f"C '{body}' {count}\n")
    annotated = os.path.join(args.build, "annotated")
    run = run_tool(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", kept], root)
    if run.returncode != 0:
        failures.append("verilator_coverage annotate: " + (run.stderr.strip() or "failed"))

    # Figures per module and in total. A source line counts once and is hit
    # when any point that covers it is hit. Branches count point by point.
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    lines = {}
    missed = []
    for key, count in code.items():
        if key in excluded:
            continue
        module, name, line, _, kind, comment = key
        for covered in line_set(meta[key]) or {line}:
            spot = (module, name, covered)
            lines[spot] = lines.get(spot, False) or count > 0
        if kind == "branch":
            table[module][3] += 1
            if count:
                table[module][2] += 1
        if not count:
            missed.append((module, name, line, kind, comment))
    for (module, _, _), hit in lines.items():
        table[module][1] += 1
        if hit:
            table[module][0] += 1

    totals = [sum(entry[i] for entry in table.values()) for i in range(4)]
    print(f"{'unit':<24} {'lines':>16} {'branches':>16}")
    for module in sorted(table):
        lh, lt, bh, bt = table[module]
        print(f"{module:<24} {lh:>6}/{lt:<5} {percent(lh, lt):5.1f}% {bh:>6}/{bt:<5} {percent(bh, bt):5.1f}%")
    # A module of assignments and instances alone has no points, and any
    # other module without points was never built into a bench.
    measured = {key[0] for key in code}
    for module in sorted(measured - set(table)):
        print(f"{module:<24} {'all excluded':>16} {'all excluded':>16}")
    for module in sorted(set(modules) - measured):
        if modules[module]:
            failures.append(f"no line or branch points of {module}")
        else:
            print(f"{module:<24} {'no points':>16} {'no points':>16}")
    lh, lt, bh, bt = totals
    print(f"{'total':<24} {lh:>6}/{lt:<5} {percent(lh, lt):5.1f}% {bh:>6}/{bt:<5} {percent(bh, bt):5.1f}%")
    print(f"excluded: {len(excluded)} line and branch points and {len(cover_reasons)} cover points by {len(rules)} rules")

    with open(os.path.join(args.build, "missed.txt"), "w", encoding="utf-8") as out:
        for module, name, line, kind, comment in sorted(missed):
            out.write(f"{name}:{line}: {kind} {comment} ({module})\n")
    worst = collections.Counter(m[0] for m in missed).most_common(8)
    if worst:
        print("most missed: " + ", ".join(f"{module} {count}" for module, count in worst))
    print(f"missed points in {os.path.join(args.build, 'missed.txt')}, "
          f"annotated sources in {annotated}")

    if not lt or not bt:
        failures.append("no line or branch points in the RTL")
    else:
        if percent(lh, lt) < LINE_TARGET:
            failures.append(f"line coverage {percent(lh, lt):.1f}% below {LINE_TARGET:.0f}%")
        if percent(bh, bt) < BRANCH_TARGET:
            failures.append(f"branch coverage {percent(bh, bt):.1f}% below {BRANCH_TARGET:.0f}%")

    # Cover points of the plan. Every one needs a cover property, and every
    # property must have reached the data unless a generate condition leaves
    # it out of this build.
    if not covers:
        failures.append(f"no cover points from {COVER_FILE}")
    try:
        planned = plan_points(root)
        labels, conditional = checker_points(root)
    except (OSError, ValueError) as error:
        failures.append(f"cover points of the plan: {error}")
        planned, labels, conditional = set(), set(), set()
    for name in sorted(planned - labels):
        failures.append(f"cover point {name} of the plan has no cover property in {COVER_FILE}")
    for name in sorted(labels - planned):
        failures.append(f"cover property {name} is not a point of the plan")
    for name in sorted(labels - set(covers)):
        if name in conditional:
            print(f"cover {name:<28} {'not built':<9} left out of this build by its generate condition")
        else:
            failures.append(f"cover point {name} is missing from the coverage data")
    hit = sum(1 for name, count in covers.items() if count and name not in cover_reasons)
    counted = len(covers) - len(cover_reasons)
    for name in sorted(covers):
        if name in cover_reasons:
            print(f"cover {name:<28} {'excluded':<9} {covers[name]:<8} {cover_reasons[name]}")
            if covers[name]:
                failures.append(f"excluded cover point {name} was hit")
        else:
            print(f"cover {name:<28} {'hit' if covers[name] else 'MISSED':<9} {covers[name]}")
    print(f"cover points: {hit} of {counted} hit, {len(cover_reasons)} excluded")
    if hit != counted:
        failures.append(f"{counted - hit} cover points missed")

    runs = os.path.join(args.build, "runs.txt")
    try:
        write_runs(files, root, modules, runs)
        print(f"points hit by each run in {runs}")
    except (OSError, ValueError) as error:
        failures.append(f"per-run figures: {error}")

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if not failures:
        print("coverage report: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
