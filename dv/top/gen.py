#!/usr/bin/env python3
# Top-level test stimulus

import argparse
import os
import sys

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.generator import generate, rates_for_density
from ambmodel.geometry import geometry
from ambmodel.instance import COUNTERS, DEFAULT_REGS, IRQ_DONE, IRQ_FRAME_ERROR, IRQ_HOT, IRQ_LOST
from ambmodel.instance import InstanceModel

# The model takes a frame as arriving one cycle a word after its send cycle, plus
# a few cycles for the readout model's tvalid gaps
WORD_MARGIN = 4

# Writable registers and the values an experiment starts from
CONFIG_DEFAULTS = {
    "ROUND_PERIOD": 80,
    "ROUND_TIMEOUT": 240,
    "START_TIMEOUT": 80000,
    "LINK_LIMIT": 8,
    "WINDOW_BUDGET": 12000,
    "CLUSTER_CAP": 1408,
    "HOT_THRESHOLD": 128,
    "STALL_DEPTH": (160 << 16) | 224,
    "STALL_TIME": 8000,
    "THROTTLE_1": (48 << 16) | 64,
    "THROTTLE_2": (80 << 16) | 96,
    "THROTTLE_3": (112 << 16) | 128,
    "THROTTLE_4": (144 << 16) | 160,
    "GRANT_SPACING_1": 80,
    "GRANT_SPACING_2": 160,
    "GRANT_SPACING_3": 320,
    "GRANT_SPACING_4": 640,
    "RATE": (3 << 16) | 80,
    "IRQ_ENABLE": 0,
}

REGISTERS = {
    "ROUND_PERIOD": 0x020,
    "ROUND_TIMEOUT": 0x024,
    "START_TIMEOUT": 0x028,
    "LINK_LIMIT": 0x02C,
    "WINDOW_BUDGET": 0x030,
    "CLUSTER_CAP": 0x034,
    "HOT_THRESHOLD": 0x038,
    "STALL_DEPTH": 0x03C,
    "STALL_TIME": 0x040,
    "THROTTLE_1": 0x044,
    "THROTTLE_2": 0x048,
    "THROTTLE_3": 0x04C,
    "THROTTLE_4": 0x050,
    "GRANT_SPACING_1": 0x054,
    "GRANT_SPACING_2": 0x058,
    "GRANT_SPACING_3": 0x05C,
    "GRANT_SPACING_4": 0x060,
    "RATE": 0x064,
    "IRQ_ENABLE": 0x0C4,
    "FRAMES_OK": 0x080,
    "CRC_ERRORS": 0x084,
    "LENGTH_ERRORS": 0x088,
    "HEADER_ERRORS": 0x08C,
    "DUPLICATES": 0x090,
    "LATE_FRAMES": 0x094,
    "GAP_ROUNDS": 0x098,
    "TIMEOUT_ROUNDS": 0x09C,
    "WINDOWS": 0x0A0,
    "FF_REQUESTS": 0x0AC,
    "IRQ_STATUS": 0x0C0,
}

# Interrupt bits whose value does not depend on decode timing
IRQ_KNOWN = (1 << IRQ_LOST) | (1 << IRQ_DONE) | (1 << IRQ_FRAME_ERROR) | (1 << IRQ_HOT)


class Experiment:
    """One enable-to-end run of an instance and its expected results."""

    def __init__(self, d, rounds, seed, init_basis=0, final_basis=None, density=0.01, faults=None,
                 link_faults=(), regs=None, extra_faults=None, random_faults=True, **noise):
        self.d = d
        self.init_basis = init_basis
        self.final_basis = init_basis if final_basis is None else final_basis
        self.seed = seed
        self.regs = dict(CONFIG_DEFAULTS)
        self.regs.update(regs or {})
        self.settings = {}
        self.rng = np.random.default_rng(seed + 1000)
        self.link_faults = list(link_faults)
        self.clean_link = not self.link_faults
        self.experiment = generate(d, rounds, seed, init_basis=init_basis,
                                   final_basis=self.final_basis, density=density,
                                   faults=(faults or []) + (extra_faults or []),
                                   random_faults=random_faults, **noise)
        self.frames = self.experiment.frames(link_faults=self.link_faults)
        self.requests = []
        self.model = None

    def frame_index(self, round_number):
        """Position after the first frame that carries the round, for a request."""
        for index, frame in enumerate(self.frames):
            if frame.round == round_number and frame.note in ("round", "final", "late", "delay"):
                return index + 1
        return len(self.frames)

    def request(self, round_number, after_frame, basis=None, raw=None):
        basis = int(self.rng.integers(2)) if basis is None else basis
        raw = int(self.rng.integers(2)) if raw is None else raw
        tag = len(self.requests) & 0xFF
        self.requests.append((after_frame, round_number, basis, raw, tag))

    def run_model(self):
        self.requests.sort(key=lambda request: request[0])
        model_regs = {name: value for name, value in self.regs.items() if name in DEFAULT_REGS}
        model = InstanceModel(self.d, self.init_basis, regs=model_regs)
        model.feed_frames(self.frames, cycle_of=lambda frame: frame.send_cycle + len(frame.words)
                          + WORD_MARGIN)
        for after_frame, round_number, basis, raw, tag in self.requests:
            model.feed_request(round_number, basis, raw, tag, after_frame=after_frame)
        last = max(frame.send_cycle for frame in self.frames) + 100000
        model.advance(last)
        self.model = model.results()
        return self.model

    def check_events(self):
        """On a clean link the model's detection must equal the generator's."""
        if not self.clean_link:
            return
        result = self.model
        for t in (TYPE_X, TYPE_Z):
            expected = self.experiment.detection_events(t)
            for round_number, events in result.events[t]:
                if round_number < len(expected) and not np.array_equal(expected[round_number], events):
                    sys.exit(f"gen: round {round_number} type {t}: model events differ from the generator's")

    def write(self, base):
        result = self.model
        d = self.d
        geom = geometry(d)

        # Frames: send cycle, round, word count, tlast count and positions, words
        with open(base + ".frames", "w") as handle:
            for frame in self.frames:
                fields = [frame.send_cycle, frame.round, len(frame.words), len(frame.last)]
                fields += list(frame.last)
                fields = [str(value) for value in fields]
                fields += [f"{w & 0xFFFFFFFF:08x}" for w in frame.words]
                handle.write(" ".join(fields) + "\n")
        with open(base + ".notes", "w") as handle:
            for index, frame in enumerate(self.frames):
                handle.write(f"{index} round {frame.round} cycle {frame.send_cycle} {frame.note}\n")

        # Requests and their responses
        with open(base + ".req", "w") as handle:
            for after_frame, round_number, basis, raw, tag in self.requests:
                handle.write(f"{after_frame} {round_number} {basis} {raw} {tag}\n")
        with open(base + ".ff", "w") as handle:
            for tag, outcome, status in result.responses:
                handle.write(f"{tag} {outcome} {status}\n")

        # Committed windows
        with open(base + ".trace", "w") as handle:
            for t in (TYPE_X, TYPE_Z):
                for first, count, corrections in result.windows[t]:
                    handle.write(f"W {t} {first} {count} {len(corrections)}\n")
                    for kind, round_number, index in sorted(corrections):
                        handle.write(f"C {kind} {round_number} {index}\n")

        # Detection events and geometry for the syndrome check
        with open(base + ".events", "w") as handle:
            for t in (TYPE_X, TYPE_Z):
                for round_number, events in result.events[t]:
                    mask = 0
                    for a in np.flatnonzero(events):
                        mask |= 1 << int(a)
                    if mask:
                        handle.write(f"{t} {round_number} {mask:x}\n")
        with open(base + ".geom", "w") as handle:
            for t in (TYPE_X, TYPE_Z):
                for a, support in enumerate(geom.support[t]):
                    handle.write(f"{t} {a} {len(support)} {' '.join(str(q) for q in support)}\n")

        # Settings, register writes and expected register values
        settings = {
            "distance": d,
            "init_basis": self.init_basis,
            "final_basis": self.final_basis,
            "final_round": -1,
            "final_valid": 0,
            "expect_lost": sum(1 << cause for cause in result.lost_causes),
            "watchdog": max(frame.send_cycle for frame in self.frames) + 60000,
        }
        for level in range(1, 5):
            settings[f"spacing_{level}"] = self.regs[f"GRANT_SPACING_{level}"]
        if result.done:
            first, count, _ = result.windows[TYPE_X][-1]
            basis, outcome, raw = result.final
            settings.update(final_round=first + count - 1, final_valid=1, final_basis_out=basis,
                            final_outcome=outcome, final_raw=raw)
        settings.update(self.settings)
        irq = sum(1 << bit for bit in result.irq)
        with open(base + ".cfg", "w") as handle:
            for key, value in settings.items():
                handle.write(f"{key} {int(value)}\n")
            for name, value in self.regs.items():
                handle.write(f"write {REGISTERS[name]:03x} {value:08x}\n")
            for name in COUNTERS:
                handle.write(f"check {REGISTERS[name]:03x} {result.counters[name]:08x} ffffffff {name}\n")
            handle.write(f"check {REGISTERS['IRQ_STATUS']:03x} {irq:08x} {IRQ_KNOWN:08x} IRQ_STATUS\n")

    def summary(self):
        result = self.model
        windows = len(result.windows[TYPE_X])
        corrections = sum(len(c) for t in (TYPE_X, TYPE_Z) for _, _, c in result.windows[t])
        causes = ",".join(str(c) for c in sorted(result.lost_causes)) or "none"
        return (f"d={self.d} {len(self.frames)} frames, {windows} windows, {corrections} corrections, "
                f"{len(result.responses)} responses, final {result.final}, lost {causes}")


def spread_requests(exp, per_window=1, old=False):
    """Requests for rounds of each window, issued right after the round's frame."""
    d = exp.d
    final = exp.experiment.final_round
    for first in range(0, final, d):
        for _ in range(per_window):
            round_number = int(exp.rng.integers(first, min(first + d, final)))
            exp.request(round_number, exp.frame_index(round_number))
    if old and final > 400:
        at = exp.frame_index(final - 40)
        exp.request(final - 340, at)
        exp.request(final - 200, at)

    # Requests answered INVALID once the final window commits
    exp.request(final, exp.frame_index(final - 1))
    exp.request(final + 5, len(exp.frames))


def burst_faults(d, first, rounds, density, base_density, seed):
    """Extra faults that raise the event density inside a burst."""
    rng = np.random.default_rng(seed + 2000)
    geom = geometry(d)
    p_data, p_meas = rates_for_density(d, density)
    base_data, base_meas = rates_for_density(d, base_density)
    extra_data = max(p_data - base_data, 0.0)
    extra_meas = max(p_meas - base_meas, 0.0)
    faults = []
    for r in range(first, first + rounds):
        for q in np.flatnonzero(rng.random(geom.n_data) < extra_data):
            faults.append(("data", r, int(q), "XYZ"[int(rng.integers(3))]))
        for t in (TYPE_X, TYPE_Z):
            for a in np.flatnonzero(rng.random(geom.n_anc) < extra_meas):
                faults.append(("meas", r, t, int(a)))
    return faults


# Scenarios

def scenario_clean(args):
    rounds = {3: 20, 5: 30, 7: 41, 9: 45, 11: 60}[args.distance]
    exp = Experiment(args.distance, rounds, args.seed, init_basis=args.basis, density=0.03)
    spread_requests(exp)
    return "plain", [exp]


def scenario_faults(args):
    d = 11
    rng = np.random.default_rng(args.seed)
    geom = geometry(d)
    experiments = []
    for index in range(args.count):
        rounds = int(rng.integers(3 * d, 4 * d))
        faults = []
        for _ in range(int(rng.integers(1, 6))):
            r = int(rng.integers(0, rounds))

            # Place about half of the faults beside a commit boundary
            if rng.random() < 0.5:
                r = min(rounds - 1, max(0, d * int(rng.integers(1, rounds // d)) - 1
                                        + int(rng.integers(0, 2))))
            if rng.random() < 0.6:
                faults.append(("data", r, int(rng.integers(geom.n_data)), "XYZ"[int(rng.integers(3))]))
            else:
                faults.append(("meas", r, int(rng.integers(2)), int(rng.integers(geom.n_anc))))
        exp = Experiment(d, rounds, args.seed * 100 + index, init_basis=args.basis, faults=faults,
                         density=None, random_faults=False)
        spread_requests(exp)
        exp.settings["logical"] = exp.experiment.logical
        exp.settings["gap_percent"] = 5
        exp.fault_text = " ".join(str(f[:4]) for f in faults)
        experiments.append(exp)
    return "plain", experiments


def scenario_rate(args):
    d = 11
    exp = Experiment(d, args.windows * d + 2 * d, args.seed, init_basis=args.basis, density=0.01)
    spread_requests(exp, old=True)
    exp.settings.update(measure=1, target_decode=600, target_ff_p99=800, rsp_stall_percent=0,
                        gap_percent=5)
    return "plain", [exp]


def scenario_link(args):
    d = 5
    experiments = []

    # Frame errors, gaps, duplicates and late frames, with the round timer out of the way
    faults = [("crc", 3), ("truncate", 6), ("no_tlast", 9), ("long", 14), ("header", 17),
              ("gap", 20, 3), ("duplicate", 26), ("late", 30), ("drop", 34),
              ("header", 37, 0xA5010501)]
    exp = Experiment(d, 45, args.seed, init_basis=0, density=0.01, link_faults=faults,
                     regs={"ROUND_TIMEOUT": 1000})
    spread_requests(exp)
    experiments.append(exp)

    # Round timeouts and a late FINAL
    faults = [("delay", r, 210) for r in range(12, 40)]
    faults += [("delay", 40, 490)]
    exp = Experiment(d, 40, args.seed + 1, init_basis=1, density=0.01, link_faults=faults)
    spread_requests(exp)
    experiments.append(exp)

    # A gap beyond LINK_LIMIT loses the link with requests pending
    faults = [("round", 18, 18 + 12)]
    exp = Experiment(d, 30, args.seed + 2, init_basis=0, density=0.01, link_faults=faults)
    spread_requests(exp)
    exp.settings["gap_percent"] = 0
    experiments.append(exp)
    return "plain", experiments


def scenario_core_reset(args):
    experiments = []
    exp = Experiment(11, 60, args.seed, init_basis=0, density=0.01)
    spread_requests(exp)
    exp.settings.update(action=1, action_at=3000, reset_cycles=13, reset_access=1, reset_delay=1)
    experiments.append(exp)
    exp = Experiment(7, 40, args.seed + 1, init_basis=1, density=0.01)
    spread_requests(exp)
    exp.settings.update(action=1, action_at=2500, reset_cycles=200, reset_access=2, reset_delay=6)
    experiments.append(exp)
    exp = Experiment(5, 40, args.seed + 2, init_basis=0, density=0.01)
    spread_requests(exp)
    exp.settings.update(action=1, action_at=1700, reset_cycles=13, reset_access=0)
    experiments.append(exp)
    exp = Experiment(11, 70, args.seed + 3, init_basis=1, density=0.01)
    spread_requests(exp)
    experiments.append(exp)
    return "plain", experiments


def scenario_apb_reset(args):
    exp = Experiment(11, 70, args.seed, init_basis=0, density=0.01, link_faults=[("crc", 2)],
                     regs={"IRQ_ENABLE": 0x3F})
    spread_requests(exp)
    exp.settings.update(action=2, action_at=4000, reset_cycles=5)
    return "plain", [exp]


def burst_experiment(d, start, burst, rounds, density, seed, **options):
    """Experiment whose burst rounds reach the density of detection events asked for.

    Extra faults do not add events linearly, so the burst's rate is raised
    until the measured density is within half a percent.
    """
    target = density
    for _ in range(6):
        extra = burst_faults(d, start, burst, target, 0.01, seed)
        exp = Experiment(d, rounds, seed, density=0.01, extra_faults=extra, **options)
        events = sum(int(exp.experiment.detection_events(t)[start:start + burst].sum())
                     for t in (TYPE_X, TYPE_Z))
        measured = events / (burst * 2 * geometry(d).n_anc)
        if abs(measured - density) < 0.005:
            break
        target = min(target * density / max(measured, 1e-3), 0.5)
    print(f"gen: burst of {burst} rounds at {measured:.3f} detection-event density")
    return exp


def scenario_burst(args):
    d = 11
    start = 4 * d
    rounds = start + args.burst + args.after
    exp = burst_experiment(d, start, args.burst, rounds, args.density, args.seed,
                           init_basis=args.basis, regs={"ROUND_PERIOD": 2000})
    spread_requests(exp)
    # The ports show a frame's last word, not its queue write: allow the ingest budget
    # (CRC 3, detection 10, queue 2 cycles) on top of the monitor's 8 cycles
    exp.settings.update(measure=2, burst_end_round=start + args.burst - 1, throttle_rise=64,
                        throttle_release=48, target_peak=192, target_reaction=8,
                        ingest_allowance=15, target_release=400, gap_percent=5,
                        rsp_stall_percent=0)
    return "plain", [exp]


def scenario_stall(args):
    d = 11
    start = 4 * d
    burst = 60
    rounds = start + burst + 12 * d
    exp = burst_experiment(d, start, burst, rounds, 0.15, args.seed, init_basis=0,
                           regs={"STALL_DEPTH": (24 << 16) | 32})

    # Requests for burst rounds, each issued as its frame arrives
    for r in range(start, start + burst, 3):
        exp.request(r, exp.frame_index(r))
    spread_requests(exp)
    exp.requests.sort(key=lambda request: request[0])
    exp.requests = [(a, r, b, m, k & 0xFF) for k, (a, r, b, m, _) in enumerate(exp.requests)]
    exp.settings.update(measure=3, gap_percent=5)

    # A window that runs past STALL_TIME
    second = burst_experiment(d, start, 20, start + 20 + 4 * d, 0.10, args.seed + 1, init_basis=1,
                              regs={"STALL_TIME": 150})
    spread_requests(second)
    second.settings.update(measure=4, gap_percent=5)
    return "plain", [exp, second]


def scenario_quad(args):
    lanes = {}
    exp = Experiment(11, 160, args.seed, init_basis=0, density=0.01)
    spread_requests(exp)
    lanes[0] = [exp]
    exp = Experiment(7, 220, args.seed + 1, init_basis=1, density=0.01)
    spread_requests(exp)
    lanes[1] = [exp]
    first = Experiment(9, 80, args.seed + 2, init_basis=0, density=0.01)
    spread_requests(first)
    first.settings.update(action=1, action_at=3500, reset_cycles=20, reset_access=1, reset_delay=1)
    second = Experiment(9, 70, args.seed + 3, init_basis=1, density=0.01)
    spread_requests(second)
    lanes[2] = [first, second]
    exp = Experiment(5, 300, args.seed + 4, init_basis=0, density=0.01,
                     link_faults=[("crc", 40), ("duplicate", 90), ("gap", 150, 1)])
    spread_requests(exp)
    lanes[3] = [exp]
    return "quad", lanes


def scenario_flags(args):
    d = 5
    exp = Experiment(d, 300, args.seed, init_basis=1, density=0.01, leak_rate=0.002,
                     erase_rate=0.002, stuck=((TYPE_Z, 3),), hot=((TYPE_X, 2, 0.3),))
    spread_requests(exp)
    return "plain", [exp]


def scenario_lost(args):
    experiments = []

    # A capped cluster that is still odd when growth ends. The model decodes in no
    # time, so the frames after the losing window's launch are held back until the
    # instance has surely finished that window.
    d = 5
    exp = Experiment(d, 40, args.seed, init_basis=0, density=0.05,
                     regs={"CLUSTER_CAP": 2, "ROUND_TIMEOUT": 6000})
    spread_requests(exp)
    exp.run_model()
    launch = len(exp.model.windows[TYPE_X]) * d + 2 * d - 1
    exp.link_faults = [("delay", r, 8000) for r in range(launch + 1, 41)]
    exp.frames = exp.experiment.frames(link_faults=exp.link_faults)
    exp.clean_link = False
    experiments.append(exp)

    # No round before START_TIMEOUT
    exp = Experiment(5, 30, args.seed + 1, init_basis=1, density=0.01,
                     link_faults=[("delay", r, 3000) for r in range(31)],
                     regs={"START_TIMEOUT": 2000})
    spread_requests(exp)
    experiments.append(exp)
    return "plain", experiments


def scenario_registers(args):
    exp = Experiment(3, 20, args.seed, init_basis=1, density=0.03)
    spread_requests(exp)
    exp.settings["register_checks"] = 1
    return "registers", [exp]


SCENARIOS = {
    "clean": scenario_clean,
    "faults": scenario_faults,
    "rate": scenario_rate,
    "link": scenario_link,
    "core_reset": scenario_core_reset,
    "apb_reset": scenario_apb_reset,
    "burst": scenario_burst,
    "stall": scenario_stall,
    "quad": scenario_quad,
    "registers": scenario_registers,
    "flags": scenario_flags,
    "lost": scenario_lost,
}


def write_lane(out, prefix, experiments, scenario, options=None):
    with open(os.path.join(out, prefix + "test.cfg"), "w") as handle:
        handle.write(f"scenario {scenario}\n")
        handle.write(f"experiments {len(experiments)}\n")
        for key, value in (options or {}).items():
            handle.write(f"{key} {value}\n")
    for index, exp in enumerate(experiments):
        exp.run_model()
        exp.check_events()
        if "logical" in exp.settings and exp.model.final is not None:
            if exp.model.final[1] != exp.settings["logical"]:
                print(f"gen: {prefix}e{index}: the model decodes a logical error "
                      f"({getattr(exp, 'fault_text', '')})")
        exp.write(os.path.join(out, f"{prefix}e{index}"))
        print(f"gen: {prefix}e{index}: {exp.summary()}")
        if hasattr(exp, "fault_text"):
            print(f"gen: {prefix}e{index}: faults {exp.fault_text}")


def main():
    parser = argparse.ArgumentParser(description="Write the stimulus and expected results of a top-level test.")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    parser.add_argument("--distance", type=int, default=11)
    parser.add_argument("--basis", type=int, default=0)
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--windows", type=int, default=200)
    parser.add_argument("--burst", type=int, default=40)
    parser.add_argument("--after", type=int, default=460)
    parser.add_argument("--density", type=float, default=0.10)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    print(f"gen: scenario {args.scenario}, seed {args.seed}")
    kind, experiments = SCENARIOS[args.scenario](args)
    if kind == "quad":
        for lane, lane_experiments in experiments.items():
            write_lane(args.out, f"i{lane}_", lane_experiments, "plain")
    elif kind == "registers":
        write_lane(args.out, "", experiments, kind, {"enable_during_init": 1})
    else:
        write_lane(args.out, "", experiments, kind)
    print("gen: done")


if __name__ == "__main__":
    main()
