#!/usr/bin/env python3
# Layout sign-off check

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
SHOWN_FAILING = 20
STEPS = ("synth", "layout", "abstract", "equiv")
CLASSES = ("inside", "ports")
LISTED_MISSES = Path(__file__).resolve().parent / "listed_misses.txt"

class Unit:
    def __init__(self, folder, platform):
        self.folder = Path(folder)
        self.name = self.folder.name
        self.platform = platform
        self.problems = []
        self.figures = {}
        self.between = []
        self.failing = []
        self.abstract = []
        self.blocks = []
        self.crossings = {}
        self.worst = {}
        self.classes_shown = []
        self.classes = {}
        self.margins_shown = []

    def stage_folder(self, kind):
        return self.folder / kind / self.platform / self.name / "base"

    def read(self, path, what):
        if not path.is_file():
            self.problems.append(f"{what} is missing ({path})")
            return None
        return path.read_text(errors="replace")


def read_signoff(unit):
    text = unit.read(unit.stage_folder("reports") / "6_signoff.rpt", "sign-off report")
    if text is None:
        return
    slacks = {}
    clocks = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) >= 4:
            slacks[(words[1], words[2])] = (float(words[3]), " -> ".join(words[4:6]))
        elif words[0] == "clock" and len(words) == 3:
            clocks[words[1]] = float(words[2])
        elif words[0] == "between" and (len(words) == 8 or (len(words) == 6 and words[3] == "none")):
            unit.between.append(words[1:])
        elif words[0] == "failing" and len(words) == 8:
            unit.failing.append(words[1:])
        elif words[0] == "block" and len(words) == 10 and words[4] in ("in", "out"):
            unit.blocks.append(words[1:])
        elif words[0] == "crossing" and len(words) == 9:
            unit.crossings[(words[1], words[2], words[3])] = words[4:]
        elif words[0] in ("cells", "macros", "unrouted") and len(words) == 2:
            unit.figures[words[0]] = int(words[1])
        elif words[0] in ("cell_area", "macro_area") and len(words) == 2:
            unit.figures[words[0]] = float(words[1])
        else:
            unit.problems.append(f"sign-off report line not understood: {line}")

    # Check slack at both corners
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in slacks:
                unit.problems.append(f"no {check} slack at the {corner} corner")
                continue
            slack, path = slacks[(check, corner)]
            unit.figures[(check, corner)] = slack
            unit.worst[(check, corner)] = (slack, path)

    unit.figures["clocks"] = clocks
    check_crossings(unit, clocks)
    for key in ("cells", "cell_area", "macros", "macro_area", "unrouted"):
        if key not in unit.figures:
            unit.problems.append(f"sign-off report has no {key} line")
    if unit.figures.get("unrouted", 0) > 0:
        unit.problems.append(f"{unit.figures['unrouted']} signal nets are not routed")


def read_listed_misses(path):
    listed = {}
    problems = []
    if not path.is_file():
        return listed, [f"list of layout misses is missing ({path})"]
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        words = line.split("#")[0].split()
        if not words:
            continue
        try:
            block, check, corner, kind, slack = words
            slack = float(slack)
        except ValueError:
            problems.append(f"{path.name} line {number} not understood: {line}")
            continue
        key = (block, check, corner, kind)
        if check not in CHECKS or corner not in CORNERS or kind not in CLASSES:
            problems.append(f"{path.name} line {number} names an unknown check, corner or path class: {line}")
        elif key in listed:
            problems.append(f"{path.name} line {number} repeats {' '.join(key)}")
        else:
            listed[key] = slack
    return listed, problems


def path_class(start, end):
    return "ports" if "port" in (start, end) else "inside"


def classify_failing(unit):
    # Take the worst failing slack of each path class, and count its ends
    # A block run names the units at both ends of every failing end. A unit run
    # names none, so only its worst path is classed, by its ends: a pin of a
    # cell has a slash in its name, and a port has none.
    named = bool(unit.between)
    for kind, corner, slack, start, end, source, target in unit.failing:
        direction = "in" if source == "port" else "out" if target == "port" else "inside"
        entry = unit.classes.setdefault((kind, corner, path_class(source, target)), [0.0, 0, {}])
        entry[0] = min(entry[0], float(slack))
        entry[1] += 1
        entry[2][direction] = min(entry[2].get(direction, 0.0), float(slack))
    for (kind, corner), (slack, path) in unit.worst.items():
        if slack >= 0 or any(key[:2] == (kind, corner) for key in unit.classes):
            continue
        if named:
            unit.problems.append(f"{kind} slack {slack:.3f} ns at the {corner} corner, but no failing end is listed")
            continue
        ends = path.split(" -> ")
        if len(ends) != 2:
            unit.problems.append(f"{kind} path at the {corner} corner not understood: {path}")
            continue
        source = "port" if "/" not in ends[0] else "cell"
        target = "port" if "/" not in ends[1] else "cell"
        direction = "in" if source == "port" else "out" if target == "port" else "inside"
        unit.classes[(kind, corner, path_class(source, target))] = [slack, None, {direction: slack}]


def check_listed_misses(unit, listed):
    # A failing path class passes only where it is listed, down to the listed slack
    classify_failing(unit)
    labels = {"in": "from inputs", "out": "to outputs", "inside": "inside"}
    for (kind, corner, group), (slack, ends, directions) in sorted(unit.classes.items()):
        limit = listed.get((unit.name, kind, corner, group))
        parts = ", ".join(f"{labels[key]} {value:.3f} ns" for key, value in sorted(directions.items()))
        counted = f"{ends} ends" if ends is not None else "worst path only"
        if group == "ports":
            counted += f" ({parts})"
        unit.classes_shown.append(
            f"{kind} {corner} {group} {slack:.3f} ns, {counted}, "
            + ("not listed" if limit is None else f"listed {limit:.3f} ns")
        )
        where = "inside" if group == "inside" else "port"
        if limit is None:
            unit.problems.append(f"{kind} slack {slack:.3f} ns at the {corner} corner on {where} paths, not listed")
        # Compare at the picosecond, the resolution of the listed figures
        elif round(slack, 3) < limit - 1e-9:
            unit.problems.append(
                f"{kind} slack {slack:.3f} ns at the {corner} corner on {where} paths, below the listed {limit:.3f} ns"
            )
    if not unit.worst:
        return
    for (block, kind, corner, group), limit in sorted(listed.items()):
        if block == unit.name and (kind, corner, group) not in unit.classes:
            unit.problems.append(
                f"listed miss of {limit:.3f} ns ({kind} {corner} {group}) has no failing path in the sign-off report"
            )


def check_crossings(unit, clocks):
    # A block with two clocks needs both directions of its crossing timed at each corner
    for launch in clocks:
        for capture in clocks:
            if launch == capture:
                continue
            for corner in CORNERS:
                found = unit.crossings.get((launch, capture, corner))
                if found is None:
                    unit.problems.append(f"no crossing line from {launch} to {capture} at the {corner} corner")
                    continue
                setup, hold, ends, start, end = found
                if "none" in (setup, hold) or ends == "0" or "-" in (start, end):
                    unit.problems.append(f"no timed path from {launch} to {capture} at the {corner} corner")
                    continue
                try:
                    slacks = {"setup": float(setup), "hold": float(hold)}
                    int(ends)
                except ValueError:
                    unit.problems.append(f"crossing line from {launch} to {capture} not understood")
                    continue
                for kind, slack in slacks.items():
                    if slack < 0:
                        unit.problems.append(
                            f"{kind} slack {slack:.3f} ns from {launch} to {capture} at the {corner} corner"
                        )
    for launch, capture, corner in unit.crossings:
        if launch not in clocks or capture not in clocks:
            unit.problems.append(f"crossing line from {launch} to {capture} names a clock that the report lacks")


def check_clocks(unit, periods):
    clocks = unit.figures.get("clocks")
    if clocks is None:
        return
    if not clocks:
        unit.problems.append("no clock is defined")
    for clock, period in clocks.items():
        if clock not in periods:
            unit.problems.append(f"clock {clock} has no stated period")
        elif abs(period - periods[clock]) > 1e-6:
            unit.problems.append(f"clock {clock} is timed at {period} ns, not {periods[clock]} ns")


def read_drc(unit):
    log = unit.read(unit.stage_folder("logs") / "5_2_route.log", "detailed route log")
    report = unit.read(unit.stage_folder("reports") / "5_route_drc.rpt", "router DRC report")
    if log is None or report is None:
        return
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts or "Complete detail routing" not in log:
        unit.problems.append("detailed route log has no final violation count")
        return
    listed = len(re.findall(r"^\s*violation type", report, re.MULTILINE))
    if report.strip() and listed == 0:
        unit.problems.append("router DRC report not understood")
    unit.figures["drc"] = max(int(counts[-1]), listed)
    if unit.figures["drc"] > 0:
        unit.problems.append(f"{unit.figures['drc']} router DRC violations")

    # Count the antenna violations left after the router's last repair
    antennas = re.findall(r"Found (\d+) net violations", log)
    if not antennas:
        unit.problems.append("detailed route log has no antenna count")
    elif int(antennas[-1]) > 0:
        unit.problems.append(f"antenna violations on {antennas[-1]} nets after routing")


def port_bits(netlist, module):
    match = re.search(rf"^module\s+{re.escape(module)}\b.*?^endmodule", netlist, re.MULTILINE | re.DOTALL)
    if not match:
        return None
    ports = {}
    for direction, msb, lsb, names in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", match.group(0), re.MULTILINE
    ):
        for name in names.split(","):
            name = name.strip()
            if msb == "":
                ports[name] = direction
                continue
            low, high = sorted((int(msb), int(lsb)))
            for bit in range(low, high + 1):
                ports[f"{name}[{bit}]"] = direction
    return ports


def check_port_delays(unit):
    results = unit.stage_folder("results")
    netlist = unit.read(results / "6_final.v", "routed netlist")
    sdc = unit.read(results / "6_final.sdc", "routed constraints")
    if netlist is None or sdc is None:
        return
    ports = port_bits(netlist, unit.name)
    if not ports:
        unit.problems.append(f"routed netlist has no ports of module {unit.name}")
        return

    # Join continued lines, then collect the ports of each command
    sdc = re.sub(r"\\\n", " ", sdc)
    clocks = set()
    delays = {}
    for line in sdc.splitlines():
        words = line.split()
        if not words:
            continue
        targets = re.findall(r"get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))\]", line)
        names = [name for braced, bare in targets for name in (braced or bare).split()]
        if words[0] == "create_clock":
            clocks.update(names)
        elif words[0] in ("set_input_delay", "set_output_delay"):
            for bound in ("-min", "-max"):
                if bound in words:
                    for name in names:
                        delays.setdefault(name, set()).add((words[0], bound))

    # Every port bit but the clocks needs a minimum and a maximum delay
    missing = []
    for port, direction in ports.items():
        if port in clocks:
            continue
        wanted = "set_input_delay" if direction == "input" else "set_output_delay"
        given = delays.get(port, set()) | delays.get(port.split("[")[0], set())
        if {(wanted, "-min"), (wanted, "-max")} - given:
            missing.append(port)
    if missing:
        shown = ", ".join(missing[:5]) + (" and more" if len(missing) > 5 else "")
        unit.problems.append(f"{len(missing)} port bits lack a minimum or maximum delay: {shown}")
    unit.figures["ports"] = len(ports) - len(clocks & set(ports))


def read_equivalence(unit):
    text = unit.read(unit.folder / "equiv.log", "equivalence log")
    if text is None:
        return
    verdicts = [line for line in text.splitlines() if line.startswith("equiv: PASS") or line.startswith("equiv: FAIL")]
    if not verdicts:
        unit.figures["equiv"] = "none"
        unit.problems.append("equivalence check gave no verdict")
    elif verdicts[-1].startswith("equiv: PASS"):
        unit.figures["equiv"] = "reset" if "from reset" in verdicts[-1] else "pass"
    else:
        unit.figures["equiv"] = "open" if "no answer" in verdicts[-1] else "FAIL"
        unit.problems.append(f"equivalence {verdicts[-1].removeprefix('equiv: ')}")


def lef_macro(text, name):
    escaped = re.escape(name)
    match = re.search(rf"^MACRO\s+{escaped}\s*$(.*?)^END\s+{escaped}\s*$", text, re.MULTILINE | re.DOTALL)
    if not match:
        return None
    body = match.group(1)
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", body, re.MULTILINE)
    pins = {}
    for pin, pin_body in re.findall(r"^\s*PIN\s+(\S+)\s*$(.*?)^\s*END\s+\1\s*$", body, re.MULTILINE | re.DOTALL):
        use = re.search(r"^\s*USE\s+(\w+)", pin_body, re.MULTILINE)
        pins[pin] = use.group(1) if use else "SIGNAL"
    return (float(size.group(1)), float(size.group(2))) if size else None, pins


def liberty_cell(text, name):
    start = re.search(rf"^\s*cell\s*\(\s*\"?{re.escape(name)}\"?\s*\)\s*\{{", text, re.MULTILINE)
    if not start:
        return None
    body = text[start.end():]
    pins = {}
    current = None
    for line in body.splitlines():
        found = re.match(r"\s*pin\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
        if found:
            current = pins.setdefault(found.group(1), set())
            continue
        found = re.match(r"\s*timing_type\s*:\s*(\w+)", line)
        if found and current is not None:
            current.add(found.group(1))
    return pins


def untimed_outputs(unit, ports):
    path = unit.stage_folder("reports") / "abstract_block.rpt"
    if not path.is_file():
        return set()
    timed = set()
    for line in path.read_text(errors="replace").splitlines():
        words = line.split()
        if words[:1] == ["port"] and len(words) == 6 and words[5] != "none":
            timed.add(words[1])
    return {port for port, direction in ports.items() if direction == "output" and port not in timed}


def read_abstract(unit):
    results = unit.stage_folder("results")
    lef = unit.read(results / f"{unit.name}.lef", "abstract LEF")
    netlist = unit.read(results / "6_final.v", "routed netlist")
    def_text = unit.read(results / "6_final.def", "routed DEF")
    if lef is None or netlist is None or def_text is None:
        return
    ports = port_bits(netlist, unit.name) or {}

    # Check the outline and pins of the abstract
    macro = lef_macro(lef, unit.name)
    if macro is None:
        unit.problems.append(f"abstract LEF has no macro {unit.name}")
        return
    size, pins = macro
    units = re.search(r"UNITS\s+DISTANCE\s+MICRONS\s+(\d+)", def_text)
    die = re.search(r"DIEAREA\s+\(\s*(-?\d+)\s+(-?\d+)\s*\)\s+\(\s*(-?\d+)\s+(-?\d+)\s*\)", def_text)
    if not units or not die or size is None:
        unit.problems.append("die or abstract size not found")
    else:
        scale = int(units.group(1))
        x0, y0, x1, y1 = (int(value) for value in die.groups())
        die_size = ((x1 - x0) / scale, (y1 - y0) / scale)
        if any(abs(a - b) > 0.001 for a, b in zip(size, die_size)):
            unit.problems.append(f"abstract is {size[0]} by {size[1]} um, the die {die_size[0]} by {die_size[1]} um")
    signals = {pin for pin, use in pins.items() if use not in ("POWER", "GROUND")}
    if signals != set(ports):
        unit.problems.append(
            f"abstract pins differ from the routed ports: {len(set(ports) - signals)} missing, "
            f"{len(signals - set(ports))} extra"
        )
    for use in ("POWER", "GROUND"):
        if use not in pins.values():
            unit.problems.append(f"abstract has no {use.lower()} pin")
    if size:
        unit.abstract.append(f"abstract outline {size[0]:.1f} by {size[1]:.1f} um, {len(signals)} signal pins")

    # Check each corner's timing model
    clock_ports = set()
    for corner in CORNERS:
        text = unit.read(results / f"{unit.name}_{corner}.lib", f"{corner} timing model")
        if text is None:
            continue
        model = liberty_cell(text, unit.name)
        if model is None:
            unit.problems.append(f"{corner} timing model has no cell {unit.name}")
            continue
        if set(model) != set(ports):
            unit.problems.append(
                f"{corner} timing model pins differ from the routed ports: "
                f"{len(set(ports) - set(model))} missing, {len(set(model) - set(ports))} extra"
            )
        outputs = [port for port, direction in ports.items() if direction == "output"]
        inputs = [port for port, direction in ports.items() if direction == "input"]
        # An output that the routed block does not time either, such as a tied one, needs no arc
        silent = [port for port in outputs if not model.get(port)]
        untimed = untimed_outputs(unit, ports)
        arcless = [port for port in silent if port not in untimed]
        if arcless:
            unit.problems.append(f"{corner} timing model has no arc to {len(arcless)} outputs, such as {arcless[0]}")
        unchecked = [
            port for port in inputs if not model.get(port) or not {"setup_rising", "hold_rising"} <= model[port]
        ]
        clocks = [port for port in inputs if "min_pulse_width" in model.get(port, set())]
        clock_ports.update(clocks)
        unchecked = [port for port in unchecked if port not in clocks]
        unit.abstract.append(
            f"{corner} model: {len(inputs) - len(clocks) - len(unchecked)} inputs with setup and hold checks, "
            f"{len(unchecked)} without, {len(outputs) - len(silent)} outputs with arcs, "
            f"{len(silent) - len(arcless)} untimed outputs without"
        )

    # Compare the slack through each port of the models with the routed block
    read = read_port_timing(unit)
    if read is None:
        return
    timed, transition = read
    unit.abstract.append(f"port timing compared with a transition of {transition} ns at every input")
    expected = set()
    for port, direction in ports.items():
        if port in clock_ports:
            continue
        for kind in CHECKS:
            for corner in CORNERS:
                expected.add((port, "in" if direction == "input" else "out", kind, corner))
    for side in ("block", "model"):
        if set(timed[side]) != expected:
            unit.problems.append(
                f"port timing of the {side} has {len(timed[side])} port checks, not the {len(expected)} of the ports"
            )
            return
    pessimism = (0.0, None)
    for corner in CORNERS:
        for kind in CHECKS:
            shown = []
            for direction, label in (("in", "into"), ("out", "out of")):
                keys = [key for key in expected if key[1:] == (direction, kind, corner)]
                worst = {}
                for key in keys:
                    block, model = timed["block"][key], timed["model"][key]
                    if block is not None and model is not None and block - model > pessimism[0]:
                        pessimism = (block - model, key)
                    for side, slack in (("block", block), ("model", model)):
                        if slack is not None and (side not in worst or slack < worst[side][0]):
                            worst[side] = (slack, key[0])
                if "model" not in worst:
                    shown.append(f"no path {label} the block")
                    continue
                routed = f"{worst['block'][0]:.3f}" if "block" in worst else "none"
                shown.append(
                    f"{label} the block {worst['model'][0]:.3f} ns at {worst['model'][1]} (routed {routed} ns)"
                )
            unit.abstract.append(f"model {kind} {corner}: " + ", ".join(shown))
    if pessimism[1]:
        port, direction, kind, corner = pessimism[1]
        unit.abstract.append(f"models at most {pessimism[0]:.3f} ns below the routed block ({kind} {corner} at {port})")

    # Give the worst optimism of each check, corner and direction
    # A bounded optimism is the margin that the instance must keep on its paths
    # through the block's ports (check_margins). A port that the routed block
    # times and a model does not has no bound, so the block fails.
    margins, unbounded, counts = model_margins(timed)
    for corner in CORNERS:
        for kind in CHECKS:
            for direction in ("in", "out"):
                found = margins.get((kind, corner, direction))
                if found is None:
                    continue
                optimism, port, block, model = found
                label = "into" if direction == "in" else "out of"
                verdict = (
                    f"{counts[(kind, corner, direction)]} port checks optimistic"
                    if optimism > 0 else "no port check optimistic"
                )
                unit.abstract.append(
                    f"model optimism {kind} {corner} {label} the block {optimism:.3f} ns at {port} "
                    f"(model {model:.3f} ns, routed {block:.3f} ns), {verdict}"
                )
    for port, direction, kind, corner in unbounded[:SHOWN_FAILING]:
        unit.problems.append(f"model {kind} {corner} at {port}: no path, routed block {timed['block'][(port, direction, kind, corner)]:.3f} ns")
    if len(unbounded) > SHOWN_FAILING:
        unit.problems.append(f"{len(unbounded) - SHOWN_FAILING} more port checks without a path in a model")


def read_port_timing(unit):
    # Read the slack through each port of the routed block and of its models
    reports = unit.stage_folder("reports")
    timed = {}
    transitions = {}
    for side in ("block", "model"):
        text = unit.read(reports / f"abstract_{side}.rpt", f"port timing of the {side}")
        if text is None:
            return None
        timed[side] = {}
        for line in text.splitlines():
            words = line.split()
            if words[:1] == ["port"] and len(words) == 6:
                timed[side][tuple(words[1:5])] = None if words[5] == "none" else float(words[5])
            elif words[:1] == ["input_transition"] and len(words) == 2:
                transitions[side] = words[1]
            elif words[:1] != ["ports"]:
                unit.problems.append(f"port timing of the {side} line not understood: {line}")
    # Both sides must drive the inputs alike, or the comparison means nothing
    if set(transitions) != {"block", "model"} or transitions["block"] != transitions["model"]:
        unit.problems.append(f"port timing of the block and the model differ in input transition: {transitions}")
        return None
    return timed, transitions["block"]


def model_margins(timed):
    # Take the model's slack less the routed block's at every port check
    margins = {}
    unbounded = []
    counts = {}
    for key, block in sorted(timed["block"].items()):
        if block is None:
            continue
        model = timed["model"].get(key)
        if model is None:
            unbounded.append(key)
            continue
        port, direction, kind, corner = key
        optimism = model - block
        group = (kind, corner, direction)
        counts[group] = counts.get(group, 0) + (round(optimism, 3) > 0)
        if group not in margins or optimism > margins[group][0]:
            margins[group] = (optimism, port, block, model)

    # Round to the picosecond, the resolution of the listed figures
    for group, (optimism, port, block, model) in margins.items():
        margins[group] = (round(optimism, 3) + 0.0, port, block, model)
    return margins, unbounded, counts


def read_macro_margins(pairs, platform):
    # Read each hard block's optimism from the abstract check of its own run
    found = {}
    problems = []
    for pair in pairs:
        instance, _, folder = pair.partition("=")
        if not instance or not folder:
            problems.append(f"--macro {pair} is not INSTANCE=FOLDER")
            continue
        block = Unit(folder, platform)
        read = read_port_timing(block) if block.folder.is_dir() else None
        if read is None:
            problems.extend(f"macro {instance} ({block.name}): {problem}" for problem in block.problems)
            problems.append(f"macro {instance} ({block.name}): no abstract check in {block.folder}")
            continue
        margins, unbounded, _ = model_margins(read[0])
        found[instance] = (block.name, margins, unbounded)
    return found, problems


def check_margins(unit, macros):
    # A path through a hard block's port must keep the block's worst optimism as slack
    for name, kind, corner, direction, slack, timed, pins, start, end in unit.blocks:
        if name not in macros:
            unit.problems.append(f"macro {name} has no abstract check to take its margin from")
            continue
        cell, margins, unbounded = macros[name]
        label = "into" if direction == "in" else "out of"
        if any(key[1:] == (direction, kind, corner) for key in unbounded):
            unit.problems.append(f"{kind} {corner} {label} macro {name}: a port of {cell} has no path in its model")
            continue
        found = margins.get((kind, corner, direction))
        if found is None:
            if slack != "none":
                unit.problems.append(f"{kind} {corner} {label} macro {name}: {cell} has no such port check")
            continue
        optimism, port = found[:2]
        margin = max(optimism, 0.0)
        if slack == "none":
            unit.margins_shown.append(f"{kind} {corner} {label} macro {name}: no timed path, margin {margin:.3f} ns")
            continue
        verdict = "kept" if float(slack) >= margin else "NOT kept"
        unit.margins_shown.append(
            f"{kind} {corner} {label} macro {name} {float(slack):.3f} ns against the margin {margin:.3f} ns "
            f"of {cell} at {port}, {verdict}"
        )
        if float(slack) < margin:
            unit.problems.append(
                f"{kind} slack {float(slack):.3f} ns at the {corner} corner {label} macro {name} is below the "
                f"optimism {margin:.3f} ns of the model of {cell} at {port}"
            )


def read_run(unit):
    for step in STEPS:
        path = unit.folder / f"time_{step}.txt"
        if not path.is_file():
            continue
        words = path.read_text(errors="replace").split()
        if not words:
            continue
        try:
            seconds, kilobytes = float(words[-2]), int(words[-1])
        except (IndexError, ValueError):
            unit.problems.append(f"run time of {step} not understood ({path})")
            continue
        unit.figures[f"{step}_time"] = seconds
        unit.figures[f"{step}_memory"] = kilobytes / 1024 / 1024

    # Name the last stage that the flow started, and add up the finished ones
    logs = unit.stage_folder("logs")
    stages = sorted(logs.glob("[0-9]_*.log")) if logs.is_dir() else []
    if stages:
        unit.figures["stage"] = stages[-1].name.split(".")[0]
    seconds = 0.0
    kilobytes = 0
    for log in stages:
        found = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+).*Peak memory: (\d+)KB", log.read_text(errors="replace"))
        if found:
            hours, minutes, rest, peak = found.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
            kilobytes = max(kilobytes, int(peak))
    unit.figures["stages_time"] = seconds
    unit.figures["stages_memory"] = kilobytes / 1024 / 1024


def show_paths(unit):
    for words in unit.between:
        kind, corner = words[0], words[1]
        if len(words) == 5 and words[2] == "none":
            print(
                f"layout:   {unit.name}: {kind} {corner}: no path between units "
                f"among the worst paths into {words[3]} ends (down to {float(words[4]):.3f} ns)"
            )
        else:
            print(
                f"layout:   {unit.name}: {kind} {corner}: worst between units {float(words[2]):.3f} ns, "
                f"{words[5]} -> {words[6]}, {words[3]} -> {words[4]}"
            )
    for (launch, capture, corner), (setup, hold, ends, start, end) in sorted(unit.crossings.items()):
        print(
            f"layout:   {unit.name}: {launch} to {capture} {corner}: setup {setup} ns, hold {hold} ns, "
            f"{ends} ends, worst setup {start} -> {end}"
        )
    for name, kind, corner, direction, slack, timed, pins, start, end in unit.blocks:
        label = "into" if direction == "in" else "out of"
        if slack == "none":
            print(f"layout:   {unit.name}: {kind} {corner} {label} macro {name}: no timed path, {pins} pins")
        else:
            print(
                f"layout:   {unit.name}: {kind} {corner} {label} macro {name} {float(slack):.3f} ns, "
                f"{timed} of {pins} pins on timed paths, {start} -> {end}"
            )
    for kind, corner, slack, start, end, source, target in unit.failing[:SHOWN_FAILING]:
        where = "within " + source if source == target else f"{source} -> {target}"
        print(f"layout:   {unit.name}: failing {kind} {corner} {float(slack):.3f} ns, {where}, {start} -> {end}")
    if len(unit.failing) > SHOWN_FAILING:
        print(f"layout:   {unit.name}: {len(unit.failing) - SHOWN_FAILING} more failing ends in the sign-off report")


def number(value, form):
    if isinstance(value, (int, float)):
        return form.format(value)
    width = int(re.search(r"(\d+)", form).group(1))
    return "-".rjust(width)


def main():
    parser = argparse.ArgumentParser(description="Check the routed units against the sign-off criteria.")
    parser.add_argument("--platform", default="ihp-sg13g2")
    parser.add_argument("--period", action="append", default=[], metavar="CLOCK=NS", help="stated clock period")
    parser.add_argument(
        "--abstract", action="append", default=[], metavar="NAME", help="unit that must have an abstract"
    )
    parser.add_argument(
        "--misses", type=Path, default=LISTED_MISSES, help="listed misses, one line per block, check, corner and path class"
    )
    parser.add_argument(
        "--macro", action="append", default=[], metavar="INSTANCE=FOLDER",
        help="hard block instance and the layout folder of its own run"
    )
    parser.add_argument("units", nargs="+", help="layout folder of each unit")
    args = parser.parse_args()
    listed, listing_problems = read_listed_misses(args.misses)
    macros, macro_problems = read_macro_margins(args.macro, args.platform)
    listing_problems += macro_problems
    for problem in listing_problems:
        print(f"layout: {problem}")
    periods = {}
    for item in args.period:
        clock, _, value = item.partition("=")
        periods[clock] = float(value)

    header = (
        f"{'unit':<16} {'cells':>7} {'area um2':>11} {'macros':>6} "
        f"{'setup slow':>10} {'hold slow':>9} {'setup fast':>10} {'hold fast':>9} "
        f"{'drc':>4} {'unrouted':>8} {'equiv':>5} {'min':>5} {'GB':>5}  result"
    )
    print(f"layout: {header}")
    failed = 0
    for folder in args.units:
        unit = Unit(folder, args.platform)
        if not unit.folder.is_dir():
            unit.problems.append(f"no layout folder {unit.folder}")
        else:
            read_run(unit)
            read_signoff(unit)
            check_listed_misses(unit, listed)
            check_clocks(unit, periods)
            read_drc(unit)
            check_port_delays(unit)
            read_equivalence(unit)
            if unit.name in args.abstract:
                read_abstract(unit)
            check_margins(unit, macros)
        figures = unit.figures
        area = figures.get("cell_area", 0) + figures.get("macro_area", 0) if "cell_area" in figures else None
        result = "FAIL" if unit.problems else "PASS"
        minutes = sum(figures.get(f"{step}_time", 0) for step in STEPS) / 60
        memory = max((figures.get(f"{step}_memory", 0) for step in STEPS), default=0)
        print(
            f"layout: {unit.name:<16} {number(figures.get('cells'), '{:7d}')} "
            f"{number(area, '{:11.0f}')} {number(figures.get('macros'), '{:6d}')} "
            f"{number(figures.get(('setup', 'slow')), '{:10.3f}')} {number(figures.get(('hold', 'slow')), '{:9.3f}')} "
            f"{number(figures.get(('setup', 'fast')), '{:10.3f}')} {number(figures.get(('hold', 'fast')), '{:9.3f}')} "
            f"{number(figures.get('drc'), '{:4d}')} {number(figures.get('unrouted'), '{:8d}')} "
            f"{figures.get('equiv', '-'):>5} {number(minutes or None, '{:5.1f}')} {number(memory or None, '{:5.1f}')}"
            f"  {result}"
        )
        for step in STEPS:
            if f"{step}_time" in figures:
                print(
                    f"layout:   {unit.name}: {step} {figures[f'{step}_time'] / 60:.1f} min, "
                    f"peak {figures[f'{step}_memory']:.1f} GB"
                )
        if "cells" not in figures and "stage" in figures:
            print(
                f"layout:   {unit.name}: the flow reached stage {figures['stage']}, after "
                f"{figures['stages_time'] / 60:.1f} min in the stages before it, peak {figures['stages_memory']:.1f} GB"
            )
        show_paths(unit)
        for line in unit.classes_shown:
            print(f"layout:   {unit.name}: {line}")
        for line in unit.abstract + unit.margins_shown:
            print(f"layout:   {unit.name}: {line}")
        for problem in unit.problems:
            print(f"layout:   {unit.name}: {problem}")
        failed += bool(unit.problems)

    if failed or listing_problems:
        print(f"layout: FAIL, {failed} of {len(args.units)} layouts fail")
        return 1
    print(f"layout: PASS, {len(args.units)} layouts")
    return 0


if __name__ == "__main__":
    sys.exit(main())
