#!/usr/bin/env python3
# Cover point report

import argparse
import os
import re
import sys

COVER_SOURCE = "dv/top/tb_cover.sv"
COVER_PREFIX = "cover_"
DATA_LINE = re.compile(r"^C '(.*)' (\d+)\s*$")
NAMED_TESTS = 3


class ReportError(Exception):
    pass


def read_points(path, root):
    """Hits of each test plan cover point in one Verilator coverage file."""
    points = {}
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from error
    for number, line in enumerate(lines, 1):
        if not line.startswith("C "):
            continue
        match = DATA_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        fields = {}
        for pair in match.group(1).split("\001")[1:]:
            key, _, value = pair.partition("\002")
            fields[key] = value
        source = fields.get("f", "")
        if os.path.isabs(source):
            source = os.path.relpath(source, root)
        if fields.get("t") != "user" or source != COVER_SOURCE:
            continue
        name = fields.get("o", "")
        if not name.startswith(COVER_PREFIX):
            raise ReportError(f"{path}:{number}: user point {name!r} in {COVER_SOURCE}")
        name = name[len(COVER_PREFIX):]
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def read_counts(path, wanted):
    """Hits of each cover point in a count file, summed over the bench's instances. Every
    instance must give every point once."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except FileNotFoundError as error:
        raise ReportError(f"no count file {path}") from error
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"cannot read {path}: {error}") from error
    given = {}
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if len(fields) != 3 or not fields[2].isdigit():
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        instance, name, count = fields[0], fields[1], int(fields[2])
        if name not in wanted:
            raise ReportError(f"{path}:{number}: unknown cover point {name}")
        seen = given.setdefault(instance, {})
        if name in seen:
            raise ReportError(f"{path}:{number}: {instance} gives {name} twice")
        seen[name] = count
    if not given:
        raise ReportError(f"count file {path} is empty")
    points = dict.fromkeys(wanted, 0)
    for instance, seen in sorted(given.items()):
        missing = [name for name in wanted if name not in seen]
        if missing:
            raise ReportError(f"{path}: {instance} gives no count for {', '.join(missing)}")
        for name, count in seen.items():
            points[name] += count
    return points


def read_sources(path):
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read the list of tests {path}: {error.strerror}") from error
    sources = []
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if len(fields) != 4 or fields[0] not in ("verilator", "simulator"):
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
        sources.append(fields)
    return sources


def named(hits):
    tests = sorted(hits.items(), key=lambda item: (-item[1], item[0]))
    tests = [item for item in tests if item[1] > 0]
    text = ", ".join(f"{name} {count}" for name, count in tests[:NAMED_TESTS])
    if len(tests) > NAMED_TESTS:
        text += f" and {len(tests) - NAMED_TESTS} more"
    return f" ({text})" if text else ""


def main():
    parser = argparse.ArgumentParser(description="Add up the test plan's cover points.")
    parser.add_argument("--build", required=True)
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    parser.add_argument("--points", required=True, help="names of the cover points")
    options = parser.parse_args()
    root = os.path.abspath(options.root)
    build = os.path.abspath(os.path.join(root, options.build))
    wanted = options.points.split()
    details = os.path.join(build, "coverage", "cover_points.txt")

    # Collect each test's hits, by its coverage data or its count file
    problems = []
    hits = {"verilator": {name: {} for name in wanted}, "simulator": {name: {} for name in wanted}}
    present = set()
    try:
        sources = read_sources(os.path.join(build, "coverage", "cover_sources.txt"))
    except ReportError as error:
        print(f"coverage: {error}")
        print("coverage: cover points FAIL")
        return 1
    for kind, test, counts_path, data_path in sources:
        try:
            if kind == "verilator":
                points = read_points(data_path, root)
                if not points:
                    continue

                # Check the counts of the action blocks against the coverage points
                counted = read_counts(counts_path, wanted)
                for name in wanted:
                    if counted.get(name, 0) != points.get(name, 0):
                        problems.append(f"{test}: {name} counted {counted.get(name, 0)} times "
                                        f"but covered {points.get(name, 0)} times")
            else:
                points = read_counts(counts_path, wanted)
        except ReportError as error:
            problems.append(f"{test}: {error}")
            continue
        for name, count in points.items():
            if name not in wanted:
                problems.append(f"{test}: cover point {name} is not in the test plan's list")
                continue
            present.add(name)
            hits[kind][name][test] = count

    # Report each point with the tests that hit it
    failed = bool(problems)
    for problem in problems:
        print(f"coverage: {problem}")
    lines = []
    for name in wanted:
        if name not in present:
            print(f"coverage: cover point {name} is missing")
            failed = True
            continue
        verilator = sum(hits["verilator"][name].values())
        simulator = sum(hits["simulator"][name].values())
        total = verilator + simulator
        origin = (f"Verilator {verilator}{named(hits['verilator'][name])}, "
                  f"simulator {simulator}{named(hits['simulator'][name])}")
        print(f"coverage: cover point {name:<24} "
              f"{'hit ' + str(total) + ' times' if total else 'NOT HIT'}: {origin}")
        failed = failed or total == 0
        for kind in ("verilator", "simulator"):
            for test, count in sorted(hits[kind][name].items()):
                lines.append(f"{name:<24} {kind:<10} {test:<32} {count}\n")
    simulated = sorted(test for kind, test, _, _ in sources if kind == "simulator")
    print(f"coverage: cover points counted in the simulator by {', '.join(simulated) or 'no test'}")
    with open(details, "w", encoding="utf-8") as handle:
        handle.write("".join(lines))
    print(f"coverage: hits per test in {os.path.relpath(details, root)}")
    print(f"coverage: cover points {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
