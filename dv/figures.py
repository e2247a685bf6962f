#!/usr/bin/env python3
# Performance figures table

import argparse
import os
import re
import sys

# Cycles of each pass and of the marks between them, per type, in the correlated tests
PASSES = [(name, kind) for kind in ("x", "z") for name in ("pass1", "marks", "pass2")]

# Tests and the FIGURE lines that each log must hold, as (name, type)
FIGURES = {
    "top.rate": [("decode", "x"), ("decode", "z"), ("ff_latency", "")],
    "top.rate_cal": [("decode", "x"), ("decode", "z"), ("ff_latency", "")],
    "top.burst": [("queue_peak", ""), ("release", ""), ("throttle_reaction", ""),
                  ("burst_window", "x"), ("burst_window", "z")],
    "top.burst_cal": [("queue_peak", ""), ("release", ""), ("throttle_reaction", ""),
                      ("burst_window", "x"), ("burst_window", "z")],
    "top.burst_cal_worst": [("burst_window", "x"), ("burst_window", "z")],
    "top.rate_corr": [("decode", "x"), ("decode", "z"), ("ff_latency", "")] + PASSES,
    "top.rate_cal_corr": [("decode", "x"), ("decode", "z"), ("ff_latency", "")] + PASSES,
    "top.burst_corr": [("queue_peak", ""), ("release", ""), ("throttle_reaction", ""),
                       ("burst_window", "x"), ("burst_window", "z")] + PASSES,
    "top.burst_cal_corr": [("queue_peak", ""), ("release", ""), ("throttle_reaction", ""),
                           ("burst_window", "x"), ("burst_window", "z")] + PASSES,
    "top.burst_cal_corr_draws": [("burst_draws", "")],
    "top.burst_cal_corr_draws_meas": [("burst_draws", "")],
    "top.rate_cal_corr_draws": [("decode", "x"), ("decode", "z"), ("ff_latency", "")],
    "top.rate_cal_corr_draws_meas": [("decode", "x"), ("decode", "z"), ("ff_latency", "")],
    "top.burst_cal_corr_load": [("burst_draws", "")],
    "top.rate_cal_corr_load": [("decode", "x"), ("decode", "z"), ("ff_latency", "")],
    "top.rate_cal_corr_load_half": [("decode", "x"), ("decode", "z"), ("ff_latency", "")],
    "decoder_budget_1pct": [("decode", "x"), ("growth", "x")],
    "decoder_budget_10pct": [("window", "x"), ("decode", "x"), ("growth", "x")],
    "decoder_budget_10pct_worst": [("window", "x")],
    "decoder_budget_calibrated_1pct": [("decode", "x"), ("growth", "x")],
    "decoder.timing_1pct": [("decode_timing_1", "x"), ("growth", "x")],
    "decoder.timing_10pct": [("decode_timing_10", "z"), ("growth", "z")],
    "root_stream_1pct": [("root_requests", "1pct")],
    "root_stream_10pct_rate": [("root_requests", "10pct_rate")],
}

FIGURE_LINE = re.compile(r"^FIGURE (\S+)((?: \S+=\S+)*)\s*$")
VERDICT_LINE = re.compile(r"^\s*(PASS|FAIL)\b", re.MULTILINE)
COLUMNS = ("Make target", "Figure", "Type", "Measured", "Target", "Met", "Test result")


def number(text):
    return float(text) if "." in text else int(text)


def read_figures(path):
    """FIGURE lines of one log as {(name, type): fields}, and the lines that did not parse.

    A line of one draw of a test that pools several is keyed (name, type, draw), so that
    only the pooled line answers (name, type).
    """
    figures = {}
    problems = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("FIGURE"):
                continue
            match = FIGURE_LINE.match(line.rstrip("\n"))
            if not match:
                problems.append(f"unparsed line: {line.strip()}")
                continue
            fields = dict(item.split("=", 1) for item in match.group(2).split())
            key = (match.group(1), fields.pop("type", ""))
            if "draw" in fields:
                key += (fields.pop("draw"),)
            if key in figures:
                problems.append(f"{key[0]} {key[1]} printed twice")
            figures[key] = fields
    return figures, problems


def describe(name, fields):
    """Measured value and target of one figure, and whether the target is met."""
    if name == "growth":
        measured = (f"{number(fields['nodes_per_cycle']):.2f} nodes a cycle, "
                    f"{number(fields['cycles_per_pass']):.1f} cycles a pass, "
                    f"{fields['passes']} passes")
        return measured, "", None
    if name == "root_requests":
        measured = (f"{number(fields['per_cycle']):.3f} requests a cycle, "
                    f"{number(fields['union_per_cycle']):.3f} over the union runs "
                    f"({fields['windows']} windows)")
        if "target_min" not in fields:
            return measured, "", None
        target = number(fields["target_min"])
        return measured, f"at least {target}", number(fields["union_per_cycle"]) >= target
    if name == "queue_peak":
        rounds = number(fields["rounds"])
        target = number(fields["target_below"])
        return (f"{rounds} rounds (polled {fields['polled']})", f"below {target}",
                rounds < target)
    if name == "release":
        rounds = number(fields["rounds"])
        target = number(fields["target"])
        return f"{rounds:.1f} rounds", f"{target} rounds", rounds <= target
    if name == "burst_draws":
        draws = number(fields["draws"])
        met = number(fields["met"])
        measured = (f"{met} of {draws} draws met, {fields['lost']} lost, peak up to "
                    f"{fields['peak_max']} rounds, release up to {fields['release_max']} rounds")
        target = (f"every draw below {fields['target_peak_below']} rounds and released within "
                  f"{fields['target_release']}")
        return measured, target, met == draws
    if name == "throttle_reaction":
        cycles = number(fields["cycles"])
        target = number(fields["target"])
        allowance = number(fields["allowance"])
        return (f"{cycles} cycles", f"{target} + {allowance} for ingest",
                cycles <= target + allowance)

    count = next(fields[key] for key in ("windows", "responses") if key in fields)
    unit = "responses" if "responses" in fields else "windows"
    measured = (f"mean {number(fields['mean']):.1f}, p99 {fields['p99']}, "
                f"max {fields['max']} ({count} {unit})")
    targets = []
    met = None
    for key, label in (("target_mean", "mean"), ("target_p99", "p99"), ("target_max", "max")):
        if key in fields:
            targets.append(f"{label} {fields[key]}")
            ok = number(fields[label]) <= number(fields[key])
            met = ok if met is None else met and ok
    return measured, ", ".join(targets), met


def table_text(rows):
    widths = [max(len(row[k]) for row in rows + [COLUMNS]) for k in range(len(COLUMNS))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(COLUMNS, widths)).rstrip()]
    lines.append("  ".join("-" * width for width in widths))
    for row in rows:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Collect the performance figures of a build folder.")
    parser.add_argument("--build", default="build")
    parser.add_argument("--out", help="also write the table to this file")
    parser.add_argument("--list", action="store_true",
                        help="print the tests as a TESTS list for make test")
    options = parser.parse_args()
    if options.list:
        print(",".join(FIGURES))
        return 0

    rows = []
    missing = []
    for test, wanted in FIGURES.items():
        path = os.path.join(options.build, "tests", test, "sim.log")
        print(f"figures: {test}: reading {path}", flush=True)
        if not os.path.isfile(path):
            missing.append(f"{test}: no log at {path}")
            continue
        figures, problems = read_figures(path)
        missing += [f"{test}: {problem}" for problem in problems]
        with open(path, encoding="utf-8", errors="replace") as handle:
            verdicts = VERDICT_LINE.findall(handle.read())
        verdict = "FAIL" if "FAIL" in verdicts else "PASS" if verdicts else "none"
        for name, kind in wanted:
            if (name, kind) not in figures:
                missing.append(f"{test}: no FIGURE {name}{' type=' + kind if kind else ''} line")
                continue
            try:
                measured, target, met = describe(name, figures[(name, kind)])
            except (KeyError, ValueError, StopIteration) as error:
                missing.append(f"{test}: FIGURE {name} {kind} lacks a field ({error})")
                continue
            result = "" if met is None else "met" if met else "missed"
            rows.append((f"make test TESTS={test}", name, kind or "-", measured, target or "-",
                         result or "-", verdict))
        print(f"figures: {test}: {len(wanted)} figures wanted, test {verdict}", flush=True)

    if rows:
        text = table_text(rows)
        print()
        print(text)
        if options.out:
            with open(options.out, "w", encoding="utf-8") as handle:
                handle.write(text)
            print(f"figures: table written to {options.out}")
    if missing:
        print("figures: FAIL, these figures are missing:")
        for item in missing:
            print(f"  {item}")
        return 1
    print(f"figures: {len(rows)} figures from {len(FIGURES)} tests")
    return 0


if __name__ == "__main__":
    sys.exit(main())
