#!/usr/bin/env python3
"""Window manager vectors: queue records, expected layer loads, decoder answers and trace."""

import argparse
import random

import numpy as np

from ambmodel import BASIS_X, BASIS_Z, TYPE_X, TYPE_Z
from ambmodel.correlate import decode_correlated, mark_qubit
from ambmodel.decoder import DECODE_OK, DECODE_CAPPED, SPACE, TIME, Layer, Shape, decode_window
from ambmodel.geometry import Geometry

# Widths of the queue record and layer load fields
MAX_ANC = 60
MAX_DATA = 121
MARKER = 2

# Record status
NORMAL = 0
ERASED = 1
FINAL = 2

# How an experiment ends
END_FINAL = 0
END_BUDGET = 1
END_CAPPED = 2
END_ABANDON = 3
END_RESET = 4
END_CUT = 5
END_BUDGET_LOAD = 6

DEFAULT_BUDGET = 12000
GENERATIONS = 16
MAX_WEIGHT = 15

# Pass-1 corrections of a correlated window: the model's, or random ones that only test routing
FIRST_MODEL = 0
FIRST_RANDOM = 1


def measured_type(basis):
    return TYPE_Z if basis == BASIS_Z else TYPE_X


def fixed_type(init_basis):
    return TYPE_Z if init_basis == BASIS_Z else TYPE_X


def pack(values, bits):
    word = 0
    for k, value in enumerate(values):
        word |= int(value) << (bits * k)
    return word


class Record:
    def __init__(self, status, basis, raw, events, time_weight, leak, erase):
        self.status = status
        self.basis = basis
        self.raw = raw
        self.events = events
        self.time_weight = time_weight
        self.leak = leak
        self.erase = erase


def make_records(geom, rng, final_round, final_basis, density, flag_density, erase_rate):
    """Rounds 0 to final_round - 1 and the FINAL record, as detection would queue them."""
    n_anc, n_data = geom.n_anc, geom.n_data
    records = []
    for rnd in range(final_round + 1):
        events = [np.zeros(MAX_ANC, dtype=np.uint8) for _ in range(2)]
        weights = [np.full(MAX_ANC, 2, dtype=np.uint8) for _ in range(2)]
        leak = np.zeros(MAX_DATA, dtype=np.uint8)
        erase = np.zeros(MAX_DATA, dtype=np.uint8)
        if rnd == final_round:
            t = measured_type(final_basis)
            events[t][:n_anc] = rng.random(n_anc) < density
            for other in range(2):
                weights[other][:n_anc] = rng.integers(0, 3, n_anc)
            records.append(Record(FINAL, final_basis, int(rng.integers(2)), events, weights, leak, erase))
            continue
        if rng.random() < erase_rate:
            for t in range(2):
                weights[t][:] = 0
            records.append(Record(ERASED, 0, 0, events, weights, leak, erase))
            continue
        for t in range(2):
            events[t][:n_anc] = rng.random(n_anc) < density
            odd = rng.random(n_anc) < flag_density
            weights[t][:n_anc] = np.where(odd, rng.integers(0, 2, n_anc), 2)
        leak[:n_data] = rng.random(n_data) < flag_density
        erase[:n_data] = rng.random(n_data) < flag_density / 2
        records.append(Record(NORMAL, 0, 0, events, weights, leak, erase))
    return records


def plan_tables(windows, rng, copy_rate, hold):
    """Table generation of each window and the cycles the table stays not ready before it.

    The first window's hold follows the start, every other one follows the previous commit. A
    window whose generation differs from the one before it gets a copy at that commit.
    """
    generation = int(rng.integers(GENERATIONS))
    for index, w in enumerate(windows):
        if index > 0 and rng.random() < copy_rate:
            generation = (generation + 1) % GENERATIONS
        w.generation = generation
        w.hold = int(rng.integers(hold[0], hold[1] + 1)) if rng.random() < 0.7 else 0


def layer_load(record, t, layer, carry, blank):
    """One type's layer as the window manager must hand it to the decoder."""
    events = record.events[t].copy()
    if layer == 0:
        events ^= carry
    time_weight = record.time_weight[t].copy()
    space_weight = np.where(record.erase == 1, 0, np.where(record.leak == 1, 1, 2)).astype(np.uint8)
    if record.status == FINAL:
        time_weight[:] = 2
        space_weight[:] = 2
    if blank:
        events[:] = 0
        space_weight[:] = 2
    return events, time_weight, space_weight


class Window:
    pass


def has_graph(shape):
    return shape.layers >= (2 if shape.bottom_open else 1)


def random_first(geom, rng, shape):
    """Pass-1 corrections of any kind, layer and index, with a random mark status."""
    corrections = []
    for _ in range(int(rng.integers(0, 40))):
        kind = SPACE if rng.random() < 0.7 else TIME
        layer = int(rng.integers(0, max(shape.layers, 1)))
        index = int(rng.integers(0, geom.n_data if kind == SPACE else geom.n_anc))
        corrections.append((kind, layer, index))
    overflow = bool(rng.random() < 0.3)
    applied = bool(rng.random() < 0.5) and not overflow
    return corrections, (overflow, applied)


def plan_correlated(geom, rng, w, model_layers, first_mode):
    """Both passes of a correlated window: pass 1 with its mark qubits, pass 2 to commit."""
    shapes = [shape if has_graph(shape) else None for shape in w.shapes]
    weights = tuple(int(rng.choice((0, 1, 2, int(rng.integers(0, MAX_WEIGHT + 1)), MAX_WEIGHT)))
                    for _ in range(2))
    w.corr_weight = list(weights)
    passes = decode_correlated(geom, model_layers, shapes, weights)
    second = [[], []]
    for t in (TYPE_X, TYPE_Z):
        w.pass1[t], w.marks[t] = [], (False, False)
        if passes[t] is None:
            continue
        assert passes[t].first.status == DECODE_OK and passes[t].second.status == DECODE_OK
        second[t] = list(passes[t].second.corrections)
        if first_mode == FIRST_RANDOM:
            w.pass1[t], w.marks[t] = random_first(geom, rng, w.shapes[t])
            continue
        for kind, layer, qubit in passes[t].first.corrections:
            if kind == SPACE:
                qubit = mark_qubit(geom, t, (kind, layer, qubit), model_layers[t][layer].space_weight)
            w.pass1[t].append((kind, layer, qubit))
        w.marks[t] = (passes[t].overflow, passes[t].applied)
        rng.shuffle(w.pass1[t])
    return second


def plan_experiment(geom, rng, records, init_basis, end, end_window, delays, correlate=False,
                    first_mode=FIRST_MODEL):
    """Windows of one experiment, from the launch and final rules, with the decoder's answers."""
    d = geom.d
    final_round = len(records) - 1
    carry = [np.zeros(MAX_ANC, dtype=np.uint8) for _ in range(2)]
    head = 0
    windows = []
    while True:
        index = len(windows)
        w = Window()
        w.first = head
        w.final = final_round <= head + 2 * d - 1
        w.final_round = final_round if w.final else 0
        w.final_basis = records[final_round].basis if w.final else 0
        w.final_raw = records[final_round].raw if w.final else 0
        loaded = final_round - head + 1 if w.final else 2 * d
        w.commit = loaded if w.final else d
        w.shapes = []
        w.loads = [[], []]
        w.corrections = [[], []]
        w.trace = [[], []]
        w.status = [DECODE_OK, DECODE_OK]
        w.delay = [delays(), delays()]
        w.pass1 = [[], []]
        w.first_status = [DECODE_OK, DECODE_OK]
        w.first_delay = [0, 0]
        w.second_start = [0, 0]
        w.first_pulse = [1, 1]
        w.marks = [(False, False), (False, False)]
        w.corr_weight = [1, 1]
        if correlate:
            w.first_delay = [delays(), delays()]
            w.delay = [w.first_delay[t] + delays() for t in (TYPE_X, TYPE_Z)]
            w.second_start = [(w.first_delay[t] + w.delay[t]) // 2 for t in (TYPE_X, TYPE_Z)]
        toggles = [np.zeros(MAX_ANC, dtype=np.uint8) for _ in range(2)]
        layers_of = [[], []]

        for t in (TYPE_X, TYPE_Z):
            bottom_open = index == 0 and t != fixed_type(init_basis)
            if w.final and t == measured_type(w.final_basis):
                shape = Shape(loaded, bottom_open, False)
            elif w.final:
                shape = Shape(loaded - 1, bottom_open, True)
            else:
                shape = Shape(loaded, bottom_open, True)
            w.shapes.append(shape)

            model_layers = layers_of[t]
            for layer in range(loaded):
                record = records[head + layer]
                blank = (layer == 0 and bottom_open) or (
                    record.status == FINAL and t != measured_type(record.basis))
                events, time_weight, space_weight = layer_load(record, t, layer, carry[t], blank)
                w.loads[t].append((layer, events, time_weight, space_weight))
                model_layers.append(Layer(events[:geom.n_anc], time_weight[:geom.n_anc],
                                          space_weight[:geom.n_data]))

        # A type without a detector layer decodes an empty graph, and sends no pass-1 end at
        # random, which the window manager must not need
        second = None
        if correlate:
            second = plan_correlated(geom, rng, w, layers_of, first_mode)
            w.first_pulse = [1 if has_graph(w.shapes[t]) or rng.random() < 0.5 else 0
                             for t in (TYPE_X, TYPE_Z)]

        for t in (TYPE_X, TYPE_Z):
            shape = w.shapes[t]
            if second is not None:
                corrections = second[t]
            elif not has_graph(shape):
                corrections = []
            else:
                result = decode_window(geom, t, layers_of[t], shape)
                assert result.status == DECODE_OK
                corrections = list(result.corrections)
            rng.shuffle(corrections)
            w.corrections[t] = corrections
            for kind, layer, qubit in corrections:
                if w.final or layer < d:
                    w.trace[t].append((kind, head + layer, qubit))
                if not w.final and kind == TIME and layer == d - 1:
                    toggles[t][qubit] ^= 1
            w.trace[t].sort()

        # A cut run ends while the window after end_window decodes, or after the final window
        last = end_window + 1 if end == END_CUT else end_window
        w.outcome = END_FINAL
        if index == last and end != END_FINAL:
            w.outcome = end
            w.delay = [10 * w.delay[0] + 1000, 10 * w.delay[1] + 1000]
            if correlate:
                w.first_delay = [10 * w.first_delay[0] + 500, 10 * w.first_delay[1] + 500]
                w.second_start = [(w.first_delay[t] + w.delay[t]) // 2 for t in (TYPE_X, TYPE_Z)]
        windows.append(w)
        if w.final or (index == last and end != END_FINAL):
            break
        carry = toggles
        head += d
    return windows


class Experiment:
    def __init__(self, d, init_basis, final_round, final_basis, seed, end=END_FINAL, end_window=0,
                 budget=DEFAULT_BUDGET, pace=(40, 90), density=0.08, flag_density=0.03,
                 erase_rate=0.05, delay=(5, 120), abandon_after=60, restart_after=40,
                 copy_rate=0.5, hold=(1, 64), correlate=False, first_mode=FIRST_MODEL):
        rng = np.random.default_rng(seed)
        self.correlate = correlate
        self.geom = Geometry(d)
        self.d = d
        self.init_basis = init_basis
        self.budget = budget
        self.end = end
        self.end_window = end_window
        self.abandon_after = abandon_after
        self.restart_after = restart_after
        self.records = make_records(self.geom, rng, final_round, final_basis, density, flag_density,
                                    erase_rate)
        arrival = 0
        self.arrival = []
        for _ in self.records:
            self.arrival.append(arrival)
            arrival += int(rng.integers(pace[0], pace[1] + 1))
        delays = lambda: int(rng.integers(delay[0], delay[1] + 1))
        self.windows = plan_experiment(self.geom, rng, self.records, init_basis, end, end_window,
                                       delays, correlate, first_mode)
        assert end_window < len(self.windows), "end window beyond the final window"
        plan_tables(self.windows, np.random.default_rng([seed, 1]), copy_rate, hold)


def write_experiment(handle, exp):
    handle.write(f"experiment {exp.d} {exp.init_basis} {exp.budget} {exp.end} {exp.end_window} "
                 f"{exp.abandon_after} {exp.restart_after} {int(exp.correlate)}\n")
    handle.write(f"records {len(exp.records)}\n")
    for record, arrival in zip(exp.records, exp.arrival):
        handle.write(
            f"r {record.status} {record.basis} {record.raw} {arrival} "
            f"{pack(record.events[TYPE_X], 1):x} {pack(record.events[TYPE_Z], 1):x} "
            f"{pack(record.time_weight[TYPE_X], 2):x} {pack(record.time_weight[TYPE_Z], 2):x} "
            f"{pack(record.leak, 1):x} {pack(record.erase, 1):x}\n")
    handle.write(f"windows {len(exp.windows)}\n")
    for w in exp.windows:
        handle.write(f"w {w.first} {int(w.final)} {w.final_round} {w.final_basis} {w.final_raw} "
                     f"{w.commit} {w.outcome} {w.generation} {w.hold}\n")
        for t in (TYPE_X, TYPE_Z):
            shape = w.shapes[t]
            handle.write(f"t {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)} "
                         f"{w.delay[t]} {w.status[t]} {len(w.loads[t])} {len(w.corrections[t])} "
                         f"{len(w.trace[t])}\n")
            for layer, events, time_weight, space_weight in w.loads[t]:
                handle.write(f"l {layer} {pack(events, 1):x} {pack(time_weight, 2):x} "
                             f"{pack(space_weight, 2):x}\n")
            for kind, layer, index in w.corrections[t]:
                handle.write(f"c {kind} {layer} {index}\n")
            for kind, rnd, index in w.trace[t]:
                handle.write(f"e {kind} {rnd} {index}\n")
            if exp.correlate:
                overflow, applied = w.marks[t]
                handle.write(f"p {w.first_delay[t]} {w.second_start[t]} {w.first_status[t]} "
                             f"{w.first_pulse[t]} {int(overflow)} {int(applied)} "
                             f"{w.corr_weight[t]} {len(w.pass1[t])}\n")
                for kind, layer, index in w.pass1[t]:
                    handle.write(f"f {kind} {layer} {index}\n")


def scenario(name, seed):
    rng = random.Random(seed)
    base = seed * 1000
    exps = []
    if name == "final_edge":
        # FINAL at kd+2d-1 makes window k final with 2d layers
        exps.append(Experiment(3, BASIS_Z, 2 * 3 + 2 * 3 - 1, BASIS_Z, base + 1))
        exps.append(Experiment(5, BASIS_X, 1 * 5 + 2 * 5 - 1, BASIS_X, base + 2))
        exps.append(Experiment(3, BASIS_Z, 3 * 3 + 2 * 3 - 1, BASIS_X, base + 3))
    elif name == "final_past_edge":
        # FINAL at kd+2d needs one more normal window first
        exps.append(Experiment(3, BASIS_Z, 2 * 3 + 2 * 3, BASIS_Z, base + 1))
        exps.append(Experiment(5, BASIS_X, 1 * 5 + 2 * 5, BASIS_Z, base + 2))
        exps.append(Experiment(7, BASIS_Z, 2 * 7, BASIS_X, base + 3))
    elif name == "backlog":
        # Every record is queued before the first window launches
        exps.append(Experiment(3, BASIS_Z, 31, BASIS_Z, base + 1, pace=(0, 0)))
        exps.append(Experiment(5, BASIS_X, 43, BASIS_Z, base + 2, pace=(0, 0)))
        exps.append(Experiment(3, BASIS_X, 20, BASIS_X, base + 3, pace=(0, 1)))
    elif name == "random":
        for k in range(6):
            d = rng.choice((3, 5, 7, 9, 11))
            final_round = rng.randint(2 * d, 6 * d)
            exps.append(Experiment(d, rng.randint(0, 1), final_round, rng.randint(0, 1),
                                   base + 10 + k, pace=(rng.choice((0, 20, 60)), 90),
                                   density=rng.choice((0.01, 0.03, 0.08)),
                                   delay=(0, rng.choice((10, 80, 300)))))
    elif name == "budget":
        # Over budget in window 2, then commit at exactly the budget and one cycle past it
        exps.append(Experiment(3, BASIS_Z, 20, BASIS_Z, base + 1, end=END_BUDGET, end_window=2,
                               budget=400, delay=(5, 60)))
        exps[-1].windows[2].delay = [2000, 30]
        exps.append(Experiment(3, BASIS_X, 11, BASIS_Z, base + 2, budget=300, density=0.0,
                               flag_density=0.0, erase_rate=0.0))
        exps[-1].windows[0].delay = [299, 299]
        exps.append(Experiment(3, BASIS_X, 11, BASIS_Z, base + 3, end=END_BUDGET, end_window=0,
                               budget=300, density=0.0, flag_density=0.0, erase_rate=0.0))
        exps[-1].windows[0].delay = [300, 10]
        # A backlog window whose budget runs out while its 2d layers load, before the decoders
        # start. Window 0 loads as its frames arrive, so its decoders start about 19 cycles after
        # its launch and it commits at about 23, while window 1 loads for about 37.
        exps.append(Experiment(11, BASIS_Z, 60, BASIS_X, base + 5, end=END_BUDGET_LOAD,
                               end_window=1, budget=30, pace=(0, 0), delay=(0, 0), density=0.0,
                               flag_density=0.0, erase_rate=0.0, copy_rate=0.0, hold=(0, 0)))
        exps.append(Experiment(5, BASIS_Z, 17, BASIS_X, base + 4))
    elif name == "capped":
        exps.append(Experiment(5, BASIS_Z, 30, BASIS_Z, base + 1, end=END_CAPPED, end_window=1,
                               delay=(150, 200)))
        exps[-1].windows[1].status = [DECODE_OK, DECODE_CAPPED]
        exps.append(Experiment(3, BASIS_X, 14, BASIS_X, base + 2))
    elif name == "abandon":
        exps.append(Experiment(3, BASIS_Z, 25, BASIS_Z, base + 1, end=END_ABANDON, end_window=2,
                               delay=(200, 300), abandon_after=100))
        exps.append(Experiment(5, BASIS_X, 30, BASIS_Z, base + 2, end=END_RESET, end_window=1,
                               delay=(200, 300), abandon_after=150))
        exps.append(Experiment(3, BASIS_Z, 13, BASIS_X, base + 3, pace=(0, 0)))
        exps.append(Experiment(3, BASIS_X, 16, BASIS_Z, base + 4, end=END_ABANDON, end_window=0,
                               delay=(300, 300), abandon_after=3))
        exps.append(Experiment(5, BASIS_Z, 12, BASIS_Z, base + 5))
        # Run ends while a committed window's corrections are still being sent
        exps.append(Experiment(7, BASIS_X, 40, BASIS_X, base + 6, end=END_CUT, end_window=1,
                               density=0.2, abandon_after=4))
        exps.append(Experiment(3, BASIS_X, 9, BASIS_X, base + 7))
    elif name == "table":
        # A copy at every commit, long and zero holds, and generations that wrap
        exps.append(Experiment(3, BASIS_Z, 60, BASIS_X, base + 1, copy_rate=1.0, hold=(0, 3)))
        exps.append(Experiment(5, BASIS_X, 40, BASIS_Z, base + 2, copy_rate=1.0, hold=(100, 400),
                               pace=(0, 0)))
        exps.append(Experiment(3, BASIS_X, 30, BASIS_X, base + 3, copy_rate=0.0, hold=(0, 200)))
        exps.append(Experiment(3, BASIS_Z, 20, BASIS_Z, base + 4, end=END_ABANDON, end_window=2,
                               delay=(200, 300), abandon_after=10, copy_rate=1.0, hold=(50, 80)))
        exps.append(Experiment(7, BASIS_Z, 40, BASIS_Z, base + 5, copy_rate=0.7))
    elif name == "final_small":
        # FINAL at rounds 0, 1 and 2: the unmeasured type gets a window of zero to two layers
        k = 0
        for d in (3, 11):
            for final_round in (0, 1, 2):
                for init_basis in (BASIS_Z, BASIS_X):
                    for final_basis in (BASIS_Z, BASIS_X):
                        exps.append(Experiment(d, init_basis, final_round, final_basis, base + k,
                                               density=0.3, pace=(0, 90)))
                        k += 1
    elif name == "cut":
        # The run ends in each cycle from a commit until after its markers, in a normal and in a
        # final window, and the next run starts while the trace is still leaving
        plans = ((3, BASIS_Z, 20, BASIS_X, 1), (5, BASIS_X, 12, BASIS_X, 0), (3, BASIS_X, 1, BASIS_Z, 0))
        for k, (d, init_basis, final_round, final_basis, end_window) in enumerate(plans):
            probe = Experiment(d, init_basis, final_round, final_basis, base + k, end=END_CUT,
                               end_window=end_window, density=0.3)
            cut = probe.windows[end_window]
            span = max(len(cut.trace[TYPE_X]), len(cut.trace[TYPE_Z])) + 8
            for offset in range(span):
                exps.append(Experiment(d, init_basis, final_round, final_basis, base + k,
                                       end=END_CUT, end_window=end_window, density=0.3,
                                       abandon_after=offset, restart_after=rng.choice((1, 3, 40))))
    elif name == "corr_random":
        # Correlation on, both passes from the model, with its mark qubits and W_c
        for k in range(6):
            d = rng.choice((3, 5, 7, 9, 11))
            final_round = rng.randint(2 * d, 5 * d)
            exps.append(Experiment(d, rng.randint(0, 1), final_round, rng.randint(0, 1),
                                   base + 10 + k, pace=(rng.choice((0, 20, 60)), 90),
                                   density=rng.choice((0.01, 0.03, 0.08)),
                                   delay=(0, rng.choice((10, 80, 300))), correlate=True))
        exps.append(Experiment(5, BASIS_Z, 20, BASIS_X, base + 20))
        exps.append(Experiment(11, BASIS_X, 40, BASIS_Z, base + 21, density=0.1, correlate=True))
    elif name == "corr_decoders":
        # Both passes of the decoders of the design, small enough for their bench
        for k, (d, init_basis, final_round, final_basis) in enumerate(
                ((3, BASIS_Z, 14, BASIS_X), (5, BASIS_X, 17, BASIS_Z), (7, BASIS_Z, 20, BASIS_Z))):
            exps.append(Experiment(d, init_basis, final_round, final_basis, base + k,
                                   density=rng.choice((0.03, 0.08)), pace=(0, 60),
                                   delay=(0, 0), correlate=True))
    elif name == "corr_route":
        # Pass-1 corrections of every kind and layer, mark status at random, back to back windows
        for k in range(8):
            d = rng.choice((3, 5, 11))
            exps.append(Experiment(d, rng.randint(0, 1), rng.randint(2 * d, 5 * d),
                                   rng.randint(0, 1), base + k, pace=(0, rng.choice((0, 60))),
                                   delay=(0, rng.choice((5, 60))), correlate=True,
                                   first_mode=FIRST_RANDOM))
    elif name == "corr_budget":
        # Over budget in pass 2, then both passes within the budget exactly and one cycle past it
        exps.append(Experiment(3, BASIS_Z, 20, BASIS_Z, base + 1, end=END_BUDGET, end_window=1,
                               budget=400, delay=(5, 60), correlate=True))
        blown = exps[-1].windows[1]
        blown.first_delay, blown.second_start, blown.delay = [40, 20], [50, 60], [80, 2000]
        for k, (first_delay, total, end) in enumerate(((150, 299, END_FINAL), (150, 300, END_BUDGET))):
            exps.append(Experiment(3, BASIS_X, 11, BASIS_Z, base + 2 + k, end=end, end_window=0,
                                   budget=300, density=0.0, flag_density=0.0, erase_rate=0.0,
                                   correlate=True))
            w = exps[-1].windows[0]
            w.first_delay, w.second_start, w.delay = [first_delay, 20], [200, 200], [total, 40]
        exps.append(Experiment(5, BASIS_Z, 17, BASIS_X, base + 4, correlate=True))
    elif name == "corr_capped":
        # A capped cluster at the end of pass 1, and at the end of pass 2
        for k, first in enumerate((True, False)):
            exps.append(Experiment(5, BASIS_Z, 30, BASIS_Z, base + 1 + k, end=END_CAPPED,
                                   end_window=1, delay=(150, 200), correlate=True))
            if first:
                exps[-1].windows[1].first_status = [DECODE_CAPPED, DECODE_OK]
            else:
                exps[-1].windows[1].status = [DECODE_OK, DECODE_CAPPED]
            exps.append(Experiment(3, BASIS_X, 14, BASIS_X, base + 3 + k, correlate=True))
    elif name == "corr_abandon":
        # Disable and core reset in pass 1, between the passes and in pass 2
        k = 0
        for end in (END_ABANDON, END_RESET):
            for after in (100, 450, 1000):
                exps.append(Experiment(3 + 2 * (k % 2), BASIS_Z, 30, BASIS_X, base + k, end=end,
                                       end_window=1, abandon_after=after, correlate=True))
                w = exps[-1].windows[1]
                w.first_delay, w.second_start, w.delay = [300, 350], [600, 600], [1500, 1400]
                k += 1
            exps.append(Experiment(3, BASIS_X, 13, BASIS_X, base + k, correlate=True))
            k += 1
    elif name == "corr_final_small":
        # Types without a graph end their marks at the launch
        k = 0
        for d in (3, 11):
            for final_round in (0, 1, 2):
                for init_basis in (BASIS_Z, BASIS_X):
                    for final_basis in (BASIS_Z, BASIS_X):
                        exps.append(Experiment(d, init_basis, final_round, final_basis, base + k,
                                               density=0.3, pace=(0, 90), correlate=True))
                        k += 1
    else:
        raise SystemExit(f"unknown scenario {name}")
    return exps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="window_vectors.txt")
    args = parser.parse_args()

    exps = scenario(args.scenario, args.seed)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"experiments {len(exps)}\n")
        for exp in exps:
            write_experiment(handle, exp)
    windows = sum(len(exp.windows) for exp in exps)
    corrections = sum(len(c) for exp in exps for w in exp.windows for c in w.corrections)
    print(f"window vectors: scenario {args.scenario}, {len(exps)} experiments, {windows} windows, "
          f"{corrections} corrections, written to {args.out}")


if __name__ == "__main__":
    main()
