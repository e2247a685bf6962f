#!/usr/bin/env python3
"""Graph store vectors: weight rows, layer loads, expected node entries and zero reports."""

import argparse

import numpy as np

from ambmodel import TYPE_X
from ambmodel.geometry import SLOT_BOUND, SLOT_DOWN, SLOT_UP, Geometry

MAX_ANC = 60
ANC_SLOTS = 64
MAX_DATA = 121
SLOTS = 7
SPACE_SLOTS = 4

ERASED = 0
LEAKED = 1
NORMAL = 2


def pack(values, bits):
    word = 0
    for k, value in enumerate(values):
        word |= int(value) << (bits * k)
    return word


def random_table(geom, rng, zero_rate, reset):
    """Weights by qubit: data qubits of the type, then the ancillas of both types."""
    if reset:
        return np.full(geom.n_data, 2), np.full(2 * geom.n_anc, 2)
    data = rng.integers(1, 16, geom.n_data)
    time = rng.integers(1, 16, 2 * geom.n_anc)
    data[rng.random(geom.n_data) < zero_rate] = 0
    time[rng.random(2 * geom.n_anc) < zero_rate] = 0
    return data, time


def expand(geom, t, data, time):
    """Rows by ancilla and slot, with the second boundary qubit's weight last."""
    rows = np.zeros((MAX_ANC, SLOTS + 1), dtype=np.int64)
    for a in range(geom.n_anc):
        exists = geom.slot_exists[t][a]
        for s in range(SPACE_SLOTS):
            if exists[s]:
                rows[a][s] = data[geom.slot_qubit[t][a][s]]
        bound = geom.boundary_qubits[t][a]
        if bound:
            rows[a][SLOT_BOUND] = data[bound[0]]
            rows[a][SLOTS] = data[bound[-1]]
        rows[a][SLOT_DOWN] = time[t * geom.n_anc + a]
        rows[a][SLOT_UP] = time[t * geom.n_anc + a]
    return rows


def random_layer(geom, rng, density, flag_rate):
    events = np.zeros(MAX_ANC, dtype=np.int64)
    events[:geom.n_anc] = rng.random(geom.n_anc) < density
    time_code = np.full(MAX_ANC, ERASED, dtype=np.int64)
    time_code[:geom.n_anc] = rng.choice([ERASED, LEAKED, NORMAL], geom.n_anc,
                                        p=[flag_rate / 2, flag_rate / 2, 1 - flag_rate])
    space_code = np.full(MAX_DATA, NORMAL, dtype=np.int64)
    space_code[:geom.n_data] = rng.choice([ERASED, LEAKED, NORMAL], geom.n_data,
                                          p=[flag_rate / 2, flag_rate / 2, 1 - flag_rate])
    return events, time_code, space_code


def expected_nodes(geom, t, rows, layers):
    """Entry fields, compare mask and zero rule of every node of every layer."""
    nodes = []
    for l, (events, time_code, space_code) in enumerate(layers):
        below = layers[l - 1][1] if l > 0 else None
        for a in range(geom.n_anc):
            exists = geom.slot_exists[t][a]
            codes = [NORMAL] * SLOTS
            mask = 0
            need = False
            for s in range(SPACE_SLOTS):
                if exists[s]:
                    codes[s] = space_code[geom.slot_qubit[t][a][s]]
                    mask |= 1 << s
                    need |= codes[s] == ERASED or rows[a][s] == 0
            bound = geom.boundary_qubits[t][a]
            code2 = NORMAL
            if bound:
                codes[SLOT_BOUND] = space_code[bound[0]]
                code2 = space_code[bound[-1]]
                mask |= (1 << SLOT_BOUND) | (1 << SLOTS)
                need |= codes[SLOT_BOUND] == ERASED or code2 == ERASED
                need |= rows[a][SLOT_BOUND] == 0 or rows[a][SLOTS] == 0
            codes[SLOT_UP] = time_code[a]
            mask |= 1 << SLOT_UP
            time_zero = rows[a][SLOT_UP] == 0
            if l + 1 < len(layers):
                need |= codes[SLOT_UP] == ERASED or time_zero
            if below is not None:
                codes[SLOT_DOWN] = below[a]
                mask |= 1 << SLOT_DOWN
                need |= codes[SLOT_DOWN] == ERASED or time_zero
            # The store may also flag a time slot that the window shape leaves out
            allow = need or time_zero or codes[SLOT_UP] == ERASED or codes[SLOT_DOWN] == ERASED
            nodes.append((l, a, int(events[a]), codes, code2, mask, int(need), int(allow)))
    return nodes


def write_case(handle, geom, t, rng, kind):
    reset = kind == "reset"
    zero_rate = {"reset": 0.0, "sparse": 0.03, "dense": 0.25}[kind]
    data, time = random_table(geom, rng, zero_rate, reset)
    rows = expand(geom, t, data, time)
    count = int(rng.integers(1, 2 * geom.d + 1))
    density = float(rng.choice((0.0, 0.05, 0.3)))
    flag_rate = float(rng.choice((0.0, 0.05, 0.3)))
    layers = [random_layer(geom, rng, density, flag_rate) for _ in range(count)]
    nodes = expected_nodes(geom, t, rows, layers)

    handle.write(f"case {geom.d} {count} {kind}\n")
    for a in range(MAX_ANC):
        handle.write("w " + " ".join(str(int(v)) for v in rows[a]) + "\n")
    for events, time_code, space_code in layers:
        handle.write(f"l {pack(events, 1):x} {pack(time_code, 2):x} {pack(space_code, 2):x}\n")
    handle.write(f"nodes {len(nodes)}\n")
    for l, a, defect, codes, code2, mask, need, allow in nodes:
        handle.write(f"n {l} {a} {defect} " + " ".join(str(int(c)) for c in codes)
                     + f" {int(code2)} {mask:x} {need} {allow}\n")
    return sum(node[6] for node in nodes)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--type", type=int, default=TYPE_X)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=40)
    parser.add_argument("--out", default="graph_vectors.txt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    kinds = ("reset", "sparse", "dense")
    zero_nodes = 0
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"cases {args.cases}\n")
        for k in range(args.cases):
            geom = Geometry(int(rng.choice((3, 5, 7, 9, 11))))
            zero_nodes += write_case(handle, geom, args.type, rng, kinds[k % len(kinds)])
    print(f"graph vectors: type {args.type}, {args.cases} cases, {zero_nodes} nodes with a zero "
          f"weight, written to {args.out}")


if __name__ == "__main__":
    main()
