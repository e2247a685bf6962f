#!/usr/bin/env python3
# Synthesis summary

import argparse
import json
import os
import re
import sys

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ns "
    r"is (?:met with ([\d.]+) ns to spare|missed by ([\d.]+) ns)(?:, at (?:\S+))?, by an estimate of the layout"
)
FLOW_046 = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[;,]")
WHOLE_TIMING = "by a timing of the whole"
WORST_SLACK = re.compile(r"^worst slack (-?[\d.]+)\s*$", re.MULTILINE)
RESULT_LINE = re.compile(r"^(cells|registers|area) ([\d.]+)\s*$", re.MULTILINE)
STARTPOINT = re.compile(r"^Startpoint (\S+),", re.MULTILINE)
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)", re.MULTILINE)
MAPPED_SUFFIX = re.compile(r"\$_\w+?_(?=/|$)")
ESTIMATE_MODULE = re.compile(r"^Module (\S+): period")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[\d.]+)\s*$")

LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", re.MULTILINE)
LIB_AREA = re.compile(r"^\s*area\s*:\s*([\d.]+)", re.MULTILINE)
LIB_SEQUENTIAL = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank)\s*\(", re.MULTILINE)
LIB_MEMORY = re.compile(r"^\s*memory\s*\(", re.MULTILINE)

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
DECLARATION_WORDS = {"input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1"}
VARIANT_SUFFIX = re.compile(r"(__[0-9a-f]{6,}|\$\w+)$")


class SummaryError(Exception):
    pass


def read(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read()
    except OSError as error:
        raise SummaryError(f"cannot read {path}: {error.strerror}") from error


def one(pattern, text, what):
    found = pattern.findall(text)
    if len(found) != 1:
        raise SummaryError(f"expected one {what}, found {len(found)}")
    return found[0]


def plain_name(name):
    return MAPPED_SUFFIX.sub("", name.lstrip("\\"))


# Liberty cells: area, and whether each holds state or is a macro
def read_libraries(paths):
    cells = {}
    for path in paths:
        text = read(path)
        starts = [(match.start(), match.group(1)) for match in LIB_CELL.finditer(text)]
        if not starts:
            raise SummaryError(f"no cell in {path}")
        for index, (start, name) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            body = text[start:end]
            area = LIB_AREA.search(body)
            if area is None:
                raise SummaryError(f"cell {name} in {path} has no area")
            cells.setdefault(
                name,
                {
                    "area": float(area.group(1)),
                    "register": bool(LIB_SEQUENTIAL.search(body)),
                    "macro": bool(LIB_MEMORY.search(body)),
                },
            )
    return cells


# Netlist grouped by module: leaf cells and child instances of each module
def read_netlist(path, cells):
    modules = {}
    current = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if current is None:
                match = MODULE.match(line)
                if match:
                    current = match.group(1)
                    modules[current] = {"cells": 0, "registers": 0, "macros": 0, "area": 0.0,
                                        "children": []}
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) in DECLARATION_WORDS:
                continue
            kind, name = match.group(1), plain_name(match.group(2))
            entry = modules[current]
            if kind in cells:
                cell = cells[kind]
                entry["cells"] += 1
                entry["area"] += cell["area"]
                entry["registers"] += cell["register"]
                entry["macros"] += cell["macro"]
            else:
                entry["children"].append((name, kind))
    if not modules:
        raise SummaryError(f"no module in {path}")
    return modules


# Cell kinds of a flat netlist
def read_instances(path):
    kinds = []
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = INSTANCE.match(line)
                if match and match.group(1) not in DECLARATION_WORDS:
                    kinds.append(match.group(1))
    except OSError as error:
        raise SummaryError(f"cannot read {path}: {error.strerror}") from error
    if not kinds:
        raise SummaryError(f"no cell in {path}")
    return kinds


def instance_tree(modules, top):
    if top not in modules:
        raise SummaryError(f"the grouped netlist has no module {top}")
    totals = {}
    owners = {}

    def visit(path, module, depth):
        if module not in modules:
            raise SummaryError(f"instance {path or top} is of {module}, which is neither a module "
                               "of the netlist nor a library cell")
        if depth > 64:
            raise SummaryError(f"the hierarchy below {path} is too deep")
        entry = modules[module]
        total = {key: entry[key] for key in ("cells", "registers", "macros", "area")}
        for name, kind in entry["children"]:
            child = f"{path}.{name}" if path else name
            below = visit(child, kind, depth + 1)
            for key in total:
                total[key] += below[key]
        totals[path] = total
        owners[path] = module
        return total

    visit("", top, 0)
    return totals, owners


def module_name(module):
    return VARIANT_SUFFIX.sub("", module.lstrip("\\"))


def slack_text(value, digits=2):
    return f"{value:+.{digits}f} ns ({'met' if value >= 0 else 'missed'})"


# Result note of one run and its run record
def read_run(folder):
    log = read(os.path.join(folder, "synth.log"))
    for line in log.splitlines():
        if "[FLOW-040]" in line and not FLOW_040.search(line):
            raise SummaryError(f"unparsed FLOW-040 note in {folder}: {line.strip()}")
    cells, registers, area, period, spare, missed = one(FLOW_040, log, f"FLOW-040 note in {folder}/synth.log")
    run = {
        "cells": int(cells),
        "registers": int(registers),
        "area": float(area),
        "period": float(period),
        "slack": float(spare) if spare else -float(missed),
        "digits": len((spare or missed).partition(".")[2]),
        "log": log,
    }
    record_path = os.path.join(folder, "run.json")
    try:
        record = json.loads(read(record_path))
    except json.JSONDecodeError as error:
        raise SummaryError(f"{record_path} is not a run record: {error}") from error
    if record.get("exit_code") != 0 or record.get("end") != "pass":
        raise SummaryError(f"the run in {folder} ended {record.get('end')} with exit code "
                           f"{record.get('exit_code')}")
    return run


# Latest path that report_estimate lists, over the top and every module built apart
def read_estimate(path):
    module = None
    worst = None
    for line in read(path).splitlines():
        found = ESTIMATE_MODULE.match(line)
        if found:
            module = found.group(1)
            continue
        if line.startswith("Path from"):
            found = ESTIMATE_PATH.match(line)
            if not found or module is None:
                raise SummaryError(f"unparsed line in {path}: {line.strip()}")
            slack = float(found.group(3))
            if worst is None or slack < worst[0]:
                worst = (slack, len(found.group(3).partition(".")[2]), module, found.group(1), found.group(2))
    if worst is None:
        raise SummaryError(f"{path} lists no path")
    return worst


def summarize(options):
    lines = []
    folder = options.dir

    # Layout estimate
    run = read_run(folder)
    cells, registers, area, period = run["cells"], run["registers"], run["area"], run["period"]
    estimate_slack, estimate_digits = run["slack"], run["digits"]
    start, end = one(FLOW_046, run["log"], "FLOW-046 note in synth.log")
    notes = [line for line in run["log"].splitlines() if "[FLOW-046]" in line]
    whole_timing = WHOLE_TIMING in notes[0]

    # Ideal clocks
    worst = float(one(WORST_SLACK, read(os.path.join(folder, "worst_slack.txt")), "worst slack"))
    timing = read(os.path.join(folder, "timing.txt"))
    starts = STARTPOINT.findall(timing)
    ends = ENDPOINT.findall(timing)
    if not starts or not ends:
        raise SummaryError("timing.txt has no path")
    if abs(float(ends[0][1]) - worst) > 1e-3:
        raise SummaryError(f"the first path of timing.txt has slack {ends[0][1]}, not the worst {worst}")
    results = dict(RESULT_LINE.findall(read(os.path.join(folder, "results.txt"))))
    for key, value in (("cells", cells), ("registers", registers)):
        if key not in results or int(float(results[key])) != value:
            raise SummaryError(f"results.txt gives {key} {results.get(key)}, FLOW-040 gives {value}")

    # Flat netlist against the result note
    libraries = read_libraries(options.lib)
    kinds = [kind for kind in read_instances(os.path.join(folder, f"{options.top}.v")) if kind in libraries]
    macros = sum(libraries[kind]["macro"] for kind in kinds)
    flat_area = sum(libraries[kind]["area"] for kind in kinds)
    if len(kinds) != cells:
        raise SummaryError(f"the netlist holds {len(kinds)} cells, FLOW-040 gives {cells}")
    if abs(flat_area - area) > max(1.0, 1e-6 * area):
        raise SummaryError(f"the netlist has area {flat_area:.1f}, FLOW-040 gives {area}")

    # Report
    # Where a module was built apart, FLOW-040 gives the timing of the whole under ideal clocks if
    # that is lower, so the figure is not called the layout estimate then.
    verdict = "whole design, ideal clocks (FLOW-040 with a module built apart)" if whole_timing \
        else "layout estimate slack"
    lines.append(f"{options.top}, clock period {period:.2f} ns, slow corner")
    lines.append(f"{verdict}  {slack_text(estimate_slack, estimate_digits)}, latest path "
                 f"{plain_name(start)} to {plain_name(end)}")
    if whole_timing:
        slack, digits, module, path_start, path_end = read_estimate(os.path.join(folder, "estimate.txt"))
        lines.append(f"layout estimate by module (report_estimate)  {slack_text(slack, digits)}, latest path "
                     f"{plain_name(path_start)} to {plain_name(path_end)} in {module}")
    lines.append(f"ideal clocks, before repair  worst slack {slack_text(worst)}, "
                 f"{plain_name(starts[0])} to {plain_name(ends[0][0])}")
    lines.append(f"cells {cells}, registers {registers}, area {area / 1e6:.3f} mm2 with "
                 f"{macros} SRAM macros")
    if not options.units:
        return lines

    # Units, from the grouped build
    grouped = read_run(options.units_dir)
    modules = read_netlist(os.path.join(options.units_dir, "units.v"), libraries)
    totals, owners = instance_tree(modules, options.top)
    whole = totals[""]
    if whole["cells"] != grouped["cells"] or whole["registers"] != grouped["registers"]:
        raise SummaryError(f"the grouped netlist holds {whole['cells']} cells and {whole['registers']} "
                           f"registers, its FLOW-040 gives {grouped['cells']} and {grouped['registers']}")
    if abs(whole["area"] - grouped["area"]) > max(1.0, 1e-6 * grouped["area"]):
        raise SummaryError(f"the grouped netlist has area {whole['area']:.1f}, its FLOW-040 gives "
                           f"{grouped['area']}")
    if whole["macros"] != macros:
        raise SummaryError(f"the grouped netlist holds {whole['macros']} SRAM macros, the flat one {macros}")
    missing = [unit for unit in options.units if unit not in totals]
    if missing:
        raise SummaryError("no instance " + ", ".join(missing) + " in the grouped netlist")

    lines.append("")
    lines.append(f"units from the grouped build: cells {whole['cells']}, registers {whole['registers']}, "
                 f"area {whole['area'] / 1e6:.3f} mm2")
    lines.append(f"{'unit':<16} {'instance':<24} {'cells':>8} {'registers':>10} {'macros':>7} "
                 f"{'area mm2':>9}")

    def row(label, path, figures):
        lines.append(f"{label:<16} {path:<24} {figures['cells']:>8} {figures['registers']:>10} "
                     f"{figures['macros']:>7} {figures['area'] / 1e6:>9.3f}")

    # List each unit with the parts asked for below it, then what the top holds outside them
    def difference(total, parts):
        rest = dict(total)
        for part in parts:
            for key in rest:
                rest[key] -= part[key]
        return rest

    units = [unit for unit in options.units if "." not in unit]
    for unit in units:
        row(module_name(owners[unit]), unit, totals[unit])
        parts = [path for path in options.units if path.startswith(unit + ".")]
        for path in parts:
            row("  " + module_name(owners[path]), path, totals[path])
        if parts:
            row("  other", unit, difference(totals[unit], [totals[path] for path in parts]))
    others = [name for name, _ in modules[owners[""]]["children"] if name not in units]
    for name in others:
        row(module_name(owners[name]), name, totals[name])
    shown = [totals[name] for name in units + others]
    row(options.top, "(top level)", difference(whole, shown))
    row("total", "", whole)
    return lines


def main():
    parser = argparse.ArgumentParser(description="Summarize a synthesis run.")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--units", default="")
    parser.add_argument("--units-dir", default=None)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    options.units = options.units.split()
    options.units_dir = options.units_dir or options.dir
    options.lib = [path for item in options.lib for path in item.split()]
    if os.path.exists(options.out):
        os.remove(options.out)
    try:
        if not options.lib:
            raise SummaryError("no Liberty file given")
        lines = summarize(options)
    except SummaryError as error:
        print(f"synth summary: FAIL, {error}")
        return 1
    text = "\n".join(lines) + "\n"
    with open(options.out, "w", encoding="utf-8") as handle:
        handle.write(text)
    for line in lines:
        print(f"synth: {line}" if line else "synth:")
    return 0


if __name__ == "__main__":
    sys.exit(main())
