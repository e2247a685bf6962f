"""Experiment and frame generator."""

from dataclasses import dataclass, field

import numpy as np

from . import TYPE_X, TYPE_Z
from .frames import (FRAME_FINAL, FRAME_ROUND, crc32_words, encode_final,
                     encode_round, frame_words, header)
from .geometry import geometry

ROUND_CYCLES = 80
PAULI_FLIPS = {"X": (1, 0), "Y": (1, 1), "Z": (0, 1)}


@dataclass
class Frame:
    words: list
    round: int
    send_cycle: int
    note: str = ""
    last: list = None

    def __post_init__(self):
        if self.last is None:
            self.last = [len(self.words) - 1]

    def tlast(self):
        flags = [0] * len(self.words)
        for k in self.last:
            flags[k] = 1
        return flags


def fixed_type(init_basis):
    """Stabilizer type whose round-0 value the initial state fixes."""
    return TYPE_Z if init_basis == 0 else TYPE_X


def measured_type(basis):
    """Stabilizer type that a data measurement in this basis reproduces."""
    return TYPE_Z if basis == 0 else TYPE_X


def event_probability(d, p_data, p_meas):
    """Mean detection-event probability per ancilla and round in the bulk."""
    geom = geometry(d)
    flip = 2.0 * p_data / 3.0
    total = 0.0
    for support in geom.support[TYPE_Z]:
        keep = (1 - 2 * flip) ** len(support) * (1 - 2 * p_meas) ** 2
        total += (1 - keep) / 2
    return total / geom.n_anc


def rates_for_density(d, density):
    """Data and measurement error rates that give the density of events.

    The measurement error rate is held at half the data error rate, and X, Y
    and Z data errors are equally likely.
    """
    low, high = 0.0, 0.75
    for _ in range(60):
        mid = (low + high) / 2
        if event_probability(d, mid, mid / 2) < density:
            low = mid
        else:
            high = mid
    return low, low / 2


class Experiment:
    def __init__(self, d, rounds, seed, init_basis, final_basis):
        self.d = d
        self.rounds = rounds
        self.seed = seed
        self.init_basis = init_basis
        self.final_basis = final_basis
        self.geom = geometry(d)
        self.syndromes = None
        self.stabilizers = None
        self.flags = None
        self.data_final = None
        self.logical = None
        self.faults = []
        self.error_history = []

    @property
    def final_round(self):
        return self.rounds

    def detection_events(self, t):
        """Events per round 0..F of type t for a clean link, before carry."""
        geom = self.geom
        rows = np.zeros((self.rounds + 1, geom.n_anc), dtype=np.uint8)
        previous = np.zeros(geom.n_anc, dtype=np.uint8)
        for r in range(self.rounds):
            s = self.syndromes[t][r]
            if r > 0 or t == fixed_type(self.init_basis):
                rows[r] = s ^ previous
            previous = s
        if t == measured_type(self.final_basis) and (self.rounds > 0 or t == fixed_type(self.init_basis)):
            rows[self.rounds] = geom.syndrome(t, self.data_final) ^ previous
        return rows

    def error_parity(self, basis, rnd):
        """Parity of the data errors up to round rnd that flip a basis outcome."""
        x_error, z_error = self.error_history[rnd]
        error = x_error if basis == 0 else z_error
        return int(error @ self.geom.logical_mask(basis)) % 2

    def raw_parity(self):
        return int(self.data_final @ self.geom.logical_mask(self.final_basis)) % 2

    def frames(self, link_faults=(), jitter=0, seed=None, period=ROUND_CYCLES):
        """Frames in send order.

        link_faults is a list of tuples, each naming a kind and a round:
        ('drop', r), ('crc', r), ('truncate', r[, words]), ('no_tlast', r),
        ('long', r), ('header', r[, value]), ('round', r, number),
        ('duplicate', r[, delay]), ('late', r[, delay]), ('gap', r, count),
        ('delay', r, cycles). Round self.rounds is the FINAL frame.
        """
        rng = np.random.default_rng(self.seed + 1 if seed is None else seed)
        d = self.d
        frames = []
        for r in range(self.rounds + 1):
            cycle = r * period + (int(rng.integers(-jitter, jitter + 1)) if jitter else 0)
            if r < self.rounds:
                words = encode_round(d, r, self.syndromes[TYPE_X][r], self.syndromes[TYPE_Z][r],
                                     self.flags["leak"][r], self.flags["erase"][r])
                note = "round"
            else:
                words = encode_final(d, r, self.final_basis, self.data_final)
                note = "final"
            frames.append(Frame(words, r, max(cycle, 0), note))

        extra = []
        dropped = set()
        for fault in link_faults:
            kind, r = fault[0], fault[1]
            frame = frames[r]
            args = fault[2:]
            if kind == "drop":
                dropped.add(r)
            elif kind == "gap":
                dropped.update(range(r, r + args[0]))
            elif kind == "crc":
                frame.words = frame.words[:-1] + [frame.words[-1] ^ 0x00010000]
                frame.note = "crc"
            elif kind == "truncate":
                keep = args[0] if args else len(frame.words) - 1
                frame.words = frame.words[:keep]
                frame.last = [keep - 1]
                frame.note = "truncate"
            elif kind == "no_tlast":
                frame.last = []
                frame.note = "no_tlast"
            elif kind == "long":
                frame.words = frame.words + [0]
                frame.last = [len(frame.words) - 1]
                frame.note = "long"
            elif kind == "header":
                value = args[0] if args else frame.words[0] ^ 0x01000000
                frame.words = reseal([value] + frame.words[1:-1])
                frame.note = "header"
            elif kind == "round":
                frame.words = reseal([frame.words[0], args[0]] + frame.words[2:-1])
                frame.note = "round"
            elif kind == "duplicate":
                delay = args[0] if args else period // 2
                extra.append(Frame(list(frame.words), r, frame.send_cycle + delay, "duplicate",
                                   list(frame.last)))
            elif kind == "late":
                delay = args[0] if args else 4 * period
                frame.send_cycle += delay
                frame.note = "late"
            elif kind == "delay":
                frame.send_cycle += args[0]
                frame.note = "delay"
            else:
                raise ValueError(f"unknown link fault {kind}")
        sent = [f for f in frames if f.round not in dropped] + extra
        sent.sort(key=lambda f: f.send_cycle)
        return sent


def reseal(words):
    return list(words) + [crc32_words(words)]


def generate(d, rounds, seed, init_basis=0, final_basis=0, p_data=0.0, p_meas=0.0,
             density=None, leak_rate=0.0, erase_rate=0.0, stuck=(), hot=(), faults=None,
             random_faults=True, p_depol=0.0):
    """Simulate one memory experiment of `rounds` syndrome rounds and a FINAL round.

    density, when given, sets p_data and p_meas (rates_for_density). p_data
    may instead give one rate per data qubit, and p_meas one rate per ancilla
    in frame order (X ancillas, then Z). p_depol adds depolarizing data
    faults, X, Y and Z each with a third of the rate, scalar or per data
    qubit, drawn after the other data errors of a round. Explicit
    faults are tuples ('data', round, qubit, pauli) with round 0..rounds (an
    error just before that round's measurement), ('meas', round, type,
    ancilla), ('leak', round, qubit) and ('erase', round, qubit) with qubit in
    the frame numbering. stuck lists (type, ancilla) pairs whose measurement
    flips every round; hot lists (type, ancilla, rate) with an extra
    measurement error rate.
    """
    geom = geometry(d)
    rng = np.random.default_rng(seed)
    exp = Experiment(d, rounds, seed, init_basis, final_basis)
    if density is not None:
        p_data, p_meas = rates_for_density(d, density)
    exp.p_data, exp.p_meas, exp.p_depol = p_data, p_meas, p_depol
    n_data, n_anc, n_qubits = geom.n_data, geom.n_anc, geom.n_qubits
    p_meas_of = [p_meas, p_meas]
    if np.ndim(p_data):
        p_data = np.asarray(p_data, dtype=float)
        if p_data.shape != (n_data,):
            raise ValueError("p_data needs one rate per data qubit")
    if np.ndim(p_depol):
        p_depol = np.asarray(p_depol, dtype=float)
        if p_depol.shape != (n_data,):
            raise ValueError("p_depol needs one rate per data qubit")
    depolarizing = np.any(np.asarray(p_depol) > 0.0)
    if np.ndim(p_meas):
        p_meas = np.asarray(p_meas, dtype=float)
        if p_meas.shape != (2 * n_anc,):
            raise ValueError("p_meas needs one rate per ancilla")
        p_meas_of = [p_meas[:n_anc], p_meas[n_anc:]]

    # Ideal data pattern in the final basis
    if init_basis == final_basis:
        other = geom.check[measured_type(1 - final_basis)]
        pick = rng.integers(0, 2, other.shape[0])
        ideal = (pick @ other % 2).astype(np.uint8)
    else:
        ideal = rng.integers(0, 2, n_data).astype(np.uint8)
    exp.logical = int(ideal @ geom.logical_mask(final_basis)) % 2

    # Reference of the type the initial state leaves random
    reference = [np.zeros(n_anc, dtype=np.uint8), np.zeros(n_anc, dtype=np.uint8)]
    free = 1 - fixed_type(init_basis)
    if init_basis == final_basis:
        reference[free] = rng.integers(0, 2, n_anc).astype(np.uint8)
    else:
        reference[free] = geom.syndrome(free, ideal)

    # Collect explicit faults per round
    explicit = {}
    for fault in faults or ():
        explicit.setdefault(fault[1], []).append(fault)

    x_error = np.zeros(n_data, dtype=np.uint8)
    z_error = np.zeros(n_data, dtype=np.uint8)
    syndromes = [np.zeros((rounds, n_anc), np.uint8), np.zeros((rounds, n_anc), np.uint8)]
    stabilizers = [np.zeros((rounds, n_anc), np.uint8), np.zeros((rounds, n_anc), np.uint8)]
    leak = np.zeros((rounds + 1, n_qubits), dtype=np.uint8)
    erase = np.zeros((rounds + 1, n_qubits), dtype=np.uint8)
    hot_rates = [np.zeros(n_anc), np.zeros(n_anc)]
    for t, a, rate in hot:
        hot_rates[t][a] = rate

    def apply_pauli(q, pauli, r, cause):
        fx, fz = PAULI_FLIPS[pauli]
        x_error[q] ^= fx
        z_error[q] ^= fz
        exp.faults.append(("data", r, q, pauli, cause))

    for r in range(rounds + 1):
        final = r == rounds

        # Flags of this round, syndrome rounds only
        if not final and random_faults:
            leak[r] = rng.random(n_qubits) < leak_rate
            erase[r] = rng.random(n_qubits) < erase_rate
        for fault in explicit.get(r, ()):
            if fault[0] in ("leak", "erase") and not final:
                (leak if fault[0] == "leak" else erase)[r, fault[2]] = 1

        # Data errors before the measurement
        if random_faults:
            for q in np.flatnonzero(rng.random(n_data) < p_data):
                apply_pauli(int(q), "XYZ"[rng.integers(3)], r, "random")
            for q in range(n_data):
                if erase[r, q]:
                    pauli = "IXYZ"[rng.integers(4)]
                    if pauli != "I":
                        apply_pauli(q, pauli, r, "erased")
                elif leak[r, q] and rng.random() < 0.5:
                    apply_pauli(q, "XYZ"[rng.integers(3)], r, "leaked")

            # Draw depolarizing faults only when asked, so older seeds keep their runs
            if depolarizing:
                strike = rng.random(n_data) < p_depol
                paulis = rng.integers(3, size=n_data)
                for q in np.flatnonzero(strike):
                    apply_pauli(int(q), "XYZ"[paulis[q]], r, "depolarizing")
        for fault in explicit.get(r, ()):
            if fault[0] == "data":
                apply_pauli(fault[2], fault[3], r, "explicit")
        exp.error_history.append((x_error.copy(), z_error.copy()))
        if final:
            break

        # Round 0 sets the outcome when the initial state leaves it random
        if r == 0 and init_basis != final_basis:
            error = x_error if final_basis == 0 else z_error
            exp.logical = int((ideal ^ error) @ geom.logical_mask(final_basis)) % 2

        # Measure both types
        for t in (TYPE_X, TYPE_Z):
            error = z_error if t == TYPE_X else x_error
            true = reference[t] ^ geom.syndrome(t, error)
            stabilizers[t][r] = true
            flips = np.zeros(n_anc, dtype=np.uint8)
            if random_faults:
                flips |= rng.random(n_anc) < p_meas_of[t]
                flips |= rng.random(n_anc) < hot_rates[t]
                for a in range(n_anc):
                    flag = geom.ancilla_qubit(t, a)
                    if erase[r, flag] and rng.random() < 0.5:
                        flips[a] ^= 1
                    elif leak[r, flag] and rng.random() < 0.25:
                        flips[a] ^= 1
            for fault in explicit.get(r, ()):
                if fault[0] == "meas" and fault[2] == t:
                    flips[fault[3]] ^= 1
            for a in np.flatnonzero(flips):
                exp.faults.append(("meas", r, t, int(a)))
            measured = true ^ flips
            for entry in stuck:
                st, sa = entry[0], entry[1]
                if st == t and (len(entry) < 4 or entry[2] <= r < entry[3]):
                    measured[sa] = r & 1
            syndromes[t][r] = measured

    # Final data measurement in the final basis
    error = x_error if final_basis == 0 else z_error
    exp.data_final = ideal ^ error
    exp.syndromes = syndromes
    exp.stabilizers = stabilizers
    exp.flags = {"leak": leak[:rounds], "erase": erase[:rounds]}
    exp.residual = (x_error.copy(), z_error.copy())
    return exp
