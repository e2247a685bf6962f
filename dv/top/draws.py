#!/usr/bin/env python3
# Draws of a top-level test in parallel

import argparse
import math
import os
import re
import subprocess
import sys
import tomllib

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TARGET_LATENCY = 800
TARGET_PEAK = 192
TARGET_RELEASE = 400


def load_test(name):
    with open(os.path.join(HERE, "tests.toml"), "rb") as handle:
        data = tomllib.load(handle)
    defaults = {key: value for key, value in data.items() if key != "test"}
    for entry in data["test"]:
        if entry["name"] == name:
            return defaults, entry
    sys.exit(f"draws: no test {name} in tests.toml")


def draw_list(text):
    draws = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        draws += range(int(low), int(high or low) + 1)
    return sorted(set(draws))


def chunks(draws, count):
    """Split the draws into at most count runs of consecutive draws of similar size."""
    runs = []
    for draw in draws:
        if runs and draw == runs[-1][-1] + 1:
            runs[-1].append(draw)
        else:
            runs.append([draw])
    while len(runs) < count:
        longest = max(runs, key=len)
        if len(longest) < 2:
            break
        index = runs.index(longest)
        half = len(longest) // 2
        runs[index:index + 1] = [longest[:half], longest[half:]]
    return runs


def with_option(arguments, option, value):
    arguments = list(arguments)
    arguments[arguments.index(option) + 1] = str(value)
    return arguments


def toml_value(value):
    if isinstance(value, bool):
        return "true" if value else "false"
    if isinstance(value, (int, float)):
        return str(value)
    if isinstance(value, list):
        return "[" + ", ".join(toml_value(item) for item in value) + "]"
    return '"' + str(value).replace("\\", "\\\\").replace('"', '\\"') + '"'


def write_manifest(folder, name, defaults, entry, runs):
    """Manifest with one test per run of draws, its paths made absolute."""
    os.makedirs(folder, exist_ok=True)
    lines = []
    for key, value in defaults.items():
        if key in ("filelists", "sources", "coverage_sources"):
            value = [os.path.normpath(os.path.join(HERE, item)) for item in value]
        elif key == "generator":
            value = os.path.join(HERE, value)
        lines.append(f"{key} = {toml_value(value)}")
    names = []
    for run in runs:
        test = dict(entry)
        test.pop("ci_generator_args", None)
        test["name"] = f"{name}.draws{run[0]}_{run[-1]}"
        arguments = with_option(test["generator_args"], "--draws", len(run))
        test["generator_args"] = with_option(arguments, "--first-draw", run[0])
        lines.append("")
        lines.append("[[test]]")
        for key, value in test.items():
            if key in ("sources", "coverage_sources", "filelists"):
                value = [os.path.normpath(os.path.join(HERE, item)) for item in value]
            lines.append(f"{key} = {toml_value(value)}")
        names.append(test["name"])
    with open(os.path.join(folder, "tests.toml"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return names


def fields(line):
    return dict(item.split("=", 1) for item in line.split() if "=" in item)


def nearest_rank(values, share):
    ordered = sorted(values)
    return ordered[max(math.ceil(share * len(ordered)), 1) - 1]


def read_log(path):
    """Per-draw samples, peaks and returns, and the errors that are not figure targets."""
    result = {"ff_latency": [], "decode x": [], "decode z": [], "peak": {}, "release": {},
              "polled": {}, "lost": {}, "errors": [], "verdict": None}
    figure_errors = re.compile(r"feed-forward latency .* pooled|mean decode time .* pooled|"
                               r"depth not below .* draws|queue peak at or above .* draws|"
                               r"patch lost in .* draws")
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("SAMPLES "):
                words = line.split()
                key = "ff_latency" if words[1] == "ff_latency" else f"decode {words[2][5:]}"
                values = [int(word) for word in words if word.lstrip("-").isdigit()]
                result[key] += values
            elif line.startswith("FIGURE queue_peak ") and "draw=" in line:
                item = fields(line)
                result["peak"][int(item["draw"])] = int(item["rounds"])
                result["lost"][int(item["draw"])] = item.get("lost") == "1"
            elif line.startswith("FIGURE release ") and "draw=" in line:
                item = fields(line)
                result["release"][int(item["draw"])] = float(item["rounds"])
                result["polled"][int(item["draw"])] = float(item.get("polled", "-1"))
            elif line.startswith("ERROR") and not figure_errors.search(line):
                result["errors"].append(line.rstrip())
            elif re.match(r"^\s*(PASS|FAIL)\b", line):
                result["verdict"] = line.split()[0]
    return result


def merge(results):
    total = {"ff_latency": [], "decode x": [], "decode z": [], "peak": {}, "release": {},
             "polled": {}, "lost": {}, "errors": []}
    for result in results:
        for key in ("ff_latency", "decode x", "decode z", "errors"):
            total[key] += result[key]
        for key in ("peak", "release", "polled", "lost"):
            total[key].update(result[key])
    return total


def report(total):
    """Print the pooled figures and return whether they meet their targets."""
    met = True
    for key in ("decode x", "decode z"):
        values = total[key]
        if values:
            print(f"{key}: mean {sum(values) / len(values):.1f}, p99 {nearest_rank(values, 0.99)}, "
                  f"max {max(values)} cycles over {len(values)} windows")
    latency = total["ff_latency"]
    if latency:
        p99 = nearest_rank(latency, 0.99)
        above = sum(1 for value in latency if value > TARGET_LATENCY)
        print(f"ff_latency: mean {sum(latency) / len(latency):.1f}, p99 {p99}, max {max(latency)} "
              f"cycles over {len(latency)} responses, {above} above {TARGET_LATENCY} "
              f"(target p99 at most {TARGET_LATENCY})")
        met = met and p99 <= TARGET_LATENCY
    if total["peak"]:
        good = 0
        for draw in sorted(total["peak"]):
            peak = total["peak"][draw]
            release = total["release"].get(draw, -1.0)
            lost = total["lost"].get(draw, False)
            ok = not lost and peak < TARGET_PEAK and 0.0 <= release <= TARGET_RELEASE
            good += ok
            print(f"draw {draw:3d}: peak {peak:3d}, return {release:6.1f} rounds "
                  f"(polled {total['polled'].get(draw, -1.0):6.1f})"
                  f"{', patch lost' if lost else ''}{'' if ok else ', missed'}")
        releases = [value for draw, value in total["release"].items() if not total["lost"].get(draw, False)]
        print(f"burst: {good} of {len(total['peak'])} draws met, peak max {max(total['peak'].values())}, "
              f"return max {max(releases, default=-1.0):.1f} rounds (targets below {TARGET_PEAK} "
              f"and within {TARGET_RELEASE})")
        met = met and good == len(total["peak"])
    for line in total["errors"]:
        print(f"error: {line}")
    if not latency and not total["peak"]:
        print("draws: no figure found")
        return False
    return met and not total["errors"]


def main():
    parser = argparse.ArgumentParser(
        description="Run chosen draws of a top-level test as parallel simulations and print "
        "the pooled figures, or summarize logs of earlier runs.")
    parser.add_argument("test", nargs="?", help="test name in dv/top/tests.toml")
    parser.add_argument("--draws", default="0-1", help="draws to run, such as 0-9 or 3,5,8-11")
    parser.add_argument("--jobs", "-j", type=int, default=2)
    parser.add_argument("--parts", type=int, default=0,
                        help="simulations to split the draws into, the job count if 0")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "draws"))
    parser.add_argument("--log", action="append", default=[],
                        help="summarize this sim.log instead of running")
    args = parser.parse_args()

    # Summarize given logs
    if args.log:
        ok = report(merge(read_log(path) for path in args.log))
        sys.exit(0 if ok else 1)
    if not args.test:
        parser.error("give a test or --log")

    # Write one test per run of draws
    defaults, entry = load_test(args.test)
    runs = chunks(draw_list(args.draws), args.parts or args.jobs)
    build = os.path.abspath(args.build)
    manifest = os.path.join(build, "manifest")
    names = write_manifest(manifest, args.test, defaults, entry, runs)
    print(f"draws: {args.test}, draws {args.draws} in {len(names)} simulations on {args.jobs} jobs")

    # Run them through the regression
    command = ["make", "--no-print-directory", "test", f"TEST_ROOTS={manifest}",
               f"BUILD={build}", f"JOBS={args.jobs}", "KNOWN_FAILURES=/dev/null",
               f"TESTS={args.test}.draws*"]
    subprocess.run(command, cwd=ROOT, check=False)

    # Pool the figures of every simulation
    results = []
    for name in names:
        path = os.path.join(build, "tests", name, "sim.log")
        if not os.path.exists(path):
            print(f"draws: {name} left no sim.log")
            sys.exit(1)
        result = read_log(path)
        if result["verdict"] is None:
            print(f"draws: {name} has no verdict line")
            sys.exit(1)
        results.append(result)
    ok = report(merge(results))
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
