#!/usr/bin/env python3
# Top-level test stimulus

import argparse
import os
import pickle
import sys

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel import correlate as correlation
from ambmodel.correlate import MARK_LIST_SIZE
from ambmodel.calib import (calibrated_table, random_table, reset_table, spread_rates,
                            table_from_rates, with_correlated)
from ambmodel.generator import ROUND_CYCLES, event_probability, generate, rates_for_density
from ambmodel.geometry import geometry
from ambmodel.instance import DEFAULT_REGS, IRQ_DONE, IRQ_FRAME_ERROR, IRQ_HOT, IRQ_LOST
from ambmodel.instance import LOST_BUDGET, LOST_CAPPED, LOST_OVERFLOW, InstanceModel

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
    "CONFIG": 0x008,
    "COMMIT_ROUND": 0x018,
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
    "MARK_OVERFLOWS": 0x0B0,
    "IRQ_STATUS": 0x0C0,
}

# Interrupt bits whose value does not depend on decode timing
IRQ_KNOWN = (1 << IRQ_LOST) | (1 << IRQ_DONE) | (1 << IRQ_FRAME_ERROR) | (1 << IRQ_HOT)

# Requests issued once the final window has committed, written as frame -1
AFTER_FINAL = 1 << 30

# Feed-forward status values
FF_LOST = 1

# CONFIG fields
CONFIG_BASIS_SHIFT = 4
CONFIG_CORRELATE_SHIFT = 5

# Position of TABLE_CORR among the table words
TABLE_CORR_WORD = 47

# Marker bits of correlated decoding, applied at the bottom
MARKS_APPLIED = 1
MARKS_OVERFLOW = 2

# Attempts at a draw or a burst inside its band of events, and the seed steps between them
BAND_ATTEMPTS = 20
DRAW_SEED_STEP = 1000003
BURST_SEED_STEP = 100003

# Counters that a clean link leaves at zero
ERROR_COUNTERS = ("CRC_ERRORS", "LENGTH_ERRORS", "HEADER_ERRORS", "DUPLICATES", "LATE_FRAMES",
                  "GAP_ROUNDS", "TIMEOUT_ROUNDS")


class Experiment:
    """One enable-to-end run of an instance and its expected results."""

    def __init__(self, d, rounds, seed, init_basis=0, final_basis=None, density=0.01, faults=None,
                 link_faults=(), regs=None, extra_faults=None, random_faults=True, tag_base=0,
                 correlate=False, **noise):
        self.d = d
        self.correlate = correlate
        self.check_config = correlate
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
        self.tag_base = tag_base
        self.controls = []
        self.model = None

        # Calibration: the table and generation of each window (the last entry holds
        # for every later window), the table actions, and whether the copy point is
        # decided at run time so that only the checker can compare the windows
        self.book = None
        self.window_tables = [0]
        self.window_gens = [0]
        self.actions = []
        self.deferred = False
        self.cut = False

        # Overrides where the model has no decode timing
        self.all_lost = False
        self.expected_windows = True
        self.expected_lost = None
        self.checks = None

    def frame_index(self, round_number):
        """Position after the first frame that carries the round, for a request."""
        for index, frame in enumerate(self.frames):
            if frame.round == round_number and frame.note in ("round", "final", "late", "delay"):
                return index + 1
        return len(self.frames)

    def request(self, round_number, after_frame, basis=None, raw=None):
        basis = int(self.rng.integers(2)) if basis is None else basis
        raw = int(self.rng.integers(2)) if raw is None else raw
        tag = (self.tag_base + len(self.requests)) & 0xFF
        self.requests.append((after_frame, round_number, basis, raw, tag))

    def window_generation(self, window):
        return self.window_gens[min(window, len(self.window_gens) - 1)]

    def table_of_window(self, window):
        number = self.window_tables[min(window, len(self.window_tables) - 1)]
        return self.book.tables[number] if self.book else reset_table()

    def spec(self):
        """What the checker needs to replay the model with other tables."""
        self.requests.sort(key=lambda request: request[0])
        return {"d": self.d, "init_basis": self.init_basis, "frames": self.frames,
                "requests": self.requests, "controls": self.controls,
                "regs": {name: value for name, value in self.regs.items() if name in DEFAULT_REGS},
                "cut": self.cut, "correlate": self.correlate}

    def run_model(self):
        self.model = replay(self.spec(), self.table_of_window)
        return self.model

    def config_value(self):
        return (self.d | self.init_basis << CONFIG_BASIS_SHIFT
                | int(self.correlate) << CONFIG_CORRELATE_SHIFT)

    def window_marks(self, window, t):
        """Marker bits of one committed window and type."""
        if not self.correlate or window >= len(self.model.correlation):
            return 0
        passes = self.model.correlation[window][t]
        if passes is None:
            return 0
        return (MARKS_APPLIED if passes.applied else 0) | (MARKS_OVERFLOW if passes.overflow else 0)

    def action(self, when, value, name, *args):
        args = list(args) + [0] * (3 - len(args))
        self.actions.append((when, value, name, *args))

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

        # Table actions and the replay spec for the checker
        with open(base + ".actions", "w") as handle:
            for when, value, name, *args in self.actions:
                handle.write(f"{when} {value} {name} {' '.join(str(a) for a in args)}\n")
        if self.book is not None:
            with open(base + ".spec", "wb") as handle:
                pickle.dump(self.spec(), handle)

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
                after_frame = -1 if after_frame == AFTER_FINAL else after_frame
                handle.write(f"{after_frame} {round_number} {basis} {raw} {tag}\n")
        responses = result.responses
        if self.all_lost:
            responses = [(tag, 0, FF_LOST) for _, _, _, _, tag in self.requests]
        with open(base + ".ff", "w") as handle:
            for tag, outcome, status in responses:
                handle.write(f"{tag} {outcome} {status}\n")

        # Committed windows
        with open(base + ".trace", "w") as handle:
            for t in (TYPE_X, TYPE_Z) if self.expected_windows else ():
                for window, (first, count, corrections) in enumerate(result.windows[t]):
                    generation = self.window_generation(window)
                    marks = self.window_marks(window, t)
                    handle.write(f"W {t} {first} {count} {len(corrections)} {generation} {marks}\n")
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
            "watchdog": max((frame.send_cycle for frame in self.frames), default=0) + 60000,
            "commit_round": -1 if result.commit_round is None else result.commit_round,
        }
        if self.expected_lost is not None:
            settings["expect_lost"] = self.expected_lost
        for level in range(1, 5):
            settings[f"spacing_{level}"] = self.regs[f"GRANT_SPACING_{level}"]
        if result.done:
            first, count, _ = result.windows[TYPE_X][-1]
            basis, outcome, raw = result.final
            settings.update(final_round=first + count - 1, final_valid=1, final_basis_out=basis,
                            final_outcome=outcome, final_raw=raw)
        if self.deferred:
            settings["deferred"] = 1
        if self.correlate:
            settings["correlate"] = 1
        settings.update(self.settings)
        irq = sum(1 << bit for bit in result.irq)
        with open(base + ".cfg", "w") as handle:
            for key, value in settings.items():
                handle.write(f"{key} {int(value)}\n")
            for name, value in self.regs.items():
                handle.write(f"write {REGISTERS[name]:03x} {value:08x}\n")
            if self.checks is not None:
                for name, value, mask in self.checks:
                    handle.write(f"check {REGISTERS[name]:03x} {value:08x} {mask:08x} {name}\n")
                return
            for name, value in result.counters.items():
                handle.write(f"check {REGISTERS[name]:03x} {value:08x} ffffffff {name}\n")
            if self.check_config:
                handle.write(f"check {REGISTERS['CONFIG']:03x} {self.config_value():08x} ffffffff CONFIG\n")
            handle.write(f"check {REGISTERS['IRQ_STATUS']:03x} {irq:08x} {IRQ_KNOWN:08x} IRQ_STATUS\n")

    def lost_by_timing(self, cause, windows):
        """Expect a patch loss that the model cannot time.

        Every request must then be answered LOST, only the deterministic
        counters are checked, and the model's windows are kept only when the
        instance may commit a prefix of them before the loss.
        """
        self.expected_lost = 1 << cause
        self.all_lost = True
        self.expected_windows = windows
        self.checks = [(name, 0, 0xFFFFFFFF) for name in ERROR_COUNTERS]
        known = (1 << IRQ_LOST) | (1 << IRQ_DONE) | (1 << IRQ_FRAME_ERROR)
        self.checks.append(("IRQ_STATUS", 1 << IRQ_LOST, known))
        self.settings.update(lost_checks=1, final_valid=0, final_round=-1)

    def summary(self):
        result = self.model
        windows = len(result.windows[TYPE_X])
        corrections = sum(len(c) for t in (TYPE_X, TYPE_Z) for _, _, c in result.windows[t])
        causes = ",".join(str(c) for c in sorted(result.lost_causes)) or "none"
        return (f"d={self.d} {len(self.frames)} frames, {windows} windows, {corrections} corrections, "
                f"{len(result.responses)} responses, final {result.final}, lost {causes}")


def replay(spec, table_of_window):
    """Model results of one experiment with the table of each window."""
    model = InstanceModel(spec["d"], spec["init_basis"], regs=spec["regs"], tables=table_of_window,
                          correlate=spec.get("correlate", False))
    frames = spec["frames"]
    model.feed_frames(frames, cycle_of=lambda frame: frame.send_cycle + len(frame.words)
                      + WORD_MARGIN)
    for after_frame, round_number, basis, raw, tag in spec["requests"]:
        model.feed_request(round_number, basis, raw, tag, after_frame=min(after_frame, len(frames)))
    for kind, after_frame in spec["controls"]:
        if kind == "disable":
            model.disable(after_frame=after_frame)
    last = max((frame.send_cycle for frame in frames), default=0) + 100000
    model.advance(last)
    return model.results()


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


def rates_at_ratio(d, density, meas_ratio):
    """Data and measurement rates for a density of events, measurement at meas_ratio of data."""
    if meas_ratio == 0.5:
        return rates_for_density(d, density)
    low, high = 0.0, 0.5
    for _ in range(60):
        mid = (low + high) / 2
        if event_probability(d, mid, meas_ratio * mid) < density:
            low = mid
        else:
            high = mid
    return low, meas_ratio * low


def burst_faults(d, first, rounds, density, base_density, seed, meas_ratio=0.5, rate=None):
    """Extra faults that raise the event density inside a burst.

    With rate given, every data qubit takes depolarizing faults at rate and every
    ancilla measurement faults at meas_ratio times rate, whatever the density.
    """
    rng = np.random.default_rng(seed + 2000)
    geom = geometry(d)
    if rate is None:
        p_data, p_meas = rates_at_ratio(d, density, meas_ratio)
        base_data, base_meas = rates_at_ratio(d, base_density, meas_ratio)
        extra_data = max(p_data - base_data, 0.0)
        extra_meas = max(p_meas - base_meas, 0.0)
    else:
        extra_data, extra_meas = rate, meas_ratio * rate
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


def mission_noise(d, correlate, p_data=None, p_meas=None, density=0.01):
    """Noise options of the mission load. With correlation on, every data fault is drawn
    as a depolarizing one."""
    if p_data is None:
        if not correlate:
            return {"density": density}
        p_data, p_meas = rates_for_density(d, density)
    if not correlate:
        return {"density": None, "p_data": p_data, "p_meas": p_meas}
    return {"density": None, "p_data": 0.0, "p_meas": p_meas, "p_depol": p_data, "correlate": True}


def scenario_rate(args):
    d = 11
    exp = Experiment(d, args.windows * d + 2 * d, args.seed, init_basis=args.basis,
                     **mission_noise(d, args.correlate))
    exp.passes_report = args.correlate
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


def burst_experiment(d, start, burst, rounds, density, seed, meas_ratio=0.5, **options):
    """Experiment whose burst rounds reach the density of detection events asked for.

    Extra faults do not add events linearly, so the burst's rate is raised
    until the measured density is within half a percent.
    """
    target = density
    for _ in range(6):
        extra = burst_faults(d, start, burst, target, 0.01, seed, meas_ratio)
        base = None if "p_data" in options else 0.01
        exp = Experiment(d, rounds, seed, density=base, extra_faults=extra, **options)
        events = sum(int(exp.experiment.detection_events(t)[start:start + burst].sum())
                     for t in (TYPE_X, TYPE_Z))
        measured = events / (burst * 2 * geometry(d).n_anc)
        if abs(measured - density) < 0.005:
            break
        target = min(target * density / max(measured, 1e-3), 0.5)
    print(f"gen: burst of {burst} rounds at {measured:.3f} detection-event density")
    return exp


def banded_burst_experiment(d, start, burst, rounds, rate, band, seed, meas_ratio, **options):
    """Experiment whose burst adds faults at a fixed rate, drawn again until its burst
    rounds hold a density of detection events inside band.

    Each new attempt takes the seed of the attempt before plus BURST_SEED_STEP, so the
    rates of the draw stay and only its faults change.
    """
    fault_seed = seed
    for attempt in range(BAND_ATTEMPTS):
        extra = burst_faults(d, start, burst, None, None, fault_seed, meas_ratio, rate=rate)
        exp = Experiment(d, rounds, fault_seed, density=None, extra_faults=extra, **options)
        measured = event_density(exp, start, start + burst - 1)
        print(f"gen: attempt {attempt}, fault seed {fault_seed}: burst of {burst} rounds at "
              f"{100 * measured:.2f}% events")
        if inside(measured, band):
            return exp
        fault_seed += BURST_SEED_STEP
    sys.exit(f"gen: no burst inside {100 * band[0]:.1f} to {100 * band[1]:.1f}% events in "
             f"{BAND_ATTEMPTS} attempts from seed {seed}")


def attempt_seeds(seed, band):
    """Seeds of a draw: its own and, where its events must hold a band, derived ones to
    draw its rates and faults again while they leave it."""
    return [seed + attempt * DRAW_SEED_STEP for attempt in range(BAND_ATTEMPTS if band else 1)]


def inside(density, band):
    return band is None or band[0] <= density <= band[1]


def check_density(what, density, band):
    """Stop the generator when a draw's measured events leave the load's band."""
    if not inside(density, band):
        sys.exit(f"gen: {what} at {100 * density:.2f}% events, outside "
                 f"{100 * band[0]:.2f} to {100 * band[1]:.2f}%")


def scenario_burst(args):
    d = 11
    start = 4 * d
    rounds = start + args.burst + args.after
    noise = mission_noise(d, args.correlate)
    noise.pop("density")
    exp = burst_experiment(d, start, args.burst, rounds, args.density, args.seed,
                           init_basis=args.basis,
                           regs={"ROUND_PERIOD": 2000, "THROTTLE_1": (24 << 16) | 32}, **noise)
    exp.passes_report = args.correlate
    spread_requests(exp)
    # Set level 1 low enough that the burst crosses it, because the peak alone may stay
    # below the reset threshold. The ports show a frame's last word, not its queue write,
    # so allow the ingest budget (CRC 3, detection 10, queue 2 cycles) on top of the
    # monitor's 8 cycles.
    exp.settings.update(measure=2, burst_start_round=start, burst_end_round=start + args.burst - 1,
                        throttle_rise=32, throttle_release=24, target_peak=192,
                        target_reaction=8, ingest_allowance=15, target_release=400,
                        gap_percent=5, rsp_stall_percent=0)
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


def scenario_history(args):
    d = 5
    rounds = 300
    exp = Experiment(d, rounds, args.seed, init_basis=1, density=0.01)
    spread_requests(exp)

    # Late in the run, round 10 has left the history and round 100 has not
    at = exp.frame_index(rounds - 1)
    exp.request(10, at)
    exp.request(100, at)

    # Once the last committed round is the FINAL round, the history ends exactly at F - 255
    exp.request(rounds - 256, AFTER_FINAL)
    exp.request(rounds - 255, AFTER_FINAL)
    exp.request(rounds - 1, AFTER_FINAL)
    exp.request(rounds, AFTER_FINAL)
    exp.settings["no_backlog_stall"] = 1
    return "plain", [exp]


def scenario_disable(args):
    d = 5
    sent = 32

    # Stop the frames after round 31 and disable with requests still waiting.
    # The raised round timeout keeps the idle link from inserting erased rounds.
    first = Experiment(d, 60, args.seed, init_basis=0, density=0.01,
                       regs={"ROUND_TIMEOUT": 50000})
    first.frames = first.frames[:sent]
    first.request(3, 6)
    first.request(12, 20)
    first.request(40, 25)
    first.request(10, 28)
    first.request(28, sent)
    first.controls.append(("disable", sent))
    first.settings.update(action=3, gap_percent=5)

    # A request beyond the FINAL round heads the queue of the next experiment
    second = Experiment(d, 30, args.seed + 1, init_basis=1, density=0.02, tag_base=0x80)
    final = second.experiment.final_round
    second.request(final + 40, 2)
    spread_requests(second)
    second.request(final - 2, AFTER_FINAL)
    return "plain", [first, second]


def scenario_hot_reconfig(args):
    stuck = 2
    first = Experiment(11, 280, args.seed, init_basis=0, density=0.003,
                       stuck=((TYPE_X, stuck),), regs={"HOT_THRESHOLD": 16})
    spread_requests(first)

    # A Z error on a boundary qubit of the same ancilla index at d = 3. If the old
    # history made the ancilla hot, its time-like edges would carry the defect
    # to the top instead of the boundary edge.
    geom = geometry(3)
    qubit = min(geom.boundary_qubits[TYPE_X][stuck])
    second = Experiment(3, 24, args.seed + 1, init_basis=0, density=None, random_faults=False,
                        faults=[("data", 7, qubit, "Z"), ("data", 15, 4, "X")],
                        regs={"HOT_THRESHOLD": 16})
    spread_requests(second)
    second.run_model()
    if (0, 7, qubit) not in second.model.corrections(TYPE_X):
        sys.exit(f"gen: the d = 3 run does not correct qubit {qubit} in round 7 by its boundary edge")
    return "plain", [first, second]


def scenario_lost_top(args):
    d = 11

    # Window k ends on round kd + 2d - 1. Dropping that frame for k = 1 and 3 fuses
    # the whole top layer to B at load, and a lone defect just below it must join B
    # through a cluster that has passed CLUSTER_CAP.
    tops = [1 * d + 2 * d - 1, 3 * d + 2 * d - 1]
    faults = [("meas", tops[0] - 1, TYPE_Z, 20), ("meas", tops[1] - 1, TYPE_X, 30),
              ("data", tops[1] - 3, 60, "Y")]
    exp = Experiment(d, 66, args.seed, init_basis=0, density=None, random_faults=False,
                     faults=faults, link_faults=[("drop", r) for r in tops],
                     regs={"CLUSTER_CAP": 3})
    spread_requests(exp)
    exp.settings["gap_percent"] = 0
    exp.run_model()
    if exp.model.lost_causes:
        sys.exit("gen: the model loses the patch under the low cluster cap")
    return "plain", [exp]


def scenario_dead_link(args):
    experiments = []

    # No frame at all: NO_LINK until START_TIMEOUT, then patch lost
    exp = Experiment(5, 30, args.seed, init_basis=0, density=0.01, regs={"START_TIMEOUT": 3000})
    exp.frames = []
    exp.request(3, 0)
    exp.settings.update(measure=5, start_timeout=3000)
    experiments.append(exp)

    # A link that starts late but inside START_TIMEOUT
    rounds = 30
    exp = Experiment(5, rounds, args.seed + 1, init_basis=1, density=0.01,
                     link_faults=[("delay", r, 1500) for r in range(rounds + 1)],
                     regs={"START_TIMEOUT": 3000})
    spread_requests(exp)
    exp.settings.update(measure=5, start_timeout=3000)
    experiments.append(exp)
    return "plain", experiments


def scenario_lost_budget(args):
    d = 11

    # Window 0 must finish within 20 cycles of its launch, which a window with
    # about 40 defects per type cannot do. No window commits, so every request is LOST.
    exp = Experiment(d, 60, args.seed, init_basis=0, density=0.03, regs={"WINDOW_BUDGET": 20})
    exp.request(2, 3)
    exp.request(5, 30)
    exp.request(1, len(exp.frames))
    exp.lost_by_timing(LOST_BUDGET, windows=False)
    exp.checks += [("WINDOWS", 0, 0xFFFFFFFF), ("COMMIT_ROUND", 0xFFFFFFFF, 0xFFFFFFFF)]
    exp.settings["min_frames_ok"] = 2 * d

    clean = Experiment(d, 40, args.seed + 1, init_basis=1, density=0.01)
    spread_requests(clean)
    return "plain", [exp, clean]


def scenario_lost_overflow(args):
    d = 11

    # Frames back to back at 8% events arrive far faster than windows of that
    # density decode, so the queue fills to 256 rounds. The windows committed
    # before the loss must be a prefix of the model's.
    exp = Experiment(d, 420, args.seed, init_basis=0, density=0.08,
                     regs={"WINDOW_BUDGET": 0xFFFF, "STALL_TIME": 0xFFFF})
    exp.frames = exp.experiment.frames(period=0)
    exp.request(100000, 2)
    exp.request(3, 40)
    exp.request(7, len(exp.frames))
    exp.lost_by_timing(LOST_OVERFLOW, windows=True)
    exp.settings.update(windows_prefix=1, min_windows=1, overflow_checks=1, gap_percent=0,
                        rsp_stall_percent=0)

    clean = Experiment(d, 40, args.seed + 1, init_basis=0, density=0.01)
    spread_requests(clean)
    return "plain", [exp, clean]


def scenario_buffer_loss(args):
    experiments = []

    # d = 7: window 1 buffers rounds 14 to 20. Round 16 is dropped and filled as
    # erased, with a data error in it and a measurement error just before. A
    # measurement error in round 13 and a data-error pair in rounds 20 and 21
    # form clusters across the commit boundaries of windows 1 and 2.
    d = 7
    geom = geometry(d)
    shared = geom.support[TYPE_Z][10]
    faults = [("data", 16, 24, "Y"), ("meas", 15, TYPE_X, 9), ("meas", 13, TYPE_Z, 5),
              ("data", 20, shared[0], "X"), ("data", 21, shared[1], "X")]
    exp = Experiment(d, 40, args.seed, init_basis=0, density=0.01, faults=faults,
                     link_faults=[("drop", 16)])
    spread_requests(exp)
    exp.settings["gap_percent"] = 5
    experiments.append(exp)

    # d = 11: round 15 lost in the buffer of window 0, faults on both sides of
    # the boundaries at rounds 10/11 and 21/22
    d = 11
    geom = geometry(d)
    shared = geom.support[TYPE_X][25]
    faults = [("data", 15, 50, "Z"), ("meas", 10, TYPE_X, 33), ("meas", 21, TYPE_Z, 12),
              ("data", 21, shared[0], "Z"), ("data", 22, shared[1], "Z")]
    exp = Experiment(d, 50, args.seed + 1, init_basis=1, density=0.01, faults=faults,
                     link_faults=[("drop", 15)])
    spread_requests(exp)
    exp.settings["gap_percent"] = 5
    experiments.append(exp)

    # Check that committed time-like corrections reach the carried defects
    for exp in experiments:
        exp.run_model()
        carried = [int(vector.sum()) for t in (TYPE_X, TYPE_Z) for vector in exp.model.carried[t]]
        if not any(carried):
            sys.exit(f"gen: d = {exp.d}: no correction crosses a commit boundary")
    return "plain", experiments


def scenario_final_early(args):
    d = args.distance
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    experiments = []
    for final_round in (0, 1, 2):
        for init_basis in (0, 1):
            for final_basis in (0, 1):
                # Put an error on a data qubit just before the data measurement, where only
                # the measured type sees it, and a measurement error below it
                qubit = int(rng.integers(geom.n_data))
                faults = [("data", final_round, qubit, "X" if final_basis == 0 else "Z")]
                if final_round > 0:
                    faults.append(("meas", int(rng.integers(final_round)), int(rng.integers(2)),
                                   int(rng.integers(geom.n_anc))))
                exp = Experiment(d, final_round, args.seed * 100 + len(experiments),
                                 init_basis=init_basis, final_basis=final_basis, density=0.05,
                                 faults=faults, tag_base=16 * len(experiments))

                # Ask for every round up to F in both bases, before and after the final commit
                for basis in (0, 1):
                    exp.request(final_round + 3, 0, basis=basis)
                    for round_number in range(final_round + 1):
                        exp.request(round_number, exp.frame_index(round_number), basis=basis)
                        exp.request(round_number, AFTER_FINAL, basis=basis)
                exp.fault_text = " ".join(str(fault) for fault in faults)
                experiments.append(exp)

    # Check that the windows exercise corrections, or the test shows little
    corrections = 0
    for exp in experiments:
        exp.run_model()
        corrections += sum(len(c) for t in (TYPE_X, TYPE_Z) for _, _, c in exp.model.windows[t])
        if not exp.model.done:
            sys.exit(f"gen: the final window at round {exp.experiment.final_round} does not commit")
    if corrections == 0:
        sys.exit("gen: no final window commits a correction")
    return "plain", experiments


def scenario_trace_disable(args):
    d = args.distance
    final = args.window < 0
    correlate = args.correlate

    # Pick a window with enough corrections to make its trace last, and for a normal
    # window a carried defect that the next pass must not see
    for attempt in range(50):
        seed = args.seed + 100 * attempt
        if final:
            exp = Experiment(d, 3 * d + 2, seed, init_basis=1, final_basis=0, density=0.2,
                             correlate=correlate)
            exp.run_model()
            window = len(exp.model.windows[TYPE_X]) - 1
            first = exp.model.windows[TYPE_X][window][0]
            exp.request(first + 1, exp.frame_index(first + 1))
            exp.request(exp.experiment.final_round + 20, exp.frame_index(first + 2))
        else:
            # Frames up to the window's launch round, and none after it
            window = args.window
            launch = window * d + 2 * d - 1
            exp = Experiment(d, 40, seed, init_basis=0, density=0.12, regs={"ROUND_TIMEOUT": 50000},
                             correlate=correlate)
            exp.frames = exp.frames[:launch + 1]
            exp.request(window * d + 2, exp.frame_index(window * d + 2))
            exp.request(launch + 20, exp.frame_index(window * d + 3))
            exp.controls.append(("disable", launch + 1))
        exp.run_model()
        windows = [exp.model.windows[t] for t in (TYPE_X, TYPE_Z)]
        sizes = [len(windows[t][window][2]) for t in (TYPE_X, TYPE_Z) if len(windows[t]) > window]
        carried = [int(exp.model.carried[t][window].sum()) for t in (TYPE_X, TYPE_Z)
                   if len(exp.model.carried[t]) > window]
        if len(sizes) == 2 and min(sizes) >= (4 if final else 6) and (final or any(carried)):
            break
    else:
        sys.exit("gen: no seed gives the disabled window enough corrections")
    print(f"gen: seed {seed}, window {window}{' (final)' if final else ''} commits {sizes} "
          f"corrections and carries {carried}")
    exp.settings.update(action=4, disable_window=window, commit_request=0, lost_allowed=1, tinj=0,
                        gap_percent=0, rsp_stall_percent=0, drain_cycles=600)

    # A full experiment after the sweep
    clean = Experiment(d, 30, args.seed + 1, init_basis=1, density=0.03, correlate=correlate)
    spread_requests(clean)
    return "trace_disable", [exp, clean]

# Calibrated weights

class TableBook:
    """Numbered calibration tables of one test, table 0 being the reset table."""

    def __init__(self):
        self.tables = [reset_table()]

    def add(self, table):
        self.tables.append(table)
        return len(self.tables) - 1

    def write(self, out, prefix=""):
        with open(os.path.join(out, prefix + "tables"), "w") as handle:
            for number, table in enumerate(self.tables):
                words = table.register_words() + [table.correlated_word()]
                words = " ".join(f"{value:08x}" for _, value in words)
                handle.write(f"T {number} {words}\n")
        with open(os.path.join(out, prefix + "tables.pkl"), "wb") as handle:
            pickle.dump(self.tables, handle)


def static_table(exp, book, number, generation):
    """Every window of the experiment decodes with one table and generation."""
    exp.book = book
    exp.window_tables = [number]
    exp.window_gens = [generation]


def two_boundary_ancillas(geom, t):
    return [a for a in range(geom.n_anc) if len(geom.boundary_qubits[t][a]) == 2]


def feature_table(geom, rng, init_basis, final_basis, rounds, faults, features):
    """Random table with the cases the weight rule singles out, and faults that reach them.

    Weights 0 and 15 on data and time entries, leaked qubits at odd and even
    weights, both cases of a leaked canonical boundary qubit (its halved weight
    above and below the other boundary qubit's), and a cheap DOWN edge of the
    first layer of the type with an open bottom.
    """
    table = random_table(geom, rng)
    data_of = {TYPE_X: table.x_data, TYPE_Z: table.z_data}
    pauli_of = {TYPE_X: "Z", TYPE_Z: "X"}
    picks = rng.permutation(geom.n_data)
    table.x_data[picks[0]] = 0
    table.z_data[picks[1]] = 15
    table.x_data[picks[2]] = 15
    table.z_data[picks[3]] = 0
    features["weight 0"] = [(TYPE_X, picks[0], 2), (TYPE_Z, picks[3], 2)]
    features["weight 15"] = [(TYPE_Z, picks[1], 5), (TYPE_X, picks[2], 5)]
    table.time[int(rng.integers(2 * geom.n_anc))] = 0
    table.time[int(rng.integers(2 * geom.n_anc))] = 15
    for q in picks[:4]:
        faults.append(("data", int(rng.integers(1, rounds)), int(q), "XYZ"[int(rng.integers(3))]))

    # Leaked qubits at even and odd weights, with an error beside the flag
    for q, weight in ((picks[4], 6), (picks[5], 7), (picks[6], 12), (picks[7], 3)):
        table.x_data[q] = weight
        table.z_data[q] = weight
        r = int(rng.integers(1, rounds))
        faults += [("leak", r, int(q)), ("data", r, int(q), "XYZ"[int(rng.integers(3))])]

    # Rounding the halved odd weights down would match the next lower even weight
    features["leaked odd weight"] = [(t, q, w - 1) for q, w in ((picks[5], 7), (picks[7], 3))
                                     for t in (TYPE_X, TYPE_Z)]

    # Both cases of a leaked canonical boundary qubit, on two ancillas of each type
    for t in (TYPE_X, TYPE_Z):
        candidates = rng.permutation(two_boundary_ancillas(geom, t))
        if len(candidates) < 2:
            sys.exit(f"gen: d = {geom.d} has fewer than two ancillas of type {t} with two boundary qubits")
        for a, weights in zip(candidates[:2], ((14, 5), (4, 14))):
            low, high = sorted(geom.boundary_qubits[t][int(a)])
            data_of[t][low], data_of[t][high] = weights

            # A slot that ignored the other qubit, or the leakage of the canonical one, would
            # take weight 7 or 4 here
            if weights == (14, 5):
                features.setdefault("leaked boundary 14 and 5", []).append((t, high, 15))
            else:
                features.setdefault("leaked boundary 4 and 14", []).append((t, low, 8))
            r = int(rng.integers(1, rounds))
            faults += [("leak", r, low), ("data", r, high, pauli_of[t])]

    # A measurement error in round 0 of the open-bottom type goes down to B
    open_type = 1 - (TYPE_Z if init_basis == 0 else TYPE_X)
    a = int(rng.integers(geom.n_anc))
    table.time[open_type * geom.n_anc + a] = 1
    faults.append(("meas", 0, open_type, a))
    features["first DOWN edge"] = [("time", open_type * geom.n_anc + a, 12)]

    # A data error just before the final data measurement
    final_pauli = "X" if final_basis == 0 else "Z"
    faults.append(("data", rounds, int(picks[8]), final_pauli))
    return table


def check_features(experiments):
    """Stop unless every case of the weight rule changes the decode of some experiment.

    Each feature lists table entries and a changed weight. Decoding again with the
    changed weight must give other corrections in at least one experiment, or the
    case would pass with a design that gets it wrong.
    """
    shown = {}
    for exp in experiments:
        base = [sorted(c) for t in (TYPE_X, TYPE_Z) for _, _, c in exp.model.windows[t]]
        for name, entries in exp.features.items():
            for kind, index, weight in entries:
                table = exp.table_of_window(0).copy()
                target = table.time if kind == "time" else table.data(kind)
                target[int(index)] = weight
                result = replay(exp.spec(), lambda window: table)
                changed = [sorted(c) for t in (TYPE_X, TYPE_Z) for _, _, c in result.windows[t]]
                shown[name] = shown.get(name, 0) + (changed != base)
    for name, count in shown.items():
        print(f"gen: {name}: changes the decode in {count} cases")
        if count == 0:
            sys.exit(f"gen: no experiment depends on {name}")


def scenario_cal_random(args):
    d = args.distance
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    rounds = {3: 30, 5: 40, 7: 50, 9: 50, 11: 50}[d]
    experiments = []
    generation = 0
    for index in range(3):
        init_basis = index % 2
        final_basis = int(rng.integers(2))
        faults = []
        features = {}
        table = feature_table(geom, rng, init_basis, final_basis, rounds, faults, features)
        number = book.add(table)

        # Hot and stuck ancillas, flags, and an erased round from a dropped frame
        hot_type = int(rng.integers(2))
        exp = Experiment(d, rounds, args.seed * 10 + index, init_basis=init_basis,
                         final_basis=final_basis, density=0.03, faults=faults,
                         leak_rate=0.01, erase_rate=0.005,
                         hot=((hot_type, int(rng.integers(geom.n_anc)), 0.3),),
                         stuck=((1 - hot_type, int(rng.integers(geom.n_anc))),),
                         link_faults=[("drop", int(rng.integers(3, rounds - 2)))],
                         regs={"HOT_THRESHOLD": 8}, tag_base=64 * index)
        spread_requests(exp)

        # Write the table while disabled. The second experiment sets ENABLE and APPLY in
        # one write, the others copy at once with APPLY alone.
        exp.action("start", 0, "table", number)
        if index == 1:
            exp.settings["enable_ctrl"] = 5
        else:
            exp.action("start", 0, "apply")
            exp.action("start", 0, "status", -2, 0)
        generation += 1
        exp.action("start", 0, "shadow")
        static_table(exp, book, number, generation)
        exp.features = features
        exp.run_model()
        experiments.append(exp)
    check_features(experiments)
    return "calibration", experiments


def scenario_cal_apply_traffic(args):
    d = 5
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    rounds = 400
    qubit = 17

    # Errors on the qubit whose weight moves between 0 and 6
    faults = [("data", r, qubit, "XYZ"[int(rng.integers(3))]) for r in range(3, rounds, 5)]
    exp = Experiment(d, rounds, args.seed, init_basis=0, density=0.06, faults=faults)
    spread_requests(exp)

    # Random tables, so that most windows decode differently with the next one, and
    # qubit 17 at 0 in every other one. There are enough of them for the generation to
    # wrap from 15 to 0.
    tables = []
    for k in range(18):
        table = random_table(geom, rng, low=1)
        weight = 0 if k % 2 == 0 else 6
        table.x_data[qubit] = weight
        table.z_data[qubit] = weight
        tables.append(book.add(table))

    # The first table while disabled, the others at random frames under traffic
    exp.action("start", 0, "table", tables[0])
    exp.action("start", 0, "apply")
    frame = 12
    for number in tables[1:]:
        frame += int(rng.integers(12, 22))
        exp.action("frame", frame, "idle")
        exp.action("frame", frame, "wait", int(rng.integers(80)))
        exp.action("frame", frame, "table", number)
        exp.action("frame", frame, "apply")
    exp.action("final", 0, "idle")
    exp.action("final", 0, "status", len(tables) % 16, 0)
    if frame >= rounds - 10:
        sys.exit("gen: the APPLY schedule runs past the frames")
    exp.book = book
    exp.window_tables = [tables[0]]
    exp.window_gens = [1]
    exp.deferred = True
    exp.settings["gap_percent"] = 5
    return "calibration", [exp]


def scenario_cal_pending(args):
    d = 5
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    first = book.add(random_table(geom, rng))
    second = book.add(random_table(geom, rng))
    third = book.add(random_table(geom, rng))

    # Hold round 2d-1 back, so that no window launches or commits while the copy is pending
    hold = 2 * d - 1
    rounds = 40
    exp = Experiment(d, rounds, args.seed, init_basis=1, density=0.04,
                     link_faults=[("delay", r, 6000) for r in range(hold, rounds + 1)],
                     regs={"ROUND_TIMEOUT": 50000})
    spread_requests(exp)

    # Byte strobes and reserved bits while disabled
    exp.action("start", 0, "table", first)
    exp.action("start", 0, "strobe", second, 3, 0x5)
    exp.action("start", 0, "strobe", second, 3, 0xA)
    exp.action("start", 0, "strobe", second, 33, 0x0)
    exp.action("start", 0, "reserved", 15)
    exp.action("start", 0, "reserved", 31)
    exp.action("start", 0, "table", first)
    exp.action("start", 0, "apply")
    exp.action("start", 0, "status", 1, 0)

    # APPLY while enabled, then shadow writes while it is pending
    exp.action("frame", hold, "wait", 200)
    exp.action("frame", hold, "table", second)
    exp.action("frame", hold, "apply")
    exp.action("frame", hold, "status", 1, 1)
    for word, strobes in ((5, 0xF), (20, 0x3), (40, 0xF), (15, 0xF)):
        exp.action("frame", hold, "refused", third, word, strobes)
    exp.action("frame", hold, "repeat")
    exp.action("frame", hold, "status", 1, 1)
    exp.action("frame", hold, "shadow")
    exp.action("frame", hold, "wait", 1000)
    exp.action("frame", hold, "status", 1, 1)

    # Window 0 commits with the first table and takes the copy
    exp.action("window", 1, "status", 2, 0)
    exp.action("window", 1, "table", third)
    exp.action("window", 1, "shadow")
    exp.action("end", 0, "apply")
    exp.action("end", 0, "status", 3, 0)
    exp.action("end", 0, "shadow")
    exp.book = book
    exp.window_tables = [first, second]
    exp.window_gens = [1, 2]
    exp.settings.update(gap_percent=0)

    # The next experiment starts with the third table
    after = Experiment(d, 30, args.seed + 1, init_basis=0, density=0.03)
    spread_requests(after)
    static_table(after, book, third, 3)
    return "calibration", [exp, after]


def scenario_cal_distance(args):
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    experiments = []

    # Tables filled for d = 11, so that an expansion on the wrong geometry shows
    full = geometry(11)

    # d = 11 to 9 while disabled: table and APPLY first, CONFIG after
    number = book.add(random_table(full, rng, low=1))
    exp = Experiment(9, 40, args.seed, init_basis=0, density=0.03)
    spread_requests(exp)
    exp.settings["initial_distance"] = 11
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "apply")
    exp.action("start", 0, "config", 9, 0)
    static_table(exp, book, number, 1)
    experiments.append(exp)

    # CONFIG right after APPLY, inside the expansion that the copy started
    number = book.add(random_table(full, rng, low=1))
    exp = Experiment(7, 40, args.seed + 1, init_basis=1, density=0.03)
    spread_requests(exp)
    exp.settings["initial_distance"] = 9
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "apply")
    exp.action("start", 0, "config", 7, 1)
    static_table(exp, book, number, 2)
    experiments.append(exp)

    # CONFIG right after an enable: taken after a quick disable inside the expansion
    # that the enable started, then refused inside the next one while enabled. ENABLE
    # and APPLY together then start the experiment with the new table.
    number = book.add(random_table(full, rng, low=1))
    exp = Experiment(5, 40, args.seed + 2, init_basis=0, density=0.03)
    spread_requests(exp)
    exp.settings["initial_distance"] = 7
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "ctrl", 1)
    exp.action("start", 0, "ctrl", 0)
    exp.action("start", 0, "config", 5, 0)
    exp.action("start", 0, "ctrl", 1)
    exp.action("start", 0, "config", 3, 0, 1)
    exp.action("start", 0, "ctrl", 0)
    exp.settings["enable_ctrl"] = 5
    static_table(exp, book, number, 3)
    experiments.append(exp)

    # Back to d = 11 with a CONFIG right after the enable-and-APPLY of a quick start
    number = book.add(random_table(full, rng, low=1))
    exp = Experiment(11, 40, args.seed + 3, init_basis=1, density=0.02)
    spread_requests(exp)
    exp.settings["initial_distance"] = 5
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "ctrl", 5)
    exp.action("start", 0, "ctrl", 0)
    exp.action("start", 0, "config", 11, 1)
    static_table(exp, book, number, 4)
    experiments.append(exp)
    return "calibration", experiments


def perturbed(table, geom, rng, count=4):
    """Copy of a table with a few random entries changed, so that few words need writing."""
    table = table.copy()
    for _ in range(count):
        q = int(rng.integers(geom.n_data))
        table.x_data[q] = int(rng.integers(16))
        table.z_data[q] = int(rng.integers(16))
    table.time[int(rng.integers(2 * geom.n_anc))] = int(rng.integers(16))
    return table


def scenario_cal_modes(args):
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    geom = geometry(7)
    base = random_table(geom, rng, low=1)
    tables = [book.add(perturbed(base, geom, rng)) for _ in range(6)]
    experiments = []

    # APPLY under traffic, then one after the final commit, which waits for the disable
    exp = Experiment(5, 60, args.seed, init_basis=0, density=0.03)
    spread_requests(exp)
    exp.action("start", 0, "table", tables[0])
    exp.action("start", 0, "apply")
    exp.action("window", 3, "idle")
    exp.action("window", 3, "table", tables[1])
    exp.action("window", 3, "apply")
    exp.action("final", 0, "idle")
    exp.action("final", 0, "status", 2, 0)
    exp.action("final", 0, "table", tables[2])
    exp.action("final", 0, "apply")
    exp.action("final", 0, "status", 2, 1)
    exp.action("final", 0, "wait", 2000)
    exp.action("final", 0, "status", 2, 1)
    exp.action("end", 0, "status", 3, 0)
    exp.book = book
    exp.window_tables = [tables[0]]
    exp.window_gens = [1]
    exp.deferred = True
    experiments.append(exp)

    # The copy taken at the disable decodes the next experiment
    exp = Experiment(5, 30, args.seed + 1, init_basis=1, density=0.03)
    spread_requests(exp)
    static_table(exp, book, tables[2], 3)
    experiments.append(exp)

    # Patch lost at START_TIMEOUT, where an APPLY stays pending until the disable
    exp = Experiment(5, 30, args.seed + 2, init_basis=1, density=0.01,
                     link_faults=[("delay", r, 3000) for r in range(31)],
                     regs={"START_TIMEOUT": 2000})
    spread_requests(exp)
    exp.action("lost", 0, "table", tables[3])
    exp.action("lost", 0, "apply")
    exp.action("lost", 0, "status", 3, 1)
    exp.action("lost", 0, "wait", 1500)
    exp.action("lost", 0, "status", 3, 1)
    exp.action("end", 0, "status", 4, 0)

    # A core reset returns both copies to the reset table and the generation to 0
    exp.action("end", 0, "table", tables[4])
    exp.action("end", 0, "apply")
    exp.action("end", 0, "status", 5, 0)
    exp.action("end", 0, "table", tables[5])
    exp.action("end", 0, "reset", 16)
    exp.action("end", 0, "status", 0, 0)
    static_table(exp, book, tables[3], 4)
    experiments.append(exp)

    # A core reset under traffic just after an APPLY, which cuts the experiment
    exp = Experiment(7, 40, args.seed + 3, init_basis=0, density=0.02)
    spread_requests(exp)
    exp.action("start", 0, "table", tables[0])
    exp.action("start", 0, "apply")
    exp.action("frame", 14, "table", tables[1])
    exp.action("frame", 14, "apply")
    exp.settings.update(action=1, action_at=1700, reset_cycles=20, reset_access=0)
    exp.book = book
    exp.window_tables = [tables[0]]
    exp.window_gens = [1]
    exp.deferred = True
    exp.cut = True
    experiments.append(exp)

    # After the reset every marker names generation 0 and the traces are those of the reset table
    exp = Experiment(3, 30, args.seed + 4, init_basis=1, density=0.03)
    spread_requests(exp)
    exp.action("start", 0, "status", 0, 0)
    exp.action("start", 0, "shadow")
    static_table(exp, book, 0, 0)
    experiments.append(exp)
    return "calibration", experiments


def calibrated_rates(d, density, seed):
    """Per-qubit rates spread over a decade around the density's rates, and their table.

    The table has the scale of the interface specification's example (S = 2).
    """
    geom = geometry(d)
    rng = np.random.default_rng(seed + 3000)
    p_data, _ = rates_for_density(d, density)
    table, data_rates, meas_rates = calibrated_table(geom, p_data, rng)
    weights = np.concatenate([table.x_data[:geom.n_data], table.time[:2 * geom.n_anc]])
    print(f"gen: per-qubit rates, data {data_rates.min():.4f} to {data_rates.max():.4f}, "
          f"measurement {meas_rates.min():.4f} to {meas_rates.max():.4f}, "
          f"weights {weights.min()} to {weights.max()}")
    return data_rates, meas_rates, table


def report_passes(exp):
    """Print the model's growth passes per window and type."""
    for t, label in ((TYPE_X, "x"), (TYPE_Z, "z")):
        passes = np.array([stats[t]["passes"] for stats in exp.model.window_stats if t in stats])
        rounds = np.array([stats[t]["growth_rounds"] for stats in exp.model.window_stats
                           if t in stats])
        if passes.size == 0:
            continue
        print(f"METRIC model_passes_{label}_mean {passes.mean():.2f} passes per window, "
              f"p99 {np.percentile(passes, 99):.0f}, max {passes.max()}, "
              f"unit rounds mean {rounds.mean():.2f} max {rounds.max()}")
        if not exp.correlate:
            continue

        # Growth passes of each decode pass and the marks of the type's list
        entries = [passes[t] for passes in exp.model.correlation if passes[t] is not None]
        for number, label_pass in ((0, "first"), (1, "second")):
            values = np.array([entry.passes[number] for entry in entries])
            print(f"METRIC model_{label_pass}_pass_{label}_mean {values.mean():.2f} growth passes, "
                  f"p99 {np.percentile(values, 99):.0f}, max {values.max()}")
        marks = np.array([len(entry.marks) for entry in entries])
        applied = sum(entry.applied for entry in entries)
        print(f"METRIC model_marks_{label}_mean {marks.mean():.2f} marks per window, "
              f"p99 {np.percentile(marks, 99):.0f}, max {marks.max()}, "
              f"applied in {applied} of {len(entries)} windows")


def scenario_rate_cal(args):
    d = 11
    book = TableBook()
    data_rates, meas_rates, table = calibrated_rates(d, 0.01, args.seed)
    exp = Experiment(d, args.windows * d + 2 * d, args.seed, init_basis=args.basis,
                     **mission_noise(d, args.correlate, data_rates, meas_rates))
    spread_requests(exp, old=True)
    exp.settings.update(measure=1, target_decode=600, target_ff_p99=800, rsp_stall_percent=0,
                        gap_percent=5)
    number = book.add(table)
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "apply")
    static_table(exp, book, number, 1)
    exp.passes_report = True
    return "calibration", [exp]


def scenario_burst_cal(args):
    d = 11
    start = 4 * d
    rounds = start + args.burst + args.after
    book = TableBook()
    data_rates, meas_rates, table = calibrated_rates(d, 0.01, args.seed)
    noise = mission_noise(d, args.correlate, data_rates, meas_rates)
    noise.pop("density")
    exp = burst_experiment(d, start, args.burst, rounds, args.density, args.seed,
                           init_basis=args.basis,
                           regs={"ROUND_PERIOD": 2000, "THROTTLE_1": (24 << 16) | 32}, **noise)
    spread_requests(exp)
    exp.settings.update(measure=2, burst_start_round=start, burst_end_round=start + args.burst - 1,
                        throttle_rise=32, throttle_release=24, target_peak=192,
                        target_reaction=8, ingest_allowance=15, target_release=400,
                        gap_percent=5, rsp_stall_percent=0)
    number = book.add(table)
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "apply")
    static_table(exp, book, number, 1)
    exp.passes_report = True
    return "calibration", [exp]


def draw_table(exp, book, table):
    """Write a draw's table before the enable and APPLY it with the enable, in one CTRL write.

    Every APPLY of the test steps the generation, which wraps from 15 to 0.
    """
    number = book.add(table)
    exp.action("start", 0, "table", number)
    exp.settings["enable_ctrl"] = 5
    static_table(exp, book, number, number & 0xF)


def draw_rates(d, seed, data_mean, meas_mean):
    """Per-qubit rates of one draw and their table (S = 2).

    The data rates have mean data_mean, or the 1% load's rate if 0, and the measurement
    rates mean meas_mean, or half the data rate if 0, both spread log-uniformly over a decade.
    """
    geom = geometry(d)
    rng = np.random.default_rng(seed + 3000)
    rate = data_mean if data_mean > 0 else rates_for_density(d, 0.01)[0]
    data_rates, meas_rates = spread_rates(geom, rate, rng)
    if meas_mean > 0:
        meas_rates = meas_rates * (2.0 * meas_mean / rate)
    table = table_from_rates(geom, data_rates, meas_rates, 2.0)
    weights = np.concatenate([table.x_data[:geom.n_data], table.time[:2 * geom.n_anc]])
    print(f"gen: per-qubit rates, data mean {data_rates.mean():.4f} ({data_rates.min():.4f} to "
          f"{data_rates.max():.4f}), measurement mean {meas_rates.mean():.4f} "
          f"({meas_rates.min():.4f} to {meas_rates.max():.4f}), weights {weights.min()} to "
          f"{weights.max()}")
    return data_rates, meas_rates, table


def event_density(exp, first, last):
    """Share of stabilizers of both types that flip per round, over rounds first to last."""
    events = sum(int(exp.experiment.detection_events(t)[first:last + 1].sum())
                 for t in (TYPE_X, TYPE_Z))
    return events / ((last - first + 1) * 2 * geometry(exp.d).n_anc)


def check_period(exp, gap_percent):
    """With no gaps asked for, every round's frame must start exactly one round after the last."""
    if gap_percent:
        return
    starts = [frame.send_cycle for frame in exp.frames]
    if any(later - earlier != ROUND_CYCLES for earlier, later in zip(starts, starts[1:])):
        sys.exit("gen: frames are not exactly one round apart")
    longest = max(len(frame.words) for frame in exp.frames)
    if longest >= ROUND_CYCLES:
        sys.exit(f"gen: a frame of {longest} words does not fit in a round")


def scenario_burst_cal_draws(args):
    d = 11
    rounds = args.start + args.burst + args.after
    book = TableBook()
    experiments = []
    for draw in range(args.first_draw, args.first_draw + args.draws):
        for seed in attempt_seeds(args.seed + draw, args.event_band):
            print(f"gen: draw {draw}, seed {seed}")
            data_rates, meas_rates, table = draw_rates(d, seed, args.data_mean, args.meas_mean)
            noise = mission_noise(d, True, data_rates, meas_rates)
            noise.pop("density")
            options = dict(init_basis=draw % 2, tag_base=64 * (draw % 4),
                           regs={"ROUND_PERIOD": 4000, "THROTTLE_1": (24 << 16) | 32}, **noise)
            if args.burst_rate > 0:
                exp = banded_burst_experiment(d, args.start, args.burst, rounds, args.burst_rate,
                                              args.burst_band, seed, args.burst_meas_ratio,
                                              **options)
            else:
                exp = burst_experiment(d, args.start, args.burst, rounds, args.density, seed,
                                       meas_ratio=args.burst_meas_ratio, **options)

            # Count the events outside the burst and in it
            final = exp.experiment.final_round
            before = event_density(exp, 1, args.start - 1)
            after = event_density(exp, args.start + args.burst, final - 1)
            burst = event_density(exp, args.start, args.start + args.burst - 1)
            outside = ((args.start - 1) * before + (final - args.start - args.burst) * after) / (
                final - 1 - args.burst)
            print(f"gen: {100 * before:.2f}% events before the burst, {100 * after:.2f}% after "
                  f"it, {100 * outside:.2f}% outside it, {100 * burst:.2f}% in it")
            if inside(outside, args.event_band):
                break
        check_density(f"draw {draw} outside the burst", outside, args.event_band)
        if args.burst_rate > 0:
            check_density(f"draw {draw} in the burst", burst, args.burst_band)

        spread_requests(exp)
        exp.settings.update(measure=2, draw=draw, burst_start_round=args.start,
                            burst_end_round=args.start + args.burst - 1, throttle_rise=32,
                            throttle_release=24, target_peak=192, target_reaction=8,
                            ingest_allowance=15, target_release=400,
                            gap_percent=args.gap_percent, rsp_stall_percent=0)
        check_period(exp, args.gap_percent)
        draw_table(exp, book, table)
        experiments.append(exp)
    experiments[-1].settings["draws_summary"] = 1
    return "calibration", experiments


def scenario_rate_cal_draws(args):
    d = 11
    book = TableBook()
    experiments = []
    for draw in range(args.first_draw, args.first_draw + args.draws):
        for seed in attempt_seeds(args.seed + draw, args.event_band):
            print(f"gen: draw {draw}, seed {seed}")
            data_rates, meas_rates, table = draw_rates(d, seed, args.data_mean, args.meas_mean)
            exp = Experiment(d, args.windows * d, seed, init_basis=draw % 2,
                             tag_base=64 * (draw % 4),
                             **mission_noise(d, True, data_rates, meas_rates))
            density = event_density(exp, 1, exp.experiment.final_round - 1)
            print(f"gen: {100 * density:.2f}% events a round")
            if inside(density, args.event_band):
                break
        check_density(f"draw {draw}", density, args.event_band)

        spread_requests(exp)
        exp.settings.update(measure=1, draw=draw, pool=1, target_decode=600, target_ff_p99=800,
                            rsp_stall_percent=0, gap_percent=args.gap_percent)
        check_period(exp, args.gap_percent)
        draw_table(exp, book, table)
        exp.passes_report = True
        experiments.append(exp)
    experiments[-1].settings["draws_summary"] = 1
    return "calibration", experiments


# Correlated decoding

def corr_table(book, table, weights):
    return book.add(with_correlated(table, weights))


def start_table(exp, book, number, generation):
    """Write a table and APPLY it while disabled, so that every window decodes with it."""
    exp.action("start", 0, "table", number)
    exp.action("start", 0, "apply")
    exp.action("start", 0, "status", -2, 0)
    exp.action("start", 0, "shadow")
    static_table(exp, book, number, generation)


def mark_summary(exp):
    """Windows and types that applied marks, overflowed, and the marks dropped."""
    applied = overflow = dropped = marks = 0
    for passes in exp.model.correlation:
        for entry in passes:
            if entry is None:
                continue
            applied += int(entry.applied)
            overflow += int(entry.overflow)
            dropped += len(entry.dropped)
            marks += len(entry.marks)
    return applied, overflow, dropped, marks


def decoded(result):
    return [sorted(c) for t in (TYPE_X, TYPE_Z) for _, _, c in result.windows[t]]


class model_hook:
    """Replace a function of the model's correlation module while replaying."""

    def __init__(self, name, function):
        self.name = name
        self.function = function

    def __enter__(self):
        self.saved = getattr(correlation, self.name)
        setattr(correlation, self.name, self.function)

    def __exit__(self, *exc):
        setattr(correlation, self.name, self.saved)


def changes_decode(exp, table_of_window=None, correlate=True, hook=None):
    """Whether a replay with another table, correlation or model hook decodes differently."""
    spec = dict(exp.spec(), correlate=correlate)
    if hook is None:
        result = replay(spec, table_of_window or exp.table_of_window)
    else:
        with hook:
            result = replay(spec, table_of_window or exp.table_of_window)
    return decoded(result) != decoded(exp.model)


def require(shown, what):
    print(f"gen: {what}: changes the decode in {shown} cases")
    if shown == 0:
        sys.exit(f"gen: no experiment depends on {what}")


def report_marks(experiments):
    for index, exp in enumerate(experiments):
        applied, overflow, dropped, marks = mark_summary(exp)
        print(f"gen: e{index}: {marks} marks, {applied} window types applied marks, "
              f"{overflow} overflowed, {dropped} marks dropped")


def check_correlation(experiments):
    """Stop unless marks apply and the correlated pass changes some window's decode."""
    report_marks(experiments)
    if not any(mark_summary(exp)[0] for exp in experiments):
        sys.exit("gen: no window applies marks")
    require(sum(changes_decode(exp, correlate=False) for exp in experiments), "correlation")


def check_weight(experiments, value, other):
    """Stop unless changing a W_c of value to other changes some decode."""
    shown = 0
    for exp in experiments:
        for t in (TYPE_X, TYPE_Z):
            table = exp.table_of_window(0)
            if int(table.correlated[t]) != value:
                continue
            changed = table.copy()
            changed.correlated[t] = other
            shown += changes_decode(exp, lambda window: changed)
    require(shown, f"W_c {value}")


def correlated_experiment(d, rounds, seed, density=0.02, depol=0.01, y_faults=0, rng=None,
                          faults=None, **options):
    """Experiment with correlation on, depolarizing data faults and extra Y faults."""
    geom = geometry(d)
    faults = list(faults or [])
    for _ in range(y_faults):
        faults.append(("data", int(rng.integers(rounds)), int(rng.integers(geom.n_data)), "Y"))
    p_data, _ = rates_for_density(d, depol) if depol else (0.0, 0.0)
    return Experiment(d, rounds, seed, density=density, faults=faults, correlate=True,
                      p_depol=p_data, **options)


def scenario_corr_random(args):
    d = args.distance
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    rounds = {3: 30, 5: 40, 7: 50, 9: 50, 11: 50}[d]
    weights = [(0, 15), (15, 0), (int(rng.integers(16)), int(rng.integers(16)))]
    experiments = []
    for index, pair in enumerate(weights):
        init_basis = index % 2
        final_basis = int(rng.integers(2))
        faults = []
        features = {}
        table = feature_table(geom, rng, init_basis, final_basis, rounds, faults, features)
        number = corr_table(book, table, pair)

        # Hot and stuck ancillas, flags, an erased round from a dropped frame, and Y faults
        hot_type = int(rng.integers(2))
        exp = correlated_experiment(d, rounds, args.seed * 10 + index, rng=rng, faults=faults,
                                    y_faults=rounds // 2, init_basis=init_basis,
                                    final_basis=final_basis, leak_rate=0.01, erase_rate=0.005,
                                    hot=((hot_type, int(rng.integers(geom.n_anc)), 0.3),),
                                    stuck=((1 - hot_type, int(rng.integers(geom.n_anc))),),
                                    link_faults=[("drop", int(rng.integers(3, rounds - 2)))],
                                    regs={"HOT_THRESHOLD": 8}, tag_base=64 * index)
        spread_requests(exp)
        start_table(exp, book, number, index + 1)
        exp.features = features
        exp.run_model()
        experiments.append(exp)
    check_features(experiments)
    check_correlation(experiments)
    check_weight(experiments, 0, 2)
    check_weight(experiments, 15, 1)
    return "calibration", experiments


def canonical_mark(geom, t, correction, space_weight):
    """A mark that always names the canonical boundary qubit, as a faulty design would."""
    kind, _, qubit = correction
    if kind != correlation.SPACE:
        return None
    return qubit


def scenario_corr_boundary(args):
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    experiments = []
    for index, (d, init_basis) in enumerate(((7, 0), (11, 1))):
        geom = geometry(d)
        rounds = 6 * d
        table = reset_table()
        faults = []
        r = 2

        # Y on the qubit that sets a two-qubit boundary slot's weight, in both orders and on
        # a tie, with the other graph's edge of both qubits dear so that only a mark there
        # makes pass 2 take it
        for t in (TYPE_X, TYPE_Z):
            candidates = rng.permutation(two_boundary_ancillas(geom, t))
            for a, weights in zip(candidates[:3], ((14, 4), (4, 14), (6, 6))):
                low, high = sorted(geom.boundary_qubits[t][int(a)])
                table.data(t)[low], table.data(t)[high] = weights
                table.data(1 - t)[low] = table.data(1 - t)[high] = 12
                target = high if weights[1] < weights[0] else low
                faults.append(("data", r, int(target), "Y"))
                r += 3

        # Y on the only boundary qubit of an ancilla
        for t in (TYPE_X, TYPE_Z):
            single = [a for a in range(geom.n_anc) if len(geom.boundary_qubits[t][a]) == 1]
            for a in rng.permutation(single)[:2]:
                q = int(geom.boundary_qubits[t][int(a)][0])
                table.data(1 - t)[q] = 10
                faults.append(("data", r, q, "Y"))
                r += 3
        if r >= rounds:
            sys.exit("gen: the boundary cases do not fit the rounds")
        number = corr_table(book, table, 1)
        exp = Experiment(d, rounds, args.seed * 10 + index, init_basis=init_basis, density=None,
                         random_faults=False, faults=faults, correlate=True,
                         tag_base=64 * index)
        spread_requests(exp)
        start_table(exp, book, number, index + 1)
        exp.run_model()
        experiments.append(exp)
    check_correlation(experiments)
    require(sum(changes_decode(exp, hook=model_hook("mark_qubit", canonical_mark))
                for exp in experiments), "the mark on the qubit that sets the boundary weight")
    return "calibration", experiments


# The model's own mark list, kept for the hook below
model_mark_list = correlation.mark_list


def drop_repeated(geom, source, corrections, layers, target_shape):
    """Mark lists without the later marks on a node that an earlier mark of the layer touched."""
    marks, dropped = model_mark_list(geom, source, corrections, layers, target_shape)
    kept, touched = [], set()
    target = 1 - source
    for layer, qubit in marks:
        nodes = {(layer, a) for a in geom.stabilizers_of[target][qubit]}
        if nodes & touched:
            continue
        touched |= nodes
        kept.append((layer, qubit))
    return kept, dropped


def same_node_runs(exp, node, t):
    """Longest run of back-to-back marks of type t on one node, over every window."""
    best = 0
    geom = geometry(exp.d)
    for passes in exp.model.correlation:
        entry = passes[t]
        if entry is None:
            continue
        run = 0
        previous = None
        for layer, qubit in entry.marks:
            if node in geom.stabilizers_of[t][qubit] and layer == previous:
                run += 1
            else:
                run = 1 if node in geom.stabilizers_of[t][qubit] else 0
            previous = layer if run else None
            best = max(best, run)
    return best


def scenario_corr_same_node(args):
    d = 11
    geom = geometry(d)
    node = 7
    support = geom.support[TYPE_Z][node]
    book = TableBook()
    rounds = 5 * d
    experiments = []

    # Two marks: Y on qubits 24 and 25, which the X graph corrects as {24, 25} once 13 and 14
    # are dear. Their Z-graph edges are dear too, so that pass 2 takes both only when both
    # marks land.
    table = reset_table()
    table.x_data[[13, 14]] = 15
    table.z_data[[24, 25]] = 15
    faults = [("data", r, q, "Y") for r in range(2, rounds - 2, 6) for q in (24, 25)]
    two = Experiment(d, rounds, args.seed, init_basis=0, density=None, random_faults=False,
                     faults=faults, correlate=True)
    spread_requests(two)
    start_table(two, book, corr_table(book, table, 1), 1)

    # Three marks: qubits 13, 14 and 24 cheap in the X graph and 25 dear
    table = reset_table()
    for q, x_weight, z_weight in zip(support, (1, 1, 1, 15), (6, 7, 8, 9)):
        table.x_data[q] = x_weight
        table.z_data[q] = z_weight
    faults = [("data", r, q, "Y") for r in range(3, rounds - 2, 6) for q in (13, 14, 24)]
    three = Experiment(d, rounds, args.seed + 1, init_basis=1, density=None, random_faults=False,
                       faults=faults, correlate=True, tag_base=64)
    spread_requests(three)
    start_table(three, book, corr_table(book, table, 1), 2)

    # The same patterns in a noisy stream
    table = reset_table()
    table.x_data[[13, 14]] = 15
    table.z_data[[24, 25]] = 15
    faults = [("data", r, q, "Y") for r in range(4, 4 * d, 5) for q in (24, 25)]
    noisy = Experiment(d, 4 * d, args.seed + 2, init_basis=0, density=0.01, faults=faults,
                       correlate=True, tag_base=128)
    spread_requests(noisy)
    start_table(noisy, book, corr_table(book, table, 0), 3)
    experiments = [two, three, noisy]
    for exp in experiments:
        exp.run_model()
    check_correlation(experiments)
    for exp, count in ((two, 2), (three, 3)):
        run = same_node_runs(exp, node, TYPE_Z)
        print(f"gen: {run} marks back to back on Z ancilla {node}")
        if run < count:
            sys.exit(f"gen: no window marks Z ancilla {node} {count} times back to back")
        require(int(changes_decode(exp, hook=model_hook("mark_list", drop_repeated))),
                f"{count} marks on one node")
    return "calibration", experiments


def scenario_corr_dropped(args):
    d = args.distance
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    experiments = []
    rounds = 3 * d
    for init_basis in (0, 1):
        for final_basis in (0, 1):
            # Y faults in round 0, where the open-bottom type has no layer, and just before
            # the data measurement, whose layer only the measured type has
            faults = [("data", 0, int(q), "Y") for q in rng.permutation(geom.n_data)[:3]]
            faults += [("data", rounds, int(q), "Y") for q in rng.permutation(geom.n_data)[:3]]
            exp = Experiment(d, rounds, args.seed * 10 + len(experiments), init_basis=init_basis,
                             final_basis=final_basis, density=0.01, faults=faults, correlate=True,
                             tag_base=32 * len(experiments))
            spread_requests(exp)
            exp.run_model()
            first = [m for entry in exp.model.correlation[0] if entry is not None
                     for m in entry.dropped if m[0] == 0]
            last = [m for entry in exp.model.correlation[-1] if entry is not None
                    for m in entry.dropped if m[0] > 0]
            print(f"gen: init basis {init_basis}, final basis {final_basis}: {len(first)} marks "
                  f"dropped at layer 0, {len(last)} at the final layer")
            if not first or not last:
                sys.exit("gen: a basis pair drops no mark at the first or the final layer")
            experiments.append(exp)
    report_marks(experiments)
    return "plain", experiments


def overflow_experiment(d, seed, faults, table_number, book, generation, tag_base=0):
    exp = Experiment(d, 6 * d, seed, init_basis=0, density=None, random_faults=False,
                     faults=faults, correlate=True, tag_base=tag_base,
                     regs={"WINDOW_BUDGET": 0xFFFF, "STALL_TIME": 0xFFFF, "ROUND_TIMEOUT": 50000})
    spread_requests(exp)
    start_table(exp, book, table_number, generation)
    exp.settings["gap_percent"] = 0
    exp.run_model()
    return exp


def longest_list(exp):
    return max(len(entry.marks) for passes in exp.model.correlation for entry in passes
               if entry is not None)


def scenario_corr_overflow(args):
    d = 11
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)

    # Y faults on qubits that share no ancilla, in every layer of window 1. Dear time-like
    # edges keep their corrections space-like, so that its lists take more than 256 marks.
    faults = []
    for r in range(d, 3 * d):
        used = set()
        for q in rng.permutation(geom.n_data):
            ancillas = {(t, a) for t in (TYPE_X, TYPE_Z) for a in geom.stabilizers_of[t][int(q)]}
            if ancillas & used:
                continue
            used |= ancillas
            faults.append(("data", r, int(q), "Y"))
    book = TableBook()
    table = reset_table()
    table.time[:] = 15
    number = corr_table(book, table, 1)
    experiments = [overflow_experiment(d, args.seed, faults, number, book, 1)]

    # Fewer of the same faults, so that the longest list holds exactly 256 marks, and then the
    # fewest that take it past 256
    for target in (MARK_LIST_SIZE, MARK_LIST_SIZE + 1):
        low, high = 0, len(faults)
        while high - low > 1:
            middle = (low + high) // 2
            exp = overflow_experiment(d, args.seed, faults[:middle], number, book, 1)
            if longest_list(exp) < target:
                low = middle
            else:
                high = middle
        exp = overflow_experiment(d, args.seed, faults[:high], number, book, len(experiments) + 1,
                                  tag_base=64 * len(experiments))
        print(f"gen: {high} faults give a longest list of {longest_list(exp)} marks")
        if longest_list(exp) != target and target == MARK_LIST_SIZE:
            sys.exit(f"gen: no fault count gives a list of exactly {target} marks")
        experiments.append(exp)
    report_marks(experiments)
    for exp in experiments:
        sizes = [[len(entry.marks) for entry in passes if entry is not None]
                 for passes in exp.model.correlation]
        print(f"gen: marks per window and type {sizes}")
        if exp.model.lost_causes:
            sys.exit("gen: the model loses the patch")
    counts = [exp.model.counters["MARK_OVERFLOWS"] for exp in experiments]
    if counts[0] == 0 or counts[1] != 0 or counts[2] == 0:
        sys.exit(f"gen: MARK_OVERFLOWS of {counts}, expected some, none and some")
    return "calibration", experiments


def scenario_corr_flags(args):
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    experiments = []
    for index, (d, weights) in enumerate(((7, None), (5, (0, 0)), (9, (3, 1)))):
        geom = geometry(d)
        rounds = 150 if d < 9 else 100
        drops = sorted(int(r) for r in rng.choice(np.arange(5, rounds - 3), 3, replace=False))
        exp = correlated_experiment(d, rounds, args.seed * 10 + index, rng=rng, density=0.01,
                                    depol=0.01, y_faults=rounds, init_basis=index % 2,
                                    final_basis=int(rng.integers(2)), leak_rate=0.004,
                                    erase_rate=0.003,
                                    hot=((TYPE_X, int(rng.integers(geom.n_anc)), 0.3),
                                         (TYPE_Z, int(rng.integers(geom.n_anc)), 0.2)),
                                    link_faults=[("drop", r) for r in drops],
                                    regs={"HOT_THRESHOLD": 8}, tag_base=64 * index)
        spread_requests(exp)
        if weights is None:
            # W_c at its reset value of 1, from the reset table
            static_table(exp, book, 0, 0)
        else:
            start_table(exp, book, corr_table(book, reset_table(), weights), index)
        exp.run_model()
        experiments.append(exp)
    check_correlation(experiments)
    return "calibration", experiments


def scenario_corr_config(args):
    experiments = []
    d = 5

    # A CONFIG write while enabled is refused, whichever way it would turn CORRELATE
    for index, correlate in enumerate((False, True, False)):
        exp = Experiment(d, 40, args.seed + index, init_basis=index % 2, density=0.03,
                         correlate=correlate, tag_base=64 * index)
        exp.check_config = True
        spread_requests(exp)
        flipped = exp.config_value() ^ (1 << CONFIG_CORRELATE_SHIFT)
        if index == 0:
            # Reserved bits of TABLE_CORR read as zero
            exp.action("start", 0, "reserved", TABLE_CORR_WORD)
        for frame in (3, 12, 25):
            exp.action("frame", frame, "config", flipped & 0xF, flipped >> CONFIG_BASIS_SHIFT, 1)
        experiments.append(exp)
    return "plain", experiments


def scenario_corr_apply_traffic(args):
    d = 5
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    rounds = 400
    qubit = 17

    # Y errors on the qubit whose weight moves between 0 and 6, and W_c moving through 0 and 15.
    # Two passes at d = 5 must keep up with a round a microsecond on average, or the queue
    # overflows, so the load is lighter than that of top.cal_apply_traffic.
    faults = [("data", r, qubit, "Y") for r in range(3, rounds, 5)]
    exp = correlated_experiment(d, rounds, args.seed, rng=rng, density=0.01, depol=0.01,
                                y_faults=rounds // 8, faults=faults, init_basis=0)
    spread_requests(exp)
    tables = []
    for k in range(18):
        table = random_table(geom, rng, low=1)
        weight = 0 if k % 2 == 0 else 6
        table.x_data[qubit] = weight
        table.z_data[qubit] = weight
        pair = ((0, 15), (15, 0), (1, 1))[k % 3] if k < 6 else tuple(int(w) for w in rng.integers(16, size=2))
        tables.append(corr_table(book, table, pair))
    exp.action("start", 0, "table", tables[0])
    exp.action("start", 0, "apply")
    frame = 12
    for number in tables[1:]:
        frame += int(rng.integers(12, 22))
        exp.action("frame", frame, "idle")
        exp.action("frame", frame, "wait", int(rng.integers(80)))
        exp.action("frame", frame, "table", number)
        exp.action("frame", frame, "apply")
    exp.action("final", 0, "idle")
    exp.action("final", 0, "status", len(tables) % 16, 0)
    if frame >= rounds - 10:
        sys.exit("gen: the APPLY schedule runs past the frames")
    exp.book = book
    exp.window_tables = [tables[0]]
    exp.window_gens = [1]
    exp.deferred = True
    exp.settings["gap_percent"] = 5
    exp.run_model()
    check_correlation([exp])
    return "calibration", [exp]


def scenario_corr_core_reset(args):
    d = 7
    experiments = []

    # Window 1 launches once round 3d-1 has arrived, at about 80 cycles a round. Core
    # resets at stepped offsets from there cover its load, both passes, the marks and
    # its commit, whatever their timing.
    launch = (3 * d - 1) * 80
    for index, offset in enumerate(range(0, args.count * args.step, args.step)):
        exp = Experiment(d, 40, args.seed + index, init_basis=index % 2, density=0.04,
                         correlate=True, p_depol=0.005, tag_base=(16 * index) & 0xFF)
        spread_requests(exp)
        exp.settings.update(action=1, action_at=launch + offset, reset_cycles=13,
                            reset_access=index % 3, reset_delay=1 + index % 4)
        experiments.append(exp)
    exp = Experiment(d, 40, args.seed + 99, init_basis=1, density=0.03, correlate=True)
    spread_requests(exp)
    experiments.append(exp)
    print(f"gen: core resets at {launch} plus 0 to {(args.count - 1) * args.step} cycles after the enable")
    return "plain", experiments


def scenario_corr_lost(args):
    experiments = []

    # A capped cluster that is still odd at the end of pass 1, as in top.lost
    d = 5
    exp = Experiment(d, 40, args.seed, init_basis=0, density=0.05, correlate=True,
                     regs={"CLUSTER_CAP": 2, "ROUND_TIMEOUT": 6000})
    spread_requests(exp)
    exp.run_model()
    launch = len(exp.model.windows[TYPE_X]) * d + 2 * d - 1
    exp.link_faults = [("delay", r, 8000) for r in range(launch + 1, 41)]
    exp.frames = exp.experiment.frames(link_faults=exp.link_faults)
    exp.clean_link = False
    exp.run_model()
    if LOST_CAPPED not in exp.model.lost_causes:
        sys.exit("gen: the capped window does not lose the patch")
    experiments.append(exp)

    # The window budget blown with correlation on, then a clean experiment
    d = 11
    exp = Experiment(d, 60, args.seed + 1, init_basis=1, density=0.03, correlate=True,
                     regs={"WINDOW_BUDGET": 20})
    exp.request(2, 3)
    exp.request(5, 30)
    exp.request(1, len(exp.frames))
    exp.lost_by_timing(LOST_BUDGET, windows=False)
    exp.checks += [("WINDOWS", 0, 0xFFFFFFFF), ("COMMIT_ROUND", 0xFFFFFFFF, 0xFFFFFFFF)]
    exp.settings["min_frames_ok"] = 2 * d
    experiments.append(exp)
    # Errors in the commit region of window 0 only, decoded in one pass, then the same frames
    # with correlation on and WINDOW_BUDGET just above the first run's longest decode, which
    # window 0's pass 1 meets and its pass 2 blows. Frames go on after the loss.
    rng = np.random.default_rng(args.seed + 3)
    geom = geometry(d)
    faults = [("data", int(rng.integers(d)), int(rng.integers(geom.n_data)), "XYZY"[int(rng.integers(4))])
              for _ in range(30)]
    faults += [("meas", int(rng.integers(d)), int(rng.integers(2)), int(rng.integers(geom.n_anc)))
               for _ in range(10)]
    noise = {"density": None, "random_faults": False, "faults": faults}
    frames = Experiment(d, 4 * d, args.seed + 3, init_basis=0, **noise)
    frames.request(2, 3)
    frames.request(d, len(frames.frames))
    experiments.append(frames)
    exp = Experiment(d, 4 * d, args.seed + 3, init_basis=0, correlate=True, **noise)
    exp.request(2, 3)
    exp.request(d, len(exp.frames))
    exp.lost_by_timing(LOST_BUDGET, windows=False)
    exp.checks += [("WINDOWS", 0, 0xFFFFFFFF), ("COMMIT_ROUND", 0xFFFFFFFF, 0xFFFFFFFF)]
    exp.settings["budget_margin"] = args.margin
    exp.run_model()
    passes = exp.model.correlation[0] if exp.model.correlation else None
    if passes is None or not any(entry is not None and entry.applied for entry in passes):
        sys.exit("gen: the budget window applies no mark, so its pass 2 may be too short")
    experiments.append(exp)

    clean = Experiment(d, 40, args.seed + 2, init_basis=0, density=0.01, correlate=True)
    spread_requests(clean)
    experiments.append(clean)
    return "plain", experiments


def scenario_corr_trace_disable(args):
    args.correlate = True
    kind, experiments = scenario_trace_disable(args)
    sweep = experiments[0]
    sweep.settings.update(sweep_from_previous=1, sweep_step=args.step)
    return kind, experiments


def scenario_corr_apb_reset(args):
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    experiments = []

    # An APB reset alone in mid-traffic, with the reset W_c and with a written table, must leave
    # CORRELATE, the active table and every window's two passes untouched
    for index, (d, rounds, weights, at) in enumerate(((11, 40, None, 2600), (7, 30, (0, 15), 1900))):
        geom = geometry(d)
        exp = correlated_experiment(d, rounds, args.seed * 10 + index, rng=rng, density=0.01,
                                    depol=0.01, y_faults=rounds // 2, init_basis=index % 2,
                                    link_faults=[("crc", 2)], regs={"IRQ_ENABLE": 0x3F},
                                    tag_base=64 * index)
        spread_requests(exp)
        if weights is None:
            static_table(exp, book, 0, 0)
        else:
            start_table(exp, book, corr_table(book, random_table(geom, rng, low=1), weights), 1)
        exp.settings.update(action=2, action_at=at, reset_cycles=5)
        exp.run_model()
        experiments.append(exp)
    check_correlation(experiments)
    return "calibration", experiments


def disjoint_y_faults(geom, rng, rounds):
    """Y faults on qubits that share no ancilla, round by round."""
    faults = []
    for r in rounds:
        used = set()
        for q in rng.permutation(geom.n_data):
            ancillas = {(t, a) for t in (TYPE_X, TYPE_Z) for a in geom.stabilizers_of[t][int(q)]}
            if ancillas & used:
                continue
            used |= ancillas
            faults.append(("data", r, int(q), "Y"))
    return faults


def first_list(exp, t):
    entry = exp.model.correlation[0][t]
    return (0, 0) if entry is None else (len(entry.marks), len(entry.dropped))


def scenario_corr_overflow_dropped(args):
    d = 11
    geom = geometry(d)
    rng = np.random.default_rng(args.seed)
    book = TableBook()
    table = reset_table()
    table.time[:] = 15
    number = corr_table(book, table, 1)
    experiments = []

    def run(init_basis, faults, generation):
        exp = Experiment(d, 2 * d + 2, args.seed + len(experiments), init_basis=init_basis,
                         density=None, random_faults=False, faults=faults, correlate=True,
                         tag_base=64 * len(experiments),
                         regs={"WINDOW_BUDGET": 0xFFFF, "STALL_TIME": 0xFFFF,
                               "ROUND_TIMEOUT": 50000})
        spread_requests(exp)
        start_table(exp, book, number, generation)
        exp.settings["gap_percent"] = 0
        exp.run_model()
        return exp

    # Y faults from round 0 on fill window 0's list of the type whose bottom is open. Its marks
    # on layer 0 are dropped, so a list of exactly 256 accepted marks must not overflow, and
    # one more accepted mark must. The X list takes both cases and the Z list the first. The
    # faults stay in the first d + 3 rounds, which keeps the later windows light.
    for init_basis, targets in ((0, (MARK_LIST_SIZE, MARK_LIST_SIZE + 1)), (1, (MARK_LIST_SIZE,))):
        open_type = TYPE_X if init_basis == 0 else TYPE_Z
        faults = disjoint_y_faults(geom, rng, range(0, d + 3))
        for target in targets:
            low, high = 0, len(faults)
            while high - low > 1:
                middle = (low + high) // 2
                if first_list(run(init_basis, faults[:middle], 1), open_type)[0] < target:
                    low = middle
                else:
                    high = middle
            chosen = faults[:high]
            exp = run(init_basis, chosen, len(experiments) + 1)

            # One fault can add two marks, so leave out single faults after round 0 until the
            # list holds the target exactly
            for skip in range(high - 1, 0, -1):
                if first_list(exp, open_type)[0] == target or chosen[skip][1] == 0:
                    break
                trial = chosen[:skip] + chosen[skip + 1:]
                if first_list(run(init_basis, trial, 1), open_type)[0] == target:
                    chosen = trial
                    exp = run(init_basis, chosen, len(experiments) + 1)
            accepted, dropped = first_list(exp, open_type)
            print(f"gen: init basis {init_basis}: {len(chosen)} faults give window 0 of type {open_type} "
                  f"{accepted} accepted and {dropped} dropped marks")
            if accepted != target and target == MARK_LIST_SIZE:
                sys.exit(f"gen: no fault count gives a list of exactly {target} marks")
            if dropped == 0:
                sys.exit("gen: the list drops no mark on layer 0")
            entry = exp.model.correlation[0][open_type]
            if entry.overflow != (target > MARK_LIST_SIZE):
                sys.exit("gen: the model's overflow does not follow the accepted marks")
            experiments.append(exp)
    report_marks(experiments)
    return "calibration", experiments


def scenario_corr_phase_reset(args):
    d = 7
    experiments = []

    # Core resets in each phase of a correlated window, taken from the probe of one decoder.
    # Probe 0 and 1 are the two decoders, in the order the simulator binds them.
    launch = (3 * d - 1) * 80
    cases = ((0, 1, 30), (1, 2, 1), (0, 3, 20), (1, 1, 5), (0, 2, 2), (1, 3, 40))
    for index, (probe, phase, since) in enumerate(cases):
        exp = Experiment(d, 40, args.seed + index, init_basis=index % 2, density=0.04,
                         correlate=True, p_depol=0.005, tag_base=(32 * index) & 0xFF)
        spread_requests(exp)
        exp.settings.update(action=1, action_at=launch, action_phase=phase, phase_probe=probe,
                            phase_since=since, reset_cycles=13, reset_access=index % 3,
                            reset_delay=1 + index % 2)
        experiments.append(exp)
    exp = Experiment(d, 40, args.seed + 99, init_basis=1, density=0.03, correlate=True)
    spread_requests(exp)
    experiments.append(exp)
    return "plain", experiments


def scenario_corr_budget_phase(args):
    d = 11
    experiments = []
    rng = np.random.default_rng(args.seed)
    geom = geometry(d)

    # Errors in the commit region of window 0, decoded once with correlation off to time the
    # single pass, then with correlation on and WINDOW_BUDGET at that time plus each margin, so
    # that the budget runs out at the end of pass 1, between the passes and in pass 2. Frames go
    # on after the loss.
    faults = [("data", int(rng.integers(d)), int(rng.integers(geom.n_data)), "XYZY"[int(rng.integers(4))])
              for _ in range(30)]
    faults += [("meas", int(rng.integers(d)), int(rng.integers(2)), int(rng.integers(geom.n_anc)))
               for _ in range(10)]
    noise = {"density": None, "random_faults": False, "faults": faults}
    rounds = 3 * d
    single = Experiment(d, rounds, args.seed, init_basis=0, **noise)
    single.request(2, 3)
    single.request(d, len(single.frames))
    experiments.append(single)
    for margin in args.margins:
        exp = Experiment(d, rounds, args.seed, init_basis=0, correlate=True,
                         tag_base=(16 * len(experiments)) & 0xFF, **noise)
        exp.request(2, 3)
        exp.request(d, len(exp.frames))
        exp.lost_by_timing(LOST_BUDGET, windows=False)
        exp.checks += [("WINDOWS", 0, 0xFFFFFFFF), ("COMMIT_ROUND", 0xFFFFFFFF, 0xFFFFFFFF)]
        exp.settings.update(budget_from_previous=1, budget_margin=margin)
        exp.run_model()
        passes = exp.model.correlation[0]
        if not any(entry is not None and entry.applied for entry in passes):
            sys.exit("gen: window 0 applies no mark, so its pass 2 may be too short")
        experiments.append(exp)
    clean = Experiment(d, 30, args.seed + 1, init_basis=1, density=0.01, correlate=True)
    spread_requests(clean)
    experiments.append(clean)
    return "plain", experiments


def scenario_pairs(args):
    d = 3
    rng = np.random.default_rng(args.seed + 3000)
    experiments = []

    # QUEUE_DEPTH, DECODE_TIME, STATUS and TABLE_STATUS alone, then all of them and
    # FINAL_OUTCOME in turn. With AVG_SHIFT = 0 the average of DECODE_TIME is the last
    # window's decode time.
    for index, registers in enumerate((1, 1, 2, 4, 8, 31)):
        regs = {"RATE": 80} if registers & 2 else None
        exp = Experiment(d, args.rounds, args.seed + index, init_basis=index % 2, density=0.03,
                         regs=regs)

        # Send a frame every 14 to 34 cycles, so that records are queued while windows decode
        send = 0
        for frame in exp.frames:
            frame.send_cycle = send
            send += int(rng.integers(14, 35))
        spread_requests(exp)

        # APPLY the unchanged table again and again, so that TABLE_STATUS steps under traffic
        # while every window still decodes as the model's
        if registers & 8:
            for frame in range(4, args.rounds - 20, 6):
                exp.action("frame", frame, "apply")
                exp.action("frame", frame, "idle")
            exp.settings["free_generation"] = 1
        exp.settings.update(pair_registers=registers,
                            min_pair_reads=args.min_reads // bin(registers).count("1"),
                            gap_percent=0)
        experiments.append(exp)
    return "plain", experiments


def scenario_backlog(args):
    d = args.distance
    windows = {3: 40, 5: 24, 7: 14, 9: 10, 11: 6}[d]
    budget_at = {3: 4, 5: 3, 7: 3, 9: 2, 11: 2}[d]

    # Frames back to back at 10% events queue each window's records long before the window
    # before it commits. AVG_SHIFT = 0 makes the average of DECODE_TIME the last decode time.
    exp = Experiment(d, windows * d + 2 * d - 1, args.seed, init_basis=0, density=0.10,
                     regs={"RATE": 80})
    exp.frames = exp.experiment.frames(period=0)
    spread_requests(exp)
    exp.settings.update(launch_checks=1, launch_slack=args.slack, ingest_allowance=32,
                        min_checked=windows // 2, gap_percent=0, rsp_stall_percent=0)

    # The same load with WINDOW_BUDGET = 1 written once a window's markers have left. The
    # window in progress was launched at that commit, so it is over budget at once. The
    # frames come a little slower, so that they go on after the loss, and hold fewer than
    # 256 rounds in all.
    period = {3: 15, 5: 20, 7: 16, 9: 28, 11: 40}[d]
    budget = Experiment(d, 230, args.seed + 1, init_basis=1, density=0.10, regs={"RATE": 80})
    budget.frames = budget.experiment.frames(period=period)
    budget.request((budget_at + 2) * d, 2)
    budget.request(budget_at * d + 1, len(budget.frames))
    budget.action("window", budget_at, "budget", 1)
    budget.lost_by_timing(LOST_BUDGET, windows=True)
    budget.settings.update(windows_prefix=1, min_windows=budget_at, budget_slack=args.budget_slack,
                           ingest_allowance=32, gap_percent=0, rsp_stall_percent=0)
    return "plain", [exp, budget]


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
    "history": scenario_history,
    "disable": scenario_disable,
    "hot_reconfig": scenario_hot_reconfig,
    "lost_top": scenario_lost_top,
    "dead_link": scenario_dead_link,
    "lost_budget": scenario_lost_budget,
    "lost_overflow": scenario_lost_overflow,
    "buffer_loss": scenario_buffer_loss,
    "final_early": scenario_final_early,
    "trace_disable": scenario_trace_disable,
    "cal_random": scenario_cal_random,
    "cal_apply_traffic": scenario_cal_apply_traffic,
    "cal_pending": scenario_cal_pending,
    "cal_distance": scenario_cal_distance,
    "cal_modes": scenario_cal_modes,
    "rate_cal": scenario_rate_cal,
    "burst_cal": scenario_burst_cal,
    "burst_cal_draws": scenario_burst_cal_draws,
    "rate_cal_draws": scenario_rate_cal_draws,
    "corr_random": scenario_corr_random,
    "corr_boundary": scenario_corr_boundary,
    "corr_same_node": scenario_corr_same_node,
    "corr_dropped": scenario_corr_dropped,
    "corr_overflow": scenario_corr_overflow,
    "corr_flags": scenario_corr_flags,
    "corr_config": scenario_corr_config,
    "corr_apply_traffic": scenario_corr_apply_traffic,
    "corr_core_reset": scenario_corr_core_reset,
    "corr_lost": scenario_corr_lost,
    "corr_trace_disable": scenario_corr_trace_disable,
    "corr_apb_reset": scenario_corr_apb_reset,
    "corr_overflow_dropped": scenario_corr_overflow_dropped,
    "corr_phase_reset": scenario_corr_phase_reset,
    "corr_budget_phase": scenario_corr_budget_phase,
    "pairs": scenario_pairs,
    "backlog": scenario_backlog,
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
        if getattr(exp, "passes_report", False):
            report_passes(exp)
        if "logical" in exp.settings and exp.model.final is not None:
            if exp.model.final[1] != exp.settings["logical"]:
                print(f"gen: {prefix}e{index}: the model decodes a logical error "
                      f"({getattr(exp, 'fault_text', '')})")
        exp.write(os.path.join(out, f"{prefix}e{index}"))
        print(f"gen: {prefix}e{index}: {exp.summary()}")
        if hasattr(exp, "fault_text"):
            print(f"gen: {prefix}e{index}: faults {exp.fault_text}")


def band(text):
    low, high = (float(value) for value in text.split(","))
    return low, high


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
    parser.add_argument("--start", type=int, default=12, help="first burst round")
    parser.add_argument("--draws", type=int, default=1)
    parser.add_argument("--burst-meas-ratio", type=float, default=0.5,
                        help="measurement error rate of the burst over its data error rate")
    parser.add_argument("--first-draw", type=int, default=0)
    parser.add_argument("--data-mean", type=float, default=0.0,
                        help="mean data error rate of the draws, the 1%% load's rate if 0")
    parser.add_argument("--meas-mean", type=float, default=0.0,
                        help="mean measurement error rate of the draws, half the data rate if 0")
    parser.add_argument("--burst-rate", type=float, default=0.0,
                        help="data rate that the burst adds on every qubit, or 0 for the rate "
                        "that reaches --density")
    parser.add_argument("--burst-band", type=band, default=(0.095, 0.105),
                        help="low,high share of events that a burst with --burst-rate must hold")
    parser.add_argument("--event-band", type=band, default=None,
                        help="low,high share of events a round that every draw must hold "
                        "outside its burst")
    parser.add_argument("--gap-percent", type=int, default=5,
                        help="chance of an idle word on the link in the draws, 0 for frames "
                        "exactly one round apart")
    parser.add_argument("--window", type=int, default=1)
    parser.add_argument("--correlate", action="store_true",
                        help="correlation on, with the data faults depolarizing")
    parser.add_argument("--step", type=int, default=1)
    parser.add_argument("--rounds", type=int, default=150)
    parser.add_argument("--min-reads", type=int, default=400)
    parser.add_argument("--slack", type=int, default=4)
    parser.add_argument("--budget-slack", type=int, default=4)
    parser.add_argument("--margin", type=int, default=16)
    parser.add_argument("--margins", type=lambda text: [int(v) for v in text.split(",")],
                        default=[-16, 0, 32])
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    print(f"gen: scenario {args.scenario}, seed {args.seed}")
    kind, experiments = SCENARIOS[args.scenario](args)
    if kind == "quad":
        for lane, lane_experiments in experiments.items():
            write_lane(args.out, f"i{lane}_", lane_experiments, "plain")
    elif kind in ("registers", "trace_disable"):
        write_lane(args.out, "", experiments, kind,
                   {"enable_during_init": 1} if kind == "registers" else None)
    elif kind == "calibration":
        experiments[0].book.write(args.out)
        write_lane(args.out, "", experiments, "plain", {"dump": 1})
    else:
        write_lane(args.out, "", experiments, kind)
    print("gen: done")


if __name__ == "__main__":
    main()
