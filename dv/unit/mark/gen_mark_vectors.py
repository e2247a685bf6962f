#!/usr/bin/env python3
"""Mark streams, node store contents and the marked nodes the reference model expects."""

import argparse

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.calib import random_table, reset_table, weighted_layers
from ambmodel.correlate import MARK_LIST_SIZE, decode_correlated, layer_range, mark_qubit, target_edge
from ambmodel.decoder import Shape
from ambmodel.geometry import SLOT_BOUND, geometry, node_address
from ambmodel.windows import WEIGHTS_MIXED, random_window

MAX_LAYERS = 22
SECOND_BIT = 5
GROWTH_BITS = 52
PASS_BIT = 58


def node_marks(geom, t, marks):
    """Mark bits {mark2, mark[BOUND..NW]} of every node that the marks touch."""
    bits = {}
    for layer, qubit in marks:
        edge = target_edge(geom, t, qubit)
        if edge[0] == "space":
            _, a, b = edge
            for here, there in ((a, b), (b, a)):
                slot = [s for s in range(4) if geom.slot_neighbor[t][here][s] == there
                        and geom.slot_qubit[t][here][s] == qubit]
                assert len(slot) == 1
                node = node_address(layer, here)
                bits[node] = bits.get(node, 0) | (1 << slot[0])
        else:
            _, a = edge
            second = geom.boundary_qubits[t][a][0] != qubit
            node = node_address(layer, a)
            bits[node] = bits.get(node, 0) | (1 << (SECOND_BIT if second else SLOT_BOUND))
    return bits


def growth_entries(geom, rng, shape, fraction):
    """Random node entries as pass-1 growth leaves them, without tag or marks."""
    entries = {}
    for layer in layer_range(shape):
        for a in range(geom.n_anc):
            if rng.random() < fraction:
                value = int(rng.integers(0, 1 << GROWTH_BITS, dtype=np.uint64))
                value |= int(rng.integers(2)) << PASS_BIT
                entries[node_address(layer, a)] = value
    return entries


class Window:
    def __init__(self, d, shape, label):
        self.d = d
        self.shape = shape
        self.label = label
        self.stream = []
        self.entries = {}
        self.enable = 1
        self.apply_delay = 0
        self.end_gap = 1
        self.abort = 0

    def expect(self, t):
        """Accepted marks, their node bits and the status, by the model's list rule."""
        geom = geometry(self.d)
        present = layer_range(self.shape)
        accepted = [m for m, _ in self.stream if m[0] in present] if self.enable else []
        overflow = len(accepted) > MARK_LIST_SIZE
        bits = node_marks(geom, t, accepted[:MARK_LIST_SIZE])
        return bits, int(overflow), int(bool(accepted) and not overflow)

    def write(self, handle, t):
        bits, overflow, applied = self.expect(t)
        handle.write(f"window {self.d} {self.shape.layers} {int(self.shape.bottom_open)} "
                     f"{self.enable} {self.apply_delay} {self.end_gap} {self.abort} "
                     f"{len(self.stream)} {len(self.entries)} {len(bits)} {self.label}\n")
        for (layer, qubit), gap in self.stream:
            handle.write(f"mark {layer} {qubit} {gap}\n")
        for node, value in sorted(self.entries.items()):
            handle.write(f"entry {node} {value:x}\n")
        for node, value in sorted(bits.items()):
            handle.write(f"expect {node} {value}\n")
        handle.write(f"status {overflow} {applied}\n")
        return len(bits)


def random_gaps(rng, count):
    """Idle cycles ahead of each mark: mostly back to back, some spread out."""
    return [0 if rng.random() < 0.6 else int(rng.integers(1, 6)) for _ in range(count)]


def model_window(rng, t, d, density):
    """Marks from the other type's pass-1 corrections of a random window pair."""
    geom = geometry(d)
    table = random_table(geom, rng, 0, 15) if rng.integers(2) else reset_table()
    count = int(rng.integers(d + 1, 2 * d + 1))
    bottom = bool(rng.integers(2))
    shapes = [None, None]
    shapes[t] = Shape(count, bottom, bool(rng.integers(2)))
    shapes[1 - t] = Shape(min(count + 1, MAX_LAYERS), not bottom, True)
    layers = [None, None]
    for k in (TYPE_X, TYPE_Z):
        codes, _ = random_window(geom, rng, density, shape=shapes[k], mix=WEIGHTS_MIXED)
        layers[k] = weighted_layers(geom, k, table, codes)
    passes = decode_correlated(geom, layers, shapes)
    source = 1 - t
    stream = []
    for correction in passes[source].first.corrections:
        qubit = mark_qubit(geom, source, correction, layers[source][correction[1]].space_weight)
        if qubit is not None:
            stream.append((correction[1], qubit))

    # The list must see the model's own accepted and dropped marks
    present = layer_range(shapes[t])
    assert [m for m in stream if m[0] in present] == passes[t].marks
    assert [m for m in stream if m[0] not in present] == passes[t].dropped

    window = Window(d, shapes[t], f"model_d{d}_{density}")
    window.stream = list(zip(stream, random_gaps(rng, len(stream))))
    return window


def node_windows(rng, t):
    """Two, three and four marks on one node back to back, and pairs on one bank."""
    windows = []
    for d in (7, 11):
        geom = geometry(d)
        shape = Shape(2 * d, False, True)
        stream = []
        full = [a for a in range(geom.n_anc) if all(geom.slot_exists[t][a][:4])]
        for count, a in zip((2, 3, 4, 3, 2), rng.permutation(full)):
            layer = int(rng.integers(0, shape.layers))
            qubits = [geom.slot_qubit[t][a][s] for s in range(4)]
            for qubit in rng.permutation(qubits)[:count]:
                stream.append(((layer, int(qubit)), 0))
        # Pairs whose two ancillas share a bank
        for qubit in range(geom.n_data):
            edge = target_edge(geom, t, qubit)
            if edge[0] == "space" and edge[1] % 4 == edge[2] % 4 and rng.random() < 0.3:
                stream.append(((int(rng.integers(0, shape.layers)), qubit), 0))
        window = Window(d, shape, f"one_node_d{d}")
        window.stream = stream
        window.entries = growth_entries(geom, rng, shape, 0.2)
        window.apply_delay = 40
        windows.append(window)
    return windows


def boundary_window(rng, t, d):
    """Both qubits of every two-qubit boundary slot, in both orders."""
    geom = geometry(d)
    shape = Shape(2 * d, False, False)
    stream = []
    for a in range(geom.n_anc):
        bound = list(geom.boundary_qubits[t][a])
        if len(bound) == 2:
            layer = int(rng.integers(0, shape.layers))
            stream += [((layer, bound[0]), 0), ((layer, bound[1]), 0)]
            layer = int(rng.integers(0, shape.layers))
            stream += [((layer, bound[1]), 0), ((layer, bound[0]), 0)]
        elif len(bound) == 1:
            stream.append(((int(rng.integers(0, shape.layers)), bound[0]), 1))
    window = Window(d, shape, f"boundary_d{d}")
    window.stream = stream
    window.entries = growth_entries(geom, rng, shape, 0.3)
    return window


def dropped_window(rng, t, d):
    """Marks on layer 0 with an open bottom and on layers past the window, among kept ones."""
    geom = geometry(d)
    shape = Shape(d + 2, True, True)
    stream = []
    for _ in range(40):
        layer = int(rng.choice([0, 0, shape.layers, MAX_LAYERS - 1, 1, shape.layers - 1]))
        stream.append(((layer, int(rng.integers(0, geom.n_data))), int(rng.integers(0, 2))))
    window = Window(d, shape, f"dropped_d{d}")
    window.stream = stream
    window.end_gap = 0
    return window


def overflow_window(rng, t, d, count, apply_delay):
    geom = geometry(d)
    shape = Shape(2 * d - 1, bool(rng.integers(2)), False)
    present = list(layer_range(shape))
    stream = [((int(rng.choice(present)), int(rng.integers(0, geom.n_data))), 0)
              for _ in range(count)]
    # Dropped marks beyond the list size do not count
    if count == MARK_LIST_SIZE:
        shape.bottom_open = True
        stream = [m for m in stream if m[0][0] != 0]
        stream += [((shape.layers, 0), 0), ((0, 1), 0)]
    window = Window(d, shape, f"list_{count}_d{d}")
    window.stream = stream
    window.apply_delay = apply_delay
    return window


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--type", type=int, choices=(TYPE_X, TYPE_Z), default=TYPE_X)
    parser.add_argument("--windows", type=int, default=4, help="model windows per distance")
    parser.add_argument("--out", default="mark_vectors.txt")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    t = args.type

    windows = []
    for d in (3, 7, 11):
        for k in range(args.windows):
            window = model_window(rng, t, d, (0.01, 0.05, 0.1)[k % 3])
            window.entries = growth_entries(geometry(d), rng, window.shape, 0.1)
            window.apply_delay = int(rng.choice([0, 5, 100, 400]))
            window.end_gap = int(rng.integers(0, 3))
            windows.append(window)
    windows += node_windows(rng, t)
    windows += [boundary_window(rng, t, 5), boundary_window(rng, t, 11)]
    windows += [dropped_window(rng, t, 7)]
    windows += [overflow_window(rng, t, 11, MARK_LIST_SIZE, 0),
                overflow_window(rng, t, 11, MARK_LIST_SIZE + 1, 600),
                overflow_window(rng, t, 9, MARK_LIST_SIZE + 40, 0)]

    # No marks, marks with correlation off, and a window abandoned while its marks land
    empty = Window(3, Shape(6, False, True), "empty")
    empty.end_gap = 0
    off = model_window(rng, t, 7, 0.1)
    off.enable = 0
    off.label = "disabled"
    abandoned = model_window(rng, t, 11, 0.1)
    abandoned.abort = 3
    abandoned.label = "abandoned"
    windows[3:3] = [empty, off, abandoned]

    marked = 0
    marks = 0
    with open(args.out, "w", encoding="ascii") as handle:
        for window in windows:
            marked += window.write(handle, t)
            marks += len(window.stream)
    print(f"mark vectors: {len(windows)} windows, {marks} marks, {marked} marked nodes, "
          f"type {t}, written to {args.out}")


if __name__ == "__main__":
    main()
