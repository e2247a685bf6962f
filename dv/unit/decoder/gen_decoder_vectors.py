#!/usr/bin/env python3
"""Decoder windows and the reference model's corrections for the amb_decoder testbench."""

import argparse
import sys

import numpy as np

from ambmodel import TYPE_X
from ambmodel.calib import (calibrated_table, expand_rows, pack_rows, random_table, reset_table,
                            uniform_table, weighted_layers)
from ambmodel.cases import read_cases
from ambmodel.correlate import MARK_LIST_SIZE, layer_range, mark_qubit, marked_layers, target_edge
from ambmodel.decoder import DECODE_OK, SPACE, TIME, Layer, Shape, clean_layer, decode_window
from ambmodel.generator import rates_for_density
from ambmodel.geometry import SLOT_BOUND, geometry
from ambmodel.hazards import SETS as HAZARD_SETS
from ambmodel.hazards import check_targets, hazard_set
from ambmodel.windows import WEIGHTS_CLEAN, WEIGHTS_MIXED, fault_window, random_window

DISTANCES = (3, 5, 7, 9, 11)
MAX_ANC = 60
MAX_DATA = 121
WEIGHT_NORMAL = 2
DEFAULT_CAP = 1408
WEIGHTS_ERASED = (0.15, 0.10, 0.75)
WEIGHTS_LEAKED = (0.02, 0.30, 0.68)

# Window kinds of the functional set, in the order they are drawn at each distance
FUNCTIONAL_KINDS = (
    "empty",
    "random_1",
    "random_10",
    "mixed_1",
    "mixed_10",
    "erased",
    "boundary",
    "commit",
    "short",
    "capped",
)


def pack(values, width, count, pad):
    word = 0
    for k in range(count):
        value = int(values[k]) if k < len(values) else pad
        word |= (value & ((1 << width) - 1)) << (width * k)
    return word


def random_shape(rng, d, layers=None):
    count = layers if layers is not None else 2 * d
    bottom_open = bool(rng.integers(2)) and count >= 2
    return Shape(count, bottom_open, bool(rng.integers(2)))


def boundary_window(geom, t, rng):
    """Faults on boundary qubits, so that clusters end on B."""
    d = geom.d
    shape = random_shape(rng, d)
    bound = sorted({q for a in range(geom.n_anc) for q in geom.boundary_qubits[t][a]})
    faults = []
    for _ in range(int(rng.integers(1, 4))):
        layer = int(rng.integers(1 if shape.bottom_open else 0, shape.layers))
        faults.append(("data", layer, int(rng.choice(bound))))
    if rng.random() < 0.5:
        a = int(rng.integers(geom.n_anc))
        faults.append(("meas", shape.layers - 1, a))
    layers, _ = fault_window(geom, t, shape, faults, mix=WEIGHTS_CLEAN, rng=rng)
    return layers, shape


def commit_window(geom, t, rng):
    """Faults on both sides of the commit boundary between layers d-1 and d."""
    d = geom.d
    shape = Shape(2 * d, bool(rng.integers(2)), True)
    faults = []
    for _ in range(int(rng.integers(1, 5))):
        layer = d - 1 + int(rng.integers(2))
        if rng.random() < 0.5:
            faults.append(("meas", layer, int(rng.integers(geom.n_anc))))
        else:
            faults.append(("data", layer, int(rng.integers(geom.n_data))))
    mix = WEIGHTS_MIXED if rng.random() < 0.5 else WEIGHTS_CLEAN
    layers, _ = fault_window(geom, t, shape, faults, mix=mix, rng=rng)
    return layers, shape


def functional_window(geom, t, rng, kind):
    d = geom.d
    cap = DEFAULT_CAP
    if kind == "empty":
        layers, shape = random_window(geom, rng, 0.0, shape=random_shape(rng, d))
    elif kind in ("random_1", "random_10", "mixed_1", "mixed_10"):
        density = 0.01 if kind.endswith("_1") else 0.10
        mix = WEIGHTS_MIXED if kind.startswith("mixed") else WEIGHTS_CLEAN
        layers, shape = random_window(geom, rng, density, shape=random_shape(rng, d), mix=mix)
    elif kind == "erased":
        layers, shape = random_window(geom, rng, 0.05, shape=random_shape(rng, d), mix=WEIGHTS_ERASED)
    elif kind == "boundary":
        layers, shape = boundary_window(geom, t, rng)
    elif kind == "commit":
        layers, shape = commit_window(geom, t, rng)
    elif kind == "short":
        count = int(rng.integers(1, 2 * d))
        layers, shape = random_window(geom, rng, 0.05, shape=random_shape(rng, d, count), mix=WEIGHTS_MIXED)
    else:
        cap = int(rng.integers(2, 12))
        layers, shape = random_window(geom, rng, 0.10, shape=random_shape(rng, d))
    return layers, shape, cap


def boundary_cap_window(geom, rng):
    """Erased top round fused to B at load, then one defect that joins it under a low cap."""
    d = geom.d
    shape = Shape(2 * d, False, True)
    layers, _ = random_window(geom, rng, 0.0, shape=shape)
    top = layers[-1]
    top.time_weight[:] = 0
    ancilla = int(rng.integers(geom.n_anc))
    layers[-2].events[ancilla] = 1
    return layers, shape


def two_lane_window(geom, t, rng):
    """A data fault and a measurement fault in adjacent layers, reported in one group."""
    d = geom.d
    shape = Shape(2 * d, False, True)
    layer = int(rng.integers(1, 2 * d - 2))
    qubit = int(rng.integers(geom.n_data))
    ancilla = int(rng.integers(geom.n_anc))
    faults = [("data", layer, qubit), ("meas", layer + 1, ancilla)]
    layers, _ = fault_window(geom, t, shape, faults, mix=WEIGHTS_CLEAN, rng=rng)
    return layers, shape


# Window kinds of the calibrated set, in the order they are drawn at each distance
CALIBRATED_KINDS = (
    "table_1",
    "table_10",
    "long_1",
    "long_10",
    "ties",
    "ties_narrow",
    "both_ends",
    "one_sided",
    "leaked",
    "zero",
)


def code_layers(geom, shape, events, mix, rng):
    """Layers of flag codes with the given events, codes drawn from mix."""
    layers = []
    for layer in range(shape.layers):
        time_code = rng.choice(3, size=geom.n_anc, p=mix).astype(np.uint8)
        space_code = rng.choice(3, size=geom.n_data, p=mix).astype(np.uint8)
        layers.append(Layer(np.array(events[layer], dtype=np.uint8), time_code, space_code))
    return layers


def neighbour_pairs(geom, t, shape, rng, count):
    """Events of defect pairs on the two ends of random edges, apart from each other."""
    events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
    used = set()
    first = 1 if shape.bottom_open else 0
    for _ in range(count):
        layer = int(rng.integers(first, shape.layers))
        a = int(rng.integers(geom.n_anc))
        if shape.layers - layer > 1 and rng.random() < 0.3:
            other = (layer + 1, a)
        else:
            slots = [s for s in range(4) if geom.slot_exists[t][a][s]]
            other = (layer, geom.slot_neighbor[t][a][int(rng.choice(slots))])
        if (layer, a) in used or other in used:
            continue
        used.update({(layer, a), other})
        events[layer, a] = 1
        events[other] = 1
    return events


def one_sided_triples(geom, t):
    """Boundary ancilla u, its neighbour v and boundary ancilla x, a neighbour of v."""
    triples = []
    for u in range(geom.n_anc):
        if not geom.boundary_qubits[t][u]:
            continue
        for su in range(4):
            v = geom.slot_neighbor[t][u][su]
            if v is None:
                continue
            for sv in range(4):
                x = geom.slot_neighbor[t][v][sv]
                if x is not None and x != u and geom.boundary_qubits[t][x]:
                    triples.append((u, v, x, geom.slot_qubit[t][u][su], geom.slot_qubit[t][v][sv]))
    return triples


def one_sided_window(geom, t, rng, exact):
    """One layer with defects u, v, x: u-v 6, v-x 8, u-B 6, x-B 7 and 12 or more elsewhere.

    The exact case checks the model against the corrections worked by hand,
    u-v and x-B, after 7 unit rounds in 4 passes (steps 3, 1, 1 and 2).
    Otherwise the four weights are drawn at random.
    """
    triples = one_sided_triples(geom, t)
    u, v, x, q_uv, q_vx = triples[int(rng.integers(len(triples)))]
    weights = (6, 8, 6, 7) if exact else tuple(int(w) for w in rng.integers(1, 12, 4))
    table = random_table(geom, rng, 12, 15)
    data = table.data(t)
    data[q_uv], data[q_vx] = weights[0], weights[1]
    data[geom.boundary_qubits[t][u]] = weights[2]
    data[geom.boundary_qubits[t][x]] = weights[3]
    events = np.zeros((1, geom.n_anc), dtype=np.uint8)
    events[0, [u, v, x]] = 1
    shape = Shape(1)
    layers = code_layers(geom, shape, events, WEIGHTS_CLEAN, rng)
    if exact:
        result = decode_window(geom, t, weighted_layers(geom, t, table, layers), shape)
        expected = sorted([(SPACE, 0, q_uv), (SPACE, 0, geom.slot_qubit[t][x][SLOT_BOUND])])
        assert result.corrections == expected, (result.corrections, expected)
        assert result.stats["passes"] == 4 and result.stats["growth_rounds"] == 7
    return layers, shape, table


def calibrated_window(geom, t, rng, kind):
    d = geom.d
    shape = random_shape(rng, d)
    if kind.startswith("one_sided"):
        return one_sided_window(geom, t, rng, exact=False)
    if kind in ("table_1", "table_10"):
        table = random_table(geom, rng, 0, 15)
        layers, shape = random_window(geom, rng, 0.01 if kind == "table_1" else 0.10, shape=shape,
                                      mix=WEIGHTS_MIXED)
    elif kind in ("long_1", "long_10"):
        table = random_table(geom, rng, 12, 15)
        layers, shape = random_window(geom, rng, 0.01 if kind == "long_1" else 0.10, shape=shape)
    elif kind == "ties":
        table = uniform_table(int(rng.integers(1, 16)))
        layers, shape = random_window(geom, rng, 0.05, shape=shape)
    elif kind == "ties_narrow":
        table = random_table(geom, rng, 3, 4)
        layers, shape = random_window(geom, rng, 0.05, shape=shape)
    elif kind == "both_ends":
        # Join pairs by edges grown from both ends, with slower edges around them
        table = random_table(geom, rng, 10, 15)
        events = neighbour_pairs(geom, t, shape, rng, int(rng.integers(1, 2 * d)))
        layers = code_layers(geom, shape, events, WEIGHTS_CLEAN, rng)
        data = table.data(t)
        for a in range(geom.n_anc):
            if rng.random() < 0.5:
                for s in range(4):
                    if geom.slot_exists[t][a][s]:
                        data[geom.slot_qubit[t][a][s]] = int(rng.integers(1, 16))
    elif kind == "leaked":
        table = random_table(geom, rng, 1, 15)
        layers, shape = random_window(geom, rng, 0.05, shape=shape, mix=WEIGHTS_LEAKED)
    else:
        # Erase qubits permanently with a table weight of 0
        table = random_table(geom, rng, 1, 15)
        for entries in (table.x_data, table.z_data, table.time):
            entries[rng.random(entries.size) < 0.08] = 0
        layers, shape = random_window(geom, rng, 0.05, shape=shape, mix=WEIGHTS_MIXED)
    return layers, shape, table


def two_boundary_windows(geom, t):
    """Both cases of a boundary slot with two qubits, the canonical one leaked.

    A single defect on the ancilla in a one-layer window with an open top can
    leave through its boundary slot or through its time-like edge to B, of
    weight T. The lower weight wins, and the boundary slot wins a tie, so T
    on either side of the expected boundary weight tells the weights apart.
    Weights 14 and 5 need 5, and 4 and 14 need 2.
    """
    a = next(a for a in range(geom.n_anc) if len(geom.boundary_qubits[t][a]) == 2)
    canonical, second = geom.boundary_qubits[t][a]
    windows = []
    for first_weight, second_weight, bound in ((14, 5, 5), (4, 14, 2)):
        for time_weight in (bound - 1, bound, bound + 1):
            table = uniform_table(15)
            table.data(t)[canonical] = first_weight
            table.data(t)[second] = second_weight
            table.time[t * geom.n_anc + a] = time_weight
            shape = Shape(1, False, True)
            layer = clean_layer(geom)
            layer.events[a] = 1
            layer.space_weight[canonical] = 1
            expected = [(SPACE, 0, canonical)] if bound <= time_weight else [(TIME, 0, a)]
            result = decode_window(geom, t, weighted_layers(geom, t, table, [layer]), shape)
            assert result.corrections == expected, (first_weight, second_weight, time_weight)
            kind = f"two_boundary_{first_weight}_{second_weight}_t{time_weight}"
            windows.append(([layer], shape, table, kind))
    return windows


def table_zero_windows(geom, t):
    """Small windows with one edge of table weight 0, which must be fused at load.

    A defect on the ancilla of a boundary slot of table weight 0 is in B's
    cluster from the load on, so it takes no growth pass and corrects the
    canonical qubit, whichever of its two qubits has the 0.
    """
    windows = []
    a = next(a for a in range(geom.n_anc) if sum(geom.slot_exists[t][a][:4]) >= 2)
    s = next(s for s in range(4) if geom.slot_exists[t][a][s])
    b = geom.slot_neighbor[t][a][s]
    q = geom.slot_qubit[t][a][s]
    for ends, name in (((), "space_zero_empty"), ((a,), "space_zero_near"), ((b,), "space_zero_far"),
                       ((a, b), "space_zero_both")):
        table = reset_table()
        table.data(t)[q] = 0
        layer = clean_layer(geom)
        layer.events[list(ends)] = 1
        windows.append(([layer], Shape(1), table, name))

    for index, name in ((0, "bound_zero_canonical"), (-1, "bound_zero_second")):
        c = next(c for c in range(geom.n_anc) if len(geom.boundary_qubits[t][c]) == 2)
        table = reset_table()
        table.data(t)[geom.boundary_qubits[t][c][index]] = 0
        layer = clean_layer(geom)
        layer.events[c] = 1
        result = decode_window(geom, t, weighted_layers(geom, t, table, [layer]), Shape(1))
        assert result.corrections == [(SPACE, 0, geom.boundary_qubits[t][c][0])]
        assert result.stats["passes"] == 0
        windows.append(([layer], Shape(1), table, name))

    for layer_number, name in ((0, "time_zero_below"), (1, "time_zero_above")):
        table = reset_table()
        table.time[t * geom.n_anc + a] = 0
        layers = [clean_layer(geom) for _ in range(3)]
        layers[layer_number].events[a] = 1
        windows.append((layers, Shape(3), table, name))
    return windows


def timing_table(geom, rng, density, scale):
    rate, _ = rates_for_density(geom.d, density)
    return calibrated_table(geom, rate, rng, scale)[0]


def write_window(handle, index, geom, t, layers, shape, cap, kind, table, mark_qubits=False):
    weighted = weighted_layers(geom, t, table, layers)
    result = decode_window(geom, t, weighted, shape, cluster_cap=cap)
    stats = result.stats
    handle.write(
        f"W {index} {kind} {geom.d} {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)} "
        f"{cap} {result.status} {len(result.corrections)} {stats['defects']} "
        f"{stats['growth_rounds']} {stats['tree_edges']} {stats['passes']}\n"
    )
    handle.write(f"R {pack_rows(expand_rows(geom, t, table)):x}\n")
    for number in range(shape.layers):
        layer = layers[number]
        events = pack(layer.events, 1, MAX_ANC, 0)
        time_weight = pack(layer.time_weight, 2, MAX_ANC, WEIGHT_NORMAL)
        space_weight = pack(layer.space_weight, 2, MAX_DATA, WEIGHT_NORMAL)
        handle.write(f"L {number} {events:x} {time_weight:x} {space_weight:x}\n")
    for correction in result.corrections:
        kind_value, layer, qubit = correction
        # A first pass with correlation on names the qubit that a space correction marks
        if mark_qubits and kind_value == SPACE:
            qubit = mark_qubit(geom, t, correction, weighted[layer].space_weight)
        handle.write(f"C {kind_value} {layer} {qubit}\n")
    return result


# Correlated weights drawn in turn, so that every set holds 0 and 15
CORRELATED_WEIGHTS = (0, 1, 15, 2, 3, 7)
ANC_SLOTS = 64
MAX_LAYERS = 22


def draw_marks(geom, t, rng, shape, first, kind):
    """Marks of type t: qubits of pass-1 corrections, as a Y fault leaves them, and random ones.

    Two qubits of one ancilla are often drawn in one layer, so that one node takes two or three
    marks. A mark outside the type's layers is drawn too, and is dropped as the mark list drops
    it. An overflow window draws more marks than the list holds.
    """
    marks = []
    for kind_value, layer, qubit in first.corrections:
        if kind_value == SPACE and rng.random() < 0.7:
            marks.append((layer, qubit))
    count = int(rng.integers(0, 8))
    if kind == "overflow":
        count = MARK_LIST_SIZE + int(rng.integers(1, 20))
    for _ in range(count):
        layer = int(rng.integers(0, min(shape.layers + 1, MAX_LAYERS)))
        a = int(rng.integers(geom.n_anc))
        support = [q for s, q in enumerate(geom.slot_qubit[t][a]) if q is not None]
        support += geom.boundary_qubits[t][a]
        picks = rng.choice(len(support), size=min(len(support), int(rng.integers(1, 4))), replace=False)
        for pick in picks:
            marks.append((layer, int(support[pick])))
    return marks


def mark_writes(geom, t, marks):
    """Node-store mark bits of the marks: (node address, bit), bit 5 for the second boundary qubit."""
    writes = []
    for layer, qubit in marks:
        edge = target_edge(geom, t, qubit)
        if edge[0] == "space":
            for a in edge[1:]:
                slot = next(s for s in range(4)
                            if geom.slot_exists[t][a][s] and geom.slot_qubit[t][a][s] == qubit)
                writes.append((layer * ANC_SLOTS + a, slot))
        else:
            a = edge[1]
            writes.append((layer * ANC_SLOTS + a, SLOT_BOUND if geom.boundary_qubits[t][a][0] == qubit
                           else SLOT_BOUND + 1))
    return writes


def write_correlated(handle, index, geom, t, layers, shape, cap, kind, table, rng, weight):
    """One window decoded in two passes, with the marks that pass 2 takes."""
    weighted = weighted_layers(geom, t, table, layers)
    first = decode_window(geom, t, weighted, shape, cluster_cap=cap)
    sent = draw_marks(geom, t, rng, shape, first, kind)
    present = layer_range(shape)
    marks = [mark for mark in sent if mark[0] in present]
    overflow = len(marks) > MARK_LIST_SIZE
    if marks and not overflow:
        second = decode_window(geom, t, marked_layers(weighted, marks, weight), shape, cluster_cap=cap)
    else:
        second = first
    writes = mark_writes(geom, t, marks[:MARK_LIST_SIZE])
    zero = sorted({node for node, _ in writes}) if weight == 0 and not overflow else []
    stats = second.stats
    handle.write(
        f"W {index} {kind} {geom.d} {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)} "
        f"{cap} {second.status} {len(second.corrections)} {stats['defects']} "
        f"{stats['growth_rounds']} {stats['tree_edges']} {first.stats['passes'] + stats['passes']}\n"
    )
    handle.write(f"R {pack_rows(expand_rows(geom, t, table)):x}\n")
    for number in range(shape.layers):
        layer = layers[number]
        events = pack(layer.events, 1, MAX_ANC, 0)
        time_weight = pack(layer.time_weight, 2, MAX_ANC, WEIGHT_NORMAL)
        space_weight = pack(layer.space_weight, 2, MAX_DATA, WEIGHT_NORMAL)
        handle.write(f"L {number} {events:x} {time_weight:x} {space_weight:x}\n")
    for kind_value, layer, qubit in second.corrections:
        handle.write(f"C {kind_value} {layer} {qubit}\n")
    handle.write(f"P {weight} {first.status} {len(first.corrections)} {first.stats['passes']} "
                 f"{int(overflow)} {len(writes)} {len(zero)} {len(sent)} "
                 f"{int(bool(marks) and not overflow)}\n")
    for correction in first.corrections:
        marked = mark_qubit(geom, t, correction, weighted[correction[1]].space_weight)
        handle.write(f"F {correction[0]} {correction[1]} {correction[2]} "
                     f"{correction[2] if marked is None else marked}\n")
    for node, bit in writes:
        handle.write(f"K {node} {bit}\n")
    for node in zero:
        handle.write(f"Z {node}\n")
    for layer, qubit in sent:
        handle.write(f"M {layer} {qubit}\n")
    return second, len(marks), overflow


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--type", type=int, choices=(0, 1), default=0)
    parser.add_argument("--set", choices=("functional", "timing", "directed", "calibrated", "two_boundary",
                                          "table_zero") + HAZARD_SETS,
                        default="functional")
    parser.add_argument("--windows", type=int, default=3, help="windows of each kind per distance")
    parser.add_argument("--density", type=float, default=0.01, help="event density of the timing set")
    parser.add_argument("--distance", type=int, default=0, help="only this distance")
    parser.add_argument("--scale", type=float, default=0.0,
                        help="timing set: calibrated tables of this scale from rates spread over a decade")
    parser.add_argument("--distances", type=int, nargs="+", default=[11, 5], help="distances of a hazard set")
    parser.add_argument("--cases", help="case file of the late_union set")
    parser.add_argument("--correlate", action="store_true",
                        help="decode every window in two passes, with marks and W_c for pass 2")
    parser.add_argument("--overflow-every", type=int, default=0,
                        help="with --correlate, draw an overflowing mark list in every Nth window")
    parser.add_argument("--mark-qubits", action="store_true",
                        help="expect the marked qubit of each space correction, as a first pass names it")
    parser.add_argument("--out", default="decoder_vectors.txt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    t = args.type
    reset = reset_table()
    windows = []
    if args.set == "functional":
        for d in DISTANCES:
            if args.distance and d != args.distance:
                continue
            geom = geometry(d)
            for _ in range(args.windows):
                for kind in FUNCTIONAL_KINDS:
                    layers, shape, cap = functional_window(geom, t, rng, kind)
                    windows.append((geom, layers, shape, cap, kind, reset))
    elif args.set == "directed":
        d = args.distance or 11
        geom = geometry(d)
        for _ in range(args.windows):
            layers, shape = boundary_cap_window(geom, rng)
            windows.append((geom, layers, shape, 50, "boundary_cap", reset))
            layers, shape = two_lane_window(geom, t, rng)
            windows.append((geom, layers, shape, DEFAULT_CAP, "two_lane", reset))
    elif args.set == "calibrated":
        for d in DISTANCES:
            if args.distance and d != args.distance:
                continue
            geom = geometry(d)
            if d >= 5:
                layers, shape, table = one_sided_window(geom, t, rng, exact=True)
                windows.append((geom, layers, shape, DEFAULT_CAP, "one_sided_exact", table))
            for _ in range(args.windows):
                for kind in CALIBRATED_KINDS:
                    layers, shape, table = calibrated_window(geom, t, rng, kind)
                    windows.append((geom, layers, shape, DEFAULT_CAP, kind, table))
    elif args.set == "table_zero":
        for d in (3, 5):
            geom = geometry(d)
            for layers, shape, table, kind in table_zero_windows(geom, t):
                windows.append((geom, layers, shape, DEFAULT_CAP, kind, table))
    elif args.set == "two_boundary":
        geom = geometry(args.distance or 11)
        for layers, shape, table, kind in two_boundary_windows(geom, t):
            windows.append((geom, layers, shape, DEFAULT_CAP, kind, table))
    elif args.set in HAZARD_SETS:
        cases = read_cases(args.cases) if args.cases else ()
        drawn, totals = hazard_set(args.set, t, args.distances, args.windows, rng, cases)
        for d, layers, shape, table, cap, kind in drawn:
            windows.append((geometry(d), layers, shape, cap, kind, table))
        lines, missed = check_targets(args.set, totals)
        for line in lines:
            print(f"decoder vectors: {args.set} hazards at {line}")
        for d, lanes, key, value, least in missed:
            print(f"decoder vectors: {args.set} set misses its target at d {d}, {lanes} lanes: "
                  f"{key} {value}, at least {least}")
        if missed or not windows:
            sys.exit(1)
    else:
        d = args.distance or 11
        geom = geometry(d)
        kind = f"timing_{round(args.density * 100)}"
        for _ in range(args.windows):
            layers, shape = random_window(geom, rng, args.density, shape=Shape(2 * d, False, True))
            table = timing_table(geom, rng, args.density, args.scale) if args.scale else reset
            windows.append((geom, layers, shape, DEFAULT_CAP, kind, table))

    corrections = 0
    capped = 0
    passes = 0
    marks = 0
    overflows = 0
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(windows)}\n")
        for index, (geom, layers, shape, cap, kind, table) in enumerate(windows):
            if args.correlate:
                if args.overflow_every and index % args.overflow_every == args.overflow_every - 1:
                    kind = "overflow"
                weight = CORRELATED_WEIGHTS[index % len(CORRELATED_WEIGHTS)]
                result, drawn, overflow = write_correlated(handle, index, geom, t, layers, shape, cap,
                                                           kind, table, rng, weight)
                marks += drawn
                overflows += overflow
            else:
                result = write_window(handle, index, geom, t, layers, shape, cap, kind, table,
                                      args.mark_qubits)
            corrections += len(result.corrections)
            capped += result.status != DECODE_OK
            passes += result.stats["passes"]
            if index % 100 == 99:
                print(f"decoder vectors: {index + 1} of {len(windows)} windows")
    print(f"decoder vectors: {len(windows)} windows of type {t}, {corrections} corrections, "
          f"{capped} capped, {passes} growth passes, written to {args.out}")
    if args.correlate:
        print(f"decoder vectors: {marks} marks, {overflows} overflowing lists")


if __name__ == "__main__":
    main()
