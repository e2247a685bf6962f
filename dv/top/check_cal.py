#!/usr/bin/env python3
# Calibration table checker

import argparse
import os
import pickle
import sys

from ambmodel import TYPE_X, TYPE_Z

from gen import MARKS_APPLIED, MARKS_OVERFLOW, replay

KIND_MARKER = 2
GENERATIONS = 16


class Experiment:
    def __init__(self, number, d):
        self.number = number
        self.d = d
        self.enable_generation = None
        self.applies = []
        self.entries = [[], []]
        self.windows = [[], []]
        self.responses = []
        self.arrivals = {}
        self.final = None
        self.reset = False


def model_marks(result, window, t):
    """Marker bits {OVERFLOW, APPLIED} of a window and type in the model's correlated run."""
    if window >= len(result.correlation) or result.correlation[window][t] is None:
        return 0
    entry = result.correlation[window][t]
    return (MARKS_APPLIED if entry.applied else 0) | (MARKS_OVERFLOW if entry.overflow else 0)


class Checker:
    def __init__(self, folder):
        self.folder = folder
        self.errors = 0
        self.experiments = []
        self.binding = {0: 0}
        self.last = 0

    def error(self, text):
        self.errors += 1
        if self.errors <= 200:
            print(f"ERROR check_cal: {text}")

    # Read the dump, binding each generation to the table of its APPLY

    def read_dump(self, path):
        current = None
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields:
                    continue
                tag, values = fields[0], [int(value) for value in fields[1:]]
                if tag == "X":
                    current = Experiment(values[0], values[1])
                    self.experiments.append(current)
                elif tag == "R":
                    self.binding = {0: 0}
                    self.last = 0
                    if current is not None:
                        current.reset = True
                elif tag == "A":
                    cycle, table, enabled = values
                    self.last = (self.last + 1) % GENERATIONS
                    self.binding[self.last] = table
                    if current is not None:
                        current.applies.append([cycle, enabled, self.last, None])
                elif tag == "W":
                    pass
                elif current is None:
                    self.error(f"{path}:{number}: {tag} line before the first experiment")
                elif tag == "P":
                    if current.applies:
                        current.applies[-1][3] = values[0]
                elif tag == "L":
                    current.arrivals[values[0]] = values[1]
                elif tag == "N":
                    current.enable_generation = values[1]
                elif tag == "E":
                    self.take(current, values)
                elif tag == "F":
                    current.responses.append(tuple(values[:3]))
                elif tag == "O":
                    current.final = values[0]
                elif tag == "D":
                    pass
                else:
                    self.error(f"{path}:{number}: unparsed line {line.strip()}")

    def take(self, exp, values):
        t, kind, round_number, index, generation, cycle, marks = values
        if kind != KIND_MARKER:
            exp.entries[t].append((kind, round_number, index))
            return
        table = self.binding.get(generation)
        if table is None:
            self.error(f"e{exp.number} type {t} window {len(exp.windows[t])}: generation "
                       f"{generation} was never applied")
        exp.windows[t].append({"first": round_number, "count": index, "generation": generation,
                               "table": table, "cycle": cycle, "marks": marks,
                               "entries": set(exp.entries[t])})
        if len(exp.entries[t]) != len(set(exp.entries[t])):
            self.error(f"e{exp.number} type {t} window {len(exp.windows[t]) - 1}: repeated entry")
        exp.entries[t] = []

    # Generations step by one at window boundaries, each step after an APPLY

    def check_generations(self, exp):
        windows = min(len(exp.windows[TYPE_X]), len(exp.windows[TYPE_Z]))
        if len(exp.windows[TYPE_X]) != len(exp.windows[TYPE_Z]):
            self.error(f"e{exp.number}: {len(exp.windows[TYPE_X])} X and "
                       f"{len(exp.windows[TYPE_Z])} Z windows")
        for t in (TYPE_X, TYPE_Z):
            if exp.entries[t]:
                self.error(f"e{exp.number} type {t}: {len(exp.entries[t])} entries after the last marker")
        if exp.enable_generation is None:
            if windows:
                self.error(f"e{exp.number}: windows without an enable")
            return
        current = exp.enable_generation
        waiting = [apply for apply in exp.applies if apply[1]]
        step_window = {}
        steps = 0
        for j in range(windows):
            x, z = exp.windows[TYPE_X][j], exp.windows[TYPE_Z][j]
            if x["generation"] != z["generation"]:
                self.error(f"e{exp.number} window {j}: X marker generation {x['generation']}, "
                           f"Z marker generation {z['generation']}")
            generation = x["generation"]
            marker = min(x["cycle"], z["cycle"])
            if generation == current:
                continue
            issued = [apply for apply in waiting if apply[0] < marker]
            if generation != (current + 1) % GENERATIONS or not issued:
                self.error(f"e{exp.number} window {j}: generation {generation} after {current}, "
                           f"with {len(issued)} APPLY writes waiting")
            elif issued:
                waiting.remove(issued[0])
                step_window[id(issued[0])] = j
            current = generation
            steps += 1

        # A window launches only after the frame of its last round has arrived, so it
        # commits after that. An APPLY performed before then is copied at that commit at
        # the latest, and the next window carries its generation.
        d = exp.d
        bounded = 0
        for apply in exp.applies:
            _, enabled, _, done = apply
            if not enabled or done is None:
                continue
            bound = None
            for j in range(windows - 1):
                window = exp.windows[TYPE_X][j]
                arrival = exp.arrivals.get(window["first"] + 2 * d - 1)
                if window["count"] == d and arrival is not None and arrival > done:
                    bound = j
                    break
            if bound is None:
                continue
            bounded += 1
            taken = step_window.get(id(apply))
            if taken is None or taken > bound + 1:
                self.error(f"e{exp.number}: APPLY performed by cycle {done} before window {bound} "
                           f"could launch, but its generation first appears in window {taken}")
        print(f"check_cal: e{exp.number}: {windows} windows, generation {exp.enable_generation} "
              f"at enable, {steps} steps, {len(exp.applies)} APPLY writes, "
              f"{bounded} of them with a latest window")

    # Replay the model with the table that each window's marker names

    def check_model(self, exp, tables):
        path = os.path.join(self.folder, f"e{exp.number}.spec")
        if not os.path.exists(path):
            self.error(f"e{exp.number}: no {os.path.basename(path)}")
            return 0
        with open(path, "rb") as handle:
            spec = pickle.load(handle)
        order = [window["table"] for window in exp.windows[TYPE_X]]

        def table_of_window(index):
            if not order:
                return tables[0]
            number = order[min(index, len(order) - 1)]
            return tables[number if number is not None else 0]

        result = replay(spec, table_of_window)
        compared = 0
        for t in (TYPE_X, TYPE_Z):
            expected = result.windows[t]
            seen = exp.windows[t]
            if spec["cut"]:
                if len(seen) > len(expected):
                    self.error(f"e{exp.number} type {t}: {len(seen)} windows before the reset, "
                               f"the model has {len(expected)}")
            elif len(seen) != len(expected):
                self.error(f"e{exp.number} type {t}: {len(seen)} windows, the model has {len(expected)}")
            for j, (window, (first, count, corrections)) in enumerate(zip(seen, expected)):
                want = {tuple(int(v) for v in c) for c in corrections}
                if (window["first"], window["count"]) != (first, count):
                    self.error(f"e{exp.number} type {t} window {j}: rounds {window['first']} count "
                               f"{window['count']}, the model has {first} count {count}")
                missing = sorted(want - window["entries"])
                extra = sorted(window["entries"] - want)
                if missing or extra:
                    self.error(f"e{exp.number} type {t} window {j} (generation {window['generation']}, "
                               f"table {window['table']}): missing {missing[:6]}, unexpected {extra[:6]}")
                marks = model_marks(result, j, t) if spec.get("correlate") else 0
                if window["marks"] != marks:
                    self.error(f"e{exp.number} type {t} window {j}: mark bits {window['marks']:02b}, "
                               f"the model has {marks:02b}")
                compared += 1
        if spec["cut"]:
            return compared

        # Feed-forward responses and the final outcome follow from the same corrections
        want = [tuple(int(v) for v in response) for response in result.responses]
        if exp.responses != want:
            wrong = [k for k, (a, b) in enumerate(zip(exp.responses, want)) if a != b]
            self.error(f"e{exp.number}: {len(exp.responses)} responses, the model has {len(want)}, "
                       f"first difference at {wrong[0] if wrong else min(len(want), len(exp.responses))}")
        if exp.final is None:
            self.error(f"e{exp.number}: FINAL_OUTCOME was not read")
        elif result.final is not None:
            basis, outcome, raw = result.final
            value = 1 | (basis << 1) | (outcome << 2) | (raw << 3)
            if exp.final & 0xF != value:
                self.error(f"e{exp.number}: FINAL_OUTCOME 0x{exp.final:x}, the model gives 0x{value:x}")
        elif exp.final & 1:
            self.error(f"e{exp.number}: FINAL_OUTCOME valid, the model has no final commit")
        return compared


def main():
    parser = argparse.ArgumentParser(description="Check the calibrated windows of a top-level test.")
    parser.add_argument("folder")
    args = parser.parse_args()
    checker = Checker(args.folder)

    dump = os.path.join(args.folder, "calib.dump")
    tables_path = os.path.join(args.folder, "tables.pkl")
    for path in (dump, tables_path):
        if not os.path.exists(path):
            print(f"ERROR check_cal: {path} is missing")
            print("FAIL check_cal")
            return 1
    with open(tables_path, "rb") as handle:
        tables = pickle.load(handle)
    checker.read_dump(dump)

    specs = sorted(name for name in os.listdir(args.folder) if name.endswith(".spec"))
    if len(checker.experiments) != len(specs):
        checker.error(f"{len(checker.experiments)} experiments in the dump, {len(specs)} generated")
    compared = 0
    for exp in checker.experiments:
        checker.check_generations(exp)
        compared += checker.check_model(exp, tables)
    print(f"check_cal: {compared} windows compared with the model")
    if compared == 0:
        checker.error("no window was compared")
    if checker.errors:
        print(f"FAIL check_cal: {checker.errors} errors")
        return 1
    print("PASS check_cal")
    return 0


if __name__ == "__main__":
    sys.exit(main())
