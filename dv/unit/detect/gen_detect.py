#!/usr/bin/env python3
# Detection test vectors

import argparse
import os
import random
from collections import deque

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.generator import generate
from ambmodel.geometry import geometry
from ambmodel.instance import InstanceModel

NORMAL = 0
ERASED = 1
FINAL = 2
HOT_WINDOW = 256
LINK_LIMIT = 8
WEIGHT_ERASED = 0
WEIGHT_LEAKED = 1
WEIGHT_NORMAL = 2


def to_hex(bits, width=1):
    value = 0
    for k, bit in enumerate(bits):
        value |= int(bit) << (k * width)
    return f"{value:x}"


def fixed_type(init_basis):
    return TYPE_Z if init_basis == 0 else TYPE_X


def measured_type(basis):
    return TYPE_Z if basis == 0 else TYPE_X


class DetectReference:
    """Detection rules of the interface specification, one experiment at a time."""

    def __init__(self, d, init_basis, threshold):
        self.geom = geometry(d)
        self.d = d
        self.init_basis = init_basis
        self.threshold = threshold
        self.start()

    def start(self):
        n = self.geom.n_anc
        self.previous = [np.zeros(n, np.uint8), np.zeros(n, np.uint8)]
        self.history = [deque(), deque()]
        self.count = [np.zeros(n, np.int64), np.zeros(n, np.int64)]
        self.hot = [np.zeros(n, bool), np.zeros(n, bool)]

    def record(self, rnd, status, basis, synd, data, leak, erase):
        geom = self.geom
        n, n_data = geom.n_anc, geom.n_data
        outputs = []
        for t in (TYPE_X, TYPE_Z):
            raw = 0
            if status == NORMAL:
                syndrome = synd[t]
                events = syndrome ^ self.previous[t]
                self.previous[t] = syndrome.copy()
            elif status == ERASED:
                events = np.zeros(n, np.uint8)
            elif t == measured_type(basis):
                events = geom.syndrome(t, data) ^ self.previous[t]
                raw = int(np.asarray(data) @ geom.logical_mask(basis)) % 2
            else:
                events = np.zeros(n, np.uint8)
            if rnd == 0 and t != fixed_type(self.init_basis):
                events = np.zeros(n, np.uint8)

            hot = np.zeros(n, bool)
            rise = False
            if status != FINAL:
                self.history[t].append(events.astype(np.int64))
                self.count[t] += self.history[t][-1]
                if len(self.history[t]) > HOT_WINDOW:
                    self.count[t] -= self.history[t].popleft()
                hot = self.count[t] > self.threshold
                rise = bool(np.any(hot & ~self.hot[t]))
                self.hot[t] = hot

            weight = np.full(n, WEIGHT_NORMAL, np.uint8)
            if status == ERASED:
                weight[:] = WEIGHT_ERASED
            elif status == NORMAL:
                flags = slice(n_data + t * n, n_data + (t + 1) * n)
                weight[np.asarray(leak[flags]) == 1] = WEIGHT_LEAKED
                weight[np.asarray(erase[flags]) == 1] = WEIGHT_ERASED
                weight[hot] = WEIGHT_ERASED

            data_leak = np.zeros(n_data, np.uint8)
            data_erase = np.zeros(n_data, np.uint8)
            if status == NORMAL:
                data_leak = np.asarray(leak[:n_data], np.uint8)
                data_erase = np.asarray(erase[:n_data], np.uint8)
            outputs.append({
                "status": status,
                "basis": basis,
                "raw": raw,
                "events": events,
                "weight": weight,
                "hot": hot,
                "rise": rise,
                "data_leak": data_leak,
                "data_erase": data_erase,
            })
        return outputs


class Scenario:
    def __init__(self, d, seed, init_basis=0, threshold=128):
        self.d = d
        self.geom = geometry(d)
        self.random = random.Random(seed)
        self.seed = seed
        self.init_basis = init_basis
        self.threshold = threshold
        self.lines = [f"cfg {d} {init_basis} {threshold}"]
        self.expect = []
        self.rises = [0, 0]
        self.records = 0
        self.ref = DetectReference(d, init_basis, threshold)

    def start(self):
        self.lines.append("start")
        self.ref.start()

    def stop(self):
        self.lines.append("stop")

    def send(self, rnd, status, basis=0, synd=None, data=None, leak=None, erase=None,
             abandon=None):
        geom = self.geom
        n, n_data, n_qubits = geom.n_anc, geom.n_data, geom.n_qubits
        synd = synd if synd is not None else [np.zeros(n, np.uint8)] * 2
        data = data if data is not None else np.zeros(n_data, np.uint8)
        leak = leak if leak is not None else np.zeros(n_qubits, np.uint8)
        erase = erase if erase is not None else np.zeros(n_qubits, np.uint8)
        self.lines.append(
            f"rec {rnd:x} {status} {basis} {to_hex(synd[0])} {to_hex(synd[1])} {to_hex(data)} "
            f"{to_hex(leak)} {to_hex(erase)}"
        )
        if abandon:
            self.lines.append(abandon)
            return
        outputs = self.ref.record(rnd, status, basis, synd, data, leak, erase)
        self.records += 1
        for t, out in enumerate(outputs):
            self.expect.append(
                f"out {t} {out['status']} {out['basis']} {out['raw']} {to_hex(out['events'])} "
                f"{to_hex(out['weight'], 2)} {to_hex(out['hot'])} {to_hex(out['data_leak'])} "
                f"{to_hex(out['data_erase'])}"
            )
            self.rises[t] += int(out["rise"])
        return outputs

    def experiment(self, rounds, erased=(), final_basis=0, **options):
        """Send one generated experiment, with the listed rounds replaced by erased records."""
        exp = generate(self.d, rounds, self.seed, init_basis=self.init_basis,
                       final_basis=final_basis, **options)
        self.start()
        events = [[], []]
        for rnd in range(rounds):
            if rnd in erased:
                outputs = self.send(rnd, ERASED)
            else:
                synd = [exp.syndromes[TYPE_X][rnd], exp.syndromes[TYPE_Z][rnd]]
                outputs = self.send(rnd, NORMAL, 0, synd, None, exp.flags["leak"][rnd],
                                    exp.flags["erase"][rnd])
            for t in (TYPE_X, TYPE_Z):
                events[t].append(outputs[t]["events"])
        outputs = self.send(rounds, FINAL, final_basis, None, exp.data_final)
        for t in (TYPE_X, TYPE_Z):
            events[t].append(outputs[t]["events"])
        self.cross_check(exp, erased, events)
        return exp

    def cross_check(self, exp, erased, events):
        """Compare the events with the instance model fed the same rounds as frames."""
        run = longest = 0
        for rnd in range(exp.rounds):
            run = run + 1 if rnd in erased else 0
            longest = max(longest, run)
        if longest > LINK_LIMIT:
            raise SystemExit("gen: an erased run above the link limit cannot be checked")
        model = InstanceModel(self.d, self.init_basis, {"HOT_THRESHOLD": self.threshold})
        frames = [f for f in exp.frames() if f.round not in erased]
        model.feed_frames(frames)
        seen = model.results().experiments[0].events
        for t in (TYPE_X, TYPE_Z):
            for rnd, row in enumerate(events[t]):
                model_round, model_row = seen[t][rnd]
                if model_round != rnd or not np.array_equal(model_row, row):
                    raise SystemExit(f"gen: reference and model disagree, type {t} round {rnd}")
        print(f"gen: events of {len(events[0])} rounds agree with the instance model")

    def write(self, folder):
        self.lines.append("idle 50")
        self.lines.append("end")
        with open(os.path.join(folder, "stim.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(folder, "expect.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(self.expect) + "\n")
            handle.write(f"rise {self.rises[0]} {self.rises[1]}\n")
        print(f"gen: {self.records} records, hot rises X {self.rises[0]} Z {self.rises[1]}")


# Scenarios


def scenario_normal(d, seed):
    s = Scenario(d, seed, init_basis=seed % 2)
    erased = {3, 9, 10, 17}
    s.experiment(30, erased=erased, final_basis=(seed // 2) % 2, density=0.05,
                 leak_rate=0.03, erase_rate=0.03)
    s.experiment(12, erased={0}, final_basis=1 - (seed // 2) % 2, density=0.1)
    return s


def scenario_hot(d, seed):
    s = Scenario(d, seed, init_basis=1, threshold=20)
    stuck = ((TYPE_X, 1), (TYPE_Z, s.geom.n_anc - 2))
    erased = set(range(40, 300, 37))
    s.experiment(300, erased=erased, final_basis=0, density=0.02, stuck=stuck)

    # A second experiment starts with every count at zero
    s.experiment(280, erased={5}, final_basis=1, density=0.02, stuck=stuck[:1],
                 hot=((TYPE_Z, 0, 0.2),))
    return s


def scenario_cool(d, seed):
    # Stop two stuck ancillas early, so their events leave the 256-round window and they cool
    s = Scenario(d, seed, init_basis=0, threshold=20)
    stuck = ((TYPE_X, 2, 0, 40), (TYPE_Z, s.geom.n_anc - 1, 10, 60))
    exp = s.experiment(340, erased={100, 290, 291}, final_basis=0, density=0.01, stuck=stuck)

    # Check that both ancillas rose and fell in the reference, or the test proves nothing
    flags = [s.ref.hot[t] for t in (TYPE_X, TYPE_Z)]
    if s.rises[TYPE_X] == 0 or s.rises[TYPE_Z] == 0 or any(np.any(f) for f in flags):
        raise SystemExit("gen: the stuck ancillas did not both heat and cool")
    print(f"gen: {exp.rounds} rounds, both stuck ancillas heat and cool")
    return s


def scenario_abandon(d, seed):
    s = Scenario(d, seed, init_basis=0, threshold=2)
    exp = generate(d, 10, seed, density=0.1)
    s.start()
    for rnd in range(6):
        s.send(rnd, NORMAL, 0, [exp.syndromes[TYPE_X][rnd], exp.syndromes[TYPE_Z][rnd]])
    s.send(6, NORMAL, 0, [exp.syndromes[TYPE_X][6], exp.syndromes[TYPE_Z][6]], abandon="abandon")
    s.stop()
    s.experiment(20, erased={2}, final_basis=0, density=0.2)

    # A core reset with a record in flight, then a clean experiment
    s.start()
    for rnd in range(4):
        s.send(rnd, NORMAL, 0, [exp.syndromes[TYPE_X][rnd], exp.syndromes[TYPE_Z][rnd]])
    s.send(4, NORMAL, 0, [exp.syndromes[TYPE_X][4], exp.syndromes[TYPE_Z][4]], abandon="reset")
    s.experiment(20, erased={7}, final_basis=1, density=0.2)
    return s


SCENARIOS = {
    "normal": scenario_normal,
    "hot": scenario_hot,
    "cool": scenario_cool,
    "abandon": scenario_abandon,
}


def main():
    parser = argparse.ArgumentParser(description="Write detection stimulus and expected outputs.")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--distance", type=int, default=5)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    options = parser.parse_args()
    print(f"gen: detect {options.scenario} at d = {options.distance}, seed {options.seed}")
    scenario = SCENARIOS[options.scenario](options.distance, options.seed)
    scenario.write(options.out)


if __name__ == "__main__":
    main()
