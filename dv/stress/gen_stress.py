#!/usr/bin/env python3
# Random top-level stress stimulus

import argparse
import os
import sys

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.frames import crc32_words, encode_final, flag_words, frame_words, syndrome_words
from ambmodel.generator import generate
from ambmodel.geometry import geometry
from ambmodel.instance import (COUNTERS, DEFAULT_REGS, FF_OK, IRQ_DONE, IRQ_FRAME_ERROR, IRQ_HOT,
                               IRQ_LOST, LOST_CAPPED, LOST_LINK, InstanceModel, _Run)

DISTANCES = (3, 5, 7, 9, 11)

# Share the register map and request conventions of the top-level generator
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))
from gen import IRQ_KNOWN, REGISTERS  # noqa: E402

# Requests issued once the final window has committed
AFTER_FINAL = -1

# Cycles kept clear of every round-timer expiry at a frame's arrival. The
# readout model's tvalid gaps and the ingest's own backpressure move the real
# arrival by a few tens of cycles at most.
TIMER_MARGIN = 40

# Rounds kept clear of the 256-round history edge when a request is answered,
# because the instance may answer a few windows later or earlier than the model
HISTORY_MARGIN = 64

# Frames after a loss are held back this long, so the instance has caught up
# with the model's eager decode before the loss and discards them after it
HOLD_CAPPED = 20000
HOLD_LINK = 20000

ACTIONS = {"none": 0, "core_reset": 1, "apb_reset": 2, "disable": 3}


class Probe:
    """Records what the model did at each frame, for the timing margins."""

    def __init__(self):
        self.frame = 0
        self.arrivals = []
        self.lost_at = None
        self.lost_cause = None
        self.lost_in_fill = False
        self.gaps_before = 0
        self.decided = []


def probed_results(model):
    """Replay the model with hooks on the frame, judge, loss and status steps."""
    probe = Probe()
    words, judge, lose, status_of = _Run.words, _Run.judge, _Run.lose, _Run.status_of

    def words_hook(run, frame_words_, last, cycle):
        words(run, frame_words_, last, cycle)
        probe.frame += 1

    def judge_hook(run, frame_words_, cycle):
        if run.live() and run.started and not run.final_accepted:
            probe.arrivals.append((probe.frame, cycle - run.last_record, run.regs["ROUND_TIMEOUT"]))
        probe.gaps_before = run.counters["GAP_ROUNDS"]
        judge(run, frame_words_, cycle)

    def lose_hook(run, cause):
        if probe.lost_at is None:
            probe.lost_at = probe.frame
            probe.lost_cause = cause
            probe.lost_in_fill = run.counters["GAP_ROUNDS"] != probe.gaps_before
        lose(run, cause)

    def status_hook(run, rnd):
        status = status_of(run, rnd)
        if status is not None:
            probe.decided.append((rnd, status, run.commit))
        return status

    _Run.words, _Run.judge, _Run.lose, _Run.status_of = (words_hook, judge_hook, lose_hook,
                                                          status_hook)
    try:
        results = model.results()
    finally:
        _Run.words, _Run.judge, _Run.lose, _Run.status_of = words, judge, lose, status_of
    return results, probe


def reseal(words):
    return list(words[:-1]) + [crc32_words(words[:-1])]


class StressExperiment:
    """One enable-to-disable run with random noise, link faults and requests."""

    def __init__(self, rng, index, budget, tag_base, kind=None, distance=None, min_rounds=0):
        self.rng = rng
        self.min_rounds = min_rounds
        self.forced_kind = kind
        self.forced_distance = distance
        self.index = index
        self.tag_base = tag_base
        self.settings = {}
        self.requests = []
        self.controls = []
        self.text = []
        self.pick_shape(budget)
        self.pick_registers()
        self.pick_noise()
        self.build_frames()

    # Random choices

    def chance(self, p):
        return self.rng.random() < p

    def pick_shape(self, budget):
        rng = self.rng
        self.d = self.forced_distance or int(rng.choice(DISTANCES))
        d = self.d
        self.init_basis = int(rng.integers(2))
        self.final_basis = int(rng.integers(2))
        self.period = 80 if self.chance(0.7) else int(rng.integers(60, 161))

        # Few rounds now and then, else as many as the budget allows
        top = max(4 * d, min(budget // self.period, 240 if d >= 7 else 600))
        if self.chance(0.1):
            self.rounds = int(rng.integers(0, 2 * d + 2))
        else:
            self.rounds = int(rng.integers(2 * d, top + 1))
        self.rounds = max(self.rounds, self.min_rounds)
        self.density = float(rng.uniform(0.0, 0.05))
        self.kind = "plain"
        roll = rng.random()
        if roll < 0.10:
            self.kind = "capped"
        elif roll < 0.18:
            self.kind = "link_loss"
        elif roll < 0.30:
            self.kind = "disable"
        elif roll < 0.42:
            self.kind = "core_reset"
        elif roll < 0.52:
            self.kind = "apb_reset"
        if self.forced_kind:
            self.kind = self.forced_kind
        if self.kind == "capped":
            self.density = float(rng.uniform(0.02, 0.05))
        if self.kind in ("disable", "link_loss") and self.rounds < 3 * d:
            self.rounds = 3 * d + int(rng.integers(0, 2 * d))

    def pick_registers(self):
        rng = self.rng
        regs = dict(DEFAULT_REGS)
        regs["ROUND_PERIOD"] = int(rng.integers(40, 400))
        regs["ROUND_TIMEOUT"] = 240
        if self.period != 80 or self.chance(0.5):
            regs["ROUND_TIMEOUT"] = int(rng.integers(max(160, 2 * self.period + 2 * TIMER_MARGIN),
                                                     5 * self.period + 1))
        regs["LINK_LIMIT"] = 8 if self.chance(0.5) else int(rng.integers(3, 17))
        regs["WINDOW_BUDGET"] = 12000 if self.chance(0.7) else 0xFFFF
        regs["HOT_THRESHOLD"] = 128 if self.chance(0.5) else int(rng.integers(2, 60))
        regs["CLUSTER_CAP"] = 1408
        if self.kind == "capped":
            regs["CLUSTER_CAP"] = int(rng.integers(2, 8))
            regs["ROUND_TIMEOUT"] = HOLD_CAPPED + 10000
        if self.kind == "link_loss":
            regs["ROUND_TIMEOUT"] = HOLD_LINK + 10000
        if self.kind == "disable":
            regs["ROUND_TIMEOUT"] = 50000

        # Backlog monitor settings, which the model does not see
        stall_rise = int(rng.integers(8, 250))
        regs["STALL_DEPTH"] = (int(rng.integers(0, stall_rise)) << 16) | stall_rise
        regs["STALL_TIME"] = int(rng.integers(300, 9000))
        rises = sorted(int(x) for x in rng.integers(2, 250, 4))
        for level, rise in enumerate(rises, 1):
            regs[f"THROTTLE_{level}"] = (int(rng.integers(0, rise)) << 16) | rise
        for level in range(1, 5):
            regs[f"GRANT_SPACING_{level}"] = int(rng.integers(0, 700))
        regs["RATE"] = (int(rng.integers(0, 8)) << 16) | int(rng.integers(0, 200))
        regs["IRQ_ENABLE"] = int(rng.integers(0, 64))
        self.regs = regs

    def pick_noise(self):
        rng = self.rng
        d = self.d
        geom = geometry(d)
        self.noise = {}
        if self.chance(0.4):
            self.noise["leak_rate"] = float(rng.uniform(0, 0.004))
        if self.chance(0.4):
            self.noise["erase_rate"] = float(rng.uniform(0, 0.004))

        # Stuck ancillas, some only for a stretch of rounds
        stuck = []
        for _ in range(int(rng.integers(0, 3)) if self.chance(0.4) else 0):
            t, a = int(rng.integers(2)), int(rng.integers(geom.n_anc))
            if self.chance(0.5) and self.rounds > 4:
                first = int(rng.integers(0, self.rounds // 2))
                stuck.append((t, a, first, int(rng.integers(first + 1, self.rounds))))
            else:
                stuck.append((t, a))
        hot = [(int(rng.integers(2)), int(rng.integers(geom.n_anc)), float(rng.uniform(0.1, 0.5)))
               for _ in range(int(rng.integers(0, 3)) if self.chance(0.4) else 0)]
        self.noise.update(stuck=tuple(stuck), hot=tuple(hot))

        # Explicit faults on top of the random ones
        faults = []
        for _ in range(int(rng.integers(0, 6))):
            r = int(rng.integers(0, self.rounds + 1))
            roll = rng.random()
            if roll < 0.4:
                faults.append(("data", r, int(rng.integers(geom.n_data)), "XYZ"[int(rng.integers(3))]))
            elif roll < 0.7 and r < self.rounds:
                faults.append(("meas", r, int(rng.integers(2)), int(rng.integers(geom.n_anc))))
            elif roll < 0.85 and r < self.rounds:
                faults.append(("leak", r, int(rng.integers(geom.n_qubits))))
            elif r < self.rounds:
                faults.append(("erase", r, int(rng.integers(geom.n_qubits))))
        self.faults = faults

    def pick_link_faults(self):
        rng = self.rng
        d = self.d
        rounds = self.rounds
        limit = self.regs["LINK_LIMIT"]
        faults = []
        if rounds < 2 or self.chance(0.2):
            return faults
        count = int(rng.integers(1, max(2, int(rounds * rng.uniform(0.02, 0.12))) + 1))
        used = set()
        for _ in range(count):
            r = int(rng.integers(0, rounds))
            if r in used:
                continue
            used.add(r)
            kind = str(rng.choice(["crc", "truncate", "no_tlast", "long", "header", "round",
                                   "duplicate", "late", "drop", "gap", "delay"]))
            if kind == "truncate":
                faults.append((kind, r, int(rng.integers(1, frame_words(d)))))
            elif kind == "header":
                faults.append((kind, r, self.bad_header()))
            elif kind == "round":
                offset = int(rng.integers(-6, min(limit, 4) + 1))
                faults.append((kind, r, max(0, r + (offset or 1))))
            elif kind == "duplicate":
                faults.append((kind, r, int(rng.integers(1, 6 * self.period))))
            elif kind == "late":
                faults.append((kind, r, int(rng.integers(self.period, 6 * self.period))))
            elif kind == "gap":
                size = int(rng.integers(1, min(limit, 4) + 1))
                if r + size > rounds - 1:
                    continue
                used.update(range(r, r + size))
                faults.append((kind, r, size))
            elif kind == "delay":
                faults.append((kind, r, int(rng.integers(1, 2 * self.period))))
            else:
                faults.append((kind, r))

        # A late or corrupted FINAL now and then
        if self.chance(0.1) and self.kind != "disable":
            faults.append(("late", rounds, int(rng.integers(self.period, 5 * self.period))))
        return faults

    def bad_header(self):
        rng = self.rng
        d = self.d
        good = (0xA5 << 24) | (d << 8) | 1
        roll = int(rng.integers(6 if self.kind != "disable" else 5))
        if roll == 0:
            return (good & 0x00FFFFFF) | (int(rng.choice([0x00, 0xA4, 0x5A, 0xFF])) << 24)
        if roll == 1:
            return (good & ~0xF) | int(rng.choice([0, 3, 7, 15]))
        if roll == 2:
            return (good & ~0xF00) | (int(rng.choice([x for x in (0, 1, 3, 5, 7, 9, 11, 13, 15) if x != d])) << 8)
        if roll == 3:
            return good | (1 << int(rng.choice([4, 5, 6, 7, 13, 14, 16, 20, 23])))
        if roll == 4:
            return good | (1 << 12)
        # A valid FINAL header, which ends the experiment early
        return good ^ 0x03 | (int(rng.integers(2)) << 12)

    # Frames and the model

    def build_frames(self):
        rng = self.rng
        self.experiment = generate(self.d, self.rounds, int(rng.integers(1 << 30)),
                                   init_basis=self.init_basis, final_basis=self.final_basis,
                                   density=self.density, faults=self.faults, **self.noise)
        for attempt in range(12):
            self.attempts = attempt + 1
            self.link_faults = self.pick_link_faults() if attempt < 11 else []
            if self.kind == "link_loss":
                self.add_link_loss()
            self.frames = self.experiment.frames(link_faults=self.link_faults,
                                                 period=self.period)
            self.garble_padding()
            if self.settle():
                return
        sys.exit(f"gen: experiment {self.index}: no stimulus clear of the timer edges")

    def add_link_loss(self):
        rng = self.rng
        d = self.d
        limit = self.regs["LINK_LIMIT"]
        r = int(rng.integers(d, max(d + 1, self.rounds - 1)))
        if self.chance(0.5):
            self.link_faults = [f for f in self.link_faults if f[1] < r - 1]
            self.link_faults.append(("round", r, r + limit + 1 + int(rng.integers(0, 20))))
        else:
            size = limit + 1
            if r + size >= self.rounds:
                self.link_faults.append(("round", r, r + limit + 1))
            else:
                self.link_faults = [f for f in self.link_faults if f[1] < r - 1]
                self.link_faults.append(("gap", r, size))

    def garble_padding(self):
        """Set unused bits of some fields, and flags of the FINAL frame, which must be ignored."""
        rng = self.rng
        d = self.d
        sw, fw = syndrome_words(d), flag_words(d)
        for frame in self.frames:
            if frame.note == "final" and self.chance(0.5):
                n = 2 * d * d - 1
                frame.words = encode_final(d, frame.round, self.final_basis,
                                           self.experiment.data_final,
                                           leak=(rng.random(n) < 0.2).astype(np.uint8),
                                           erase=(rng.random(n) < 0.2).astype(np.uint8))
            if len(frame.words) != frame_words(d) or not self.chance(0.1):
                continue
            if crc32_words(frame.words[:-1]) != frame.words[-1]:
                continue
            words = list(frame.words)
            field_bits = d * d if frame.note == "final" else d * d - 1
            spare = 32 * sw - field_bits
            if spare:
                words[1 + sw] |= int(rng.integers(1, 1 << spare)) << (32 - spare)
            spare = 32 * fw - (2 * d * d - 1)
            if spare:
                words[1 + sw + fw] |= int(rng.integers(1, 1 << spare)) << (32 - spare)
                words[1 + sw + 2 * fw] |= int(rng.integers(1, 1 << spare)) << (32 - spare)
            frame.words = reseal(words)

    def arrivals(self, frames):
        """Cycle of each frame's last word, with frames sent one after another."""
        result = []
        free = 0
        for frame in frames:
            start = max(frame.send_cycle, free)
            free = start + len(frame.words) + len(frame.words) // 8
            result.append(free + 4)
        return result

    def run_model(self):
        model = InstanceModel(self.d, self.init_basis, regs={k: self.regs[k] for k in DEFAULT_REGS})
        for frame, cycle in zip(self.frames, self.arrivals(self.frames)):
            model.feed_frame(frame.words, cycle, frame.last)
        for after, rnd, basis, raw, tag in self.requests:
            after = len(self.frames) if after == AFTER_FINAL else min(after, len(self.frames))
            model.feed_request(rnd, basis, raw, tag, after_frame=after)
        for kind, after in self.controls:
            model.disable(after_frame=after)
        last = max((frame.send_cycle for frame in self.frames), default=0) + 100000
        model.advance(last)
        self.model, self.probe = probed_results(model)
        return self.model

    def timer_clash(self):
        """Index of the first frame that arrives near a round-timer expiry."""
        for frame, elapsed, timeout in self.probe.arrivals:
            if elapsed < timeout:
                distance = timeout - elapsed
            else:
                distance = min(elapsed % timeout, timeout - elapsed % timeout)
            if distance < TIMER_MARGIN:
                return frame
        return None

    def settle(self):
        """Fix the frames so the result does not hang on decode time."""
        for _ in range(40):
            self.run_model()
            clash = self.timer_clash()
            if clash is not None:
                self.frames[clash].send_cycle += 2 * TIMER_MARGIN
                self.frames.sort(key=lambda frame: frame.send_cycle)
                continue
            causes = self.model.lost_causes
            if not causes:
                return True
            if self.kind == "capped" and causes == {LOST_CAPPED}:
                return self.hold_after_loss(HOLD_CAPPED, 1)
            if self.kind == "link_loss" and causes == {LOST_LINK}:
                return self.hold_after_loss(HOLD_LINK, 0)
            return False
        return False

    def hold_after_loss(self, hold, skip):
        """Delay the frames from the loss on, so the loss finds no window in flight.

        A decode loss comes after the frame that launched the window, so skip
        is 1 there. A link loss comes at its own frame, which is held too.
        """
        # The model stops a gap fill at the loss, where the instance may finish it
        if self.probe.lost_in_fill:
            return False
        first = self.probe.lost_at + skip
        for frame in self.frames[first:]:
            frame.send_cycle += hold
        cause = self.probe.lost_cause
        self.run_model()
        if self.model.lost_causes != {cause} or self.timer_clash() is not None:
            return False
        self.settings["lost_checks"] = 1 if self.probe.lost_at < len(self.frames) - 1 else 0
        return True

    # Requests

    def add_requests(self):
        rng = self.rng
        d = self.d
        final = self.rounds
        frames = len(self.frames)
        done = self.model.done
        count = int(rng.integers(1, max(2, frames // max(2, d // 2)) + 1))
        count = min(count, 120)
        for _ in range(count):
            after = int(rng.integers(0, frames + 1))
            sent = max([f.round for f in self.frames[:after]], default=0)
            roll = rng.random()
            if roll < 0.55:
                rnd = int(rng.integers(max(0, sent - 3 * d), sent + 2 * d + 1))
            elif roll < 0.70:
                rnd = int(rng.integers(0, sent + 1))
            elif roll < 0.80:
                rnd = max(0, sent - 256 - int(rng.integers(HISTORY_MARGIN, 200)))
            elif roll < 0.90:
                rnd = final + int(rng.integers(0, 60))
            else:
                rnd = int(rng.integers(0, 1 << 32))
            self.request(after, rnd)
        if done and self.kind in ("plain", "apb_reset"):
            for _ in range(int(rng.integers(0, 6))):
                self.request(AFTER_FINAL, int(rng.integers(max(0, final - 300), final + 10)))
        if self.kind == "disable":
            self.request(self.cut - 1, self.cut_round + 2 * d + 3)

    def request(self, after, rnd):
        tag = (self.tag_base + len(self.requests)) & 0xFF
        self.requests.append((after, rnd & 0xFFFFFFFF, int(self.rng.integers(2)),
                              int(self.rng.integers(2)), tag))

    def order_requests(self):
        key = lambda request: (1 << 40) if request[0] == AFTER_FINAL else request[0]
        self.requests.sort(key=key)
        self.requests = [(a, r, b, m, (self.tag_base + k) & 0xFF)
                         for k, (a, r, b, m, _) in enumerate(self.requests)]

    def trim_pending(self):
        """Keep the requests pending at the disable within the FIFO of 16."""
        marker = self.cut_round + 2 * self.d + 3
        while True:
            self.run_model()
            pending = sum(1 for _, _, status in self.model.responses if status == 1)
            if pending <= 14 and any(q[1] == marker for q in self.requests):
                return
            if pending > 14:
                spare = [k for k, q in enumerate(self.requests) if q[1] != marker]
                self.requests.pop(spare[-1])
            if not any(q[1] == marker for q in self.requests):
                self.request(self.cut - 1, marker)
            self.order_requests()

    def history_clash(self):
        """Requests answered close to the edge of the 256-round history."""
        bad = set()
        for rnd, status, commit in self.probe.decided:
            if commit is not None and status in (0, 2) and abs(rnd + 256 - commit) < HISTORY_MARGIN:
                bad.add(rnd)
        return bad

    def finish(self):
        """Cut, requests and the final model run."""
        rng = self.rng
        if self.kind == "disable":
            finals = [k for k, frame in enumerate(self.frames) if frame.note == "final"]
            end = min(finals + [len(self.frames)])
            self.cut = int(rng.integers(max(2, end // 3), max(3, end)))
            self.frames = self.frames[:self.cut]
            self.cut_round = max(frame.round for frame in self.frames)
            self.controls.append(("disable", self.cut))
            self.settings.update(action=ACTIONS["disable"], disable_wait=int(rng.integers(50, 800)))
            self.run_model()
        self.add_requests()
        self.order_requests()
        for _ in range(10):
            self.run_model()
            bad = self.history_clash()
            if not bad:
                break
            self.requests = [q for q in self.requests if q[1] not in bad]
            self.order_requests()
        if self.kind == "disable":
            self.trim_pending()

        last = max((frame.send_cycle for frame in self.frames), default=0)
        if self.kind == "core_reset":
            self.settings.update(action=ACTIONS["core_reset"],
                                 action_at=int(rng.integers(300, max(400, last + 2000))),
                                 reset_cycles=int(rng.integers(13, 300)),
                                 reset_access=int(rng.integers(0, 3)),
                                 reset_delay=int(rng.integers(1, 7)))
        if self.kind == "apb_reset":
            self.settings.update(action=ACTIONS["apb_reset"],
                                 action_at=int(rng.integers(300, max(400, last))),
                                 reset_cycles=int(rng.integers(4, 12)))
        self.settings.update(gap_percent=int(rng.choice([0, 5, 10, 20, 30])),
                             rsp_stall_percent=int(rng.choice([0, 20, 50, 80])),
                             tinj_idle=int(rng.integers(0, 200)))

    # Output

    def write(self, base):
        result = self.model
        d = self.d
        geom = geometry(d)
        with open(base + ".frames", "w") as handle:
            for frame in self.frames:
                fields = [frame.send_cycle, frame.round, len(frame.words), len(frame.last)]
                fields = [str(v) for v in fields + list(frame.last)]
                fields += [f"{w & 0xFFFFFFFF:08x}" for w in frame.words]
                handle.write(" ".join(fields) + "\n")
        with open(base + ".notes", "w") as handle:
            for index, frame in enumerate(self.frames):
                handle.write(f"{index} round {frame.round} cycle {frame.send_cycle} {frame.note}\n")
        with open(base + ".req", "w") as handle:
            for after, rnd, basis, raw, tag in self.requests:
                handle.write(f"{after} {rnd} {basis} {raw} {tag}\n")
        with open(base + ".ff", "w") as handle:
            for tag, outcome, status in result.responses:
                handle.write(f"{tag} {outcome} {status}\n")
        with open(base + ".trace", "w") as handle:
            for t in (TYPE_X, TYPE_Z):
                # Every window of a stress run uses the reset table, generation 0, without
                # correlation, so its marker carries no mark bits
                for first, count, corrections in result.windows[t]:
                    handle.write(f"W {t} {first} {count} {len(corrections)} 0 0\n")
                    for kind, rnd, index in sorted(corrections):
                        handle.write(f"C {kind} {rnd} {index}\n")
        with open(base + ".events", "w") as handle:
            for t in (TYPE_X, TYPE_Z):
                for rnd, events in result.events[t]:
                    mask = sum(1 << int(a) for a in np.flatnonzero(events))
                    if mask:
                        handle.write(f"{t} {rnd} {mask:x}\n")
        with open(base + ".geom", "w") as handle:
            for t in (TYPE_X, TYPE_Z):
                for a, support in enumerate(geom.support[t]):
                    handle.write(f"{t} {a} {len(support)} {' '.join(str(q) for q in support)}\n")

        last = max((frame.send_cycle for frame in self.frames), default=0)
        settings = {
            "distance": d,
            "init_basis": self.init_basis,
            "final_basis": self.final_basis,
            "final_round": -1,
            "final_valid": 0,
            "expect_lost": sum(1 << cause for cause in result.lost_causes),
            "watchdog": last + 80000,
            "commit_round": -1 if result.commit_round is None else result.commit_round,
        }
        for level in range(1, 5):
            settings[f"spacing_{level}"] = self.regs[f"GRANT_SPACING_{level}"]
        if result.done:
            first, count, _ = result.windows[TYPE_X][-1]
            basis, outcome, raw = result.final
            settings.update(final_round=first + count - 1, final_valid=1, final_basis=basis,
                            final_basis_out=basis,
                            final_outcome=outcome, final_raw=raw)
        settings.update(self.settings)
        irq = sum(1 << bit for bit in result.irq)
        with open(base + ".cfg", "w") as handle:
            for key, value in settings.items():
                handle.write(f"{key} {int(value)}\n")
            for name in REGISTERS:
                if name in self.regs:
                    handle.write(f"write {REGISTERS[name]:03x} {self.regs[name]:08x}\n")
            for name in COUNTERS:
                handle.write(f"check {REGISTERS[name]:03x} {result.counters[name]:08x} ffffffff {name}\n")
            handle.write(f"check {REGISTERS['IRQ_STATUS']:03x} {irq:08x} {IRQ_KNOWN:08x} IRQ_STATUS\n")

    def summary(self):
        result = self.model
        statuses = [0, 0, 0, 0]
        for _, _, status in result.responses:
            statuses[status] += 1
        notes = {}
        for frame in self.frames:
            if frame.note not in ("round", "final"):
                notes[frame.note] = notes.get(frame.note, 0) + 1
        faults = " ".join(f"{k}={v}" for k, v in sorted(notes.items())) or "none"
        causes = ",".join(str(c) for c in sorted(result.lost_causes)) or "none"
        counters = " ".join(f"{k}={v}" for k, v in result.counters.items() if v)
        return (f"{self.kind} ({self.attempts} draws) d={self.d} bases {self.init_basis}/{self.final_basis} "
                f"{self.rounds} rounds at {100 * self.density:.1f}%, {len(self.frames)} frames "
                f"(link {faults}), {len(result.windows[TYPE_X])} windows, responses "
                f"OK {statuses[0]} LOST {statuses[1]} EXPIRED {statuses[2]} INVALID {statuses[3]}, "
                f"lost {causes}; {counters}")


def main():
    parser = argparse.ArgumentParser(description="Write a random stress scenario for the top-level testbench.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    parser.add_argument("--cycles", type=int, default=40000,
                        help="core cycles of frames to spread over the experiments")
    parser.add_argument("--experiments", type=int, default=0, help="0 picks 3 to 6")
    parser.add_argument("--kinds", default="", help="comma-separated kinds to cycle through")
    parser.add_argument("--distance", type=int, default=0)
    parser.add_argument("--min-rounds", type=int, default=0)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    count = args.experiments or int(rng.integers(3, 7))
    print(f"gen: stress seed {args.seed}, {count} experiments, {args.cycles} cycles")
    budget = args.cycles // count
    experiments = []
    tag_base = int(rng.integers(256))
    for index in range(count):
        kinds = [k for k in args.kinds.split(",") if k]
        kind = kinds[index % len(kinds)] if kinds else None
        exp = StressExperiment(rng, index, budget, tag_base, kind, args.distance or None,
                                args.min_rounds)
        exp.finish()
        tag_base = (tag_base + len(exp.requests)) & 0xFF
        experiments.append(exp)
        print(f"gen: e{index}: {exp.summary()}")

    with open(os.path.join(args.out, "test.cfg"), "w") as handle:
        handle.write("scenario plain\n")
        handle.write(f"experiments {count}\n")
    for index, exp in enumerate(experiments):
        exp.write(os.path.join(args.out, f"e{index}"))
    print("gen: done")


if __name__ == "__main__":
    main()
