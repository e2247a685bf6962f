#!/usr/bin/env python3
"""Geometry vectors from the reference model for the geometry testbench."""

import argparse

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.geometry import ANC_SLOTS, SLOT_BOUND, geometry

DISTANCES = (3, 5, 7, 9, 11)
SPACE_SLOTS = 4


def mask_hex(mask):
    value = 0
    for q, bit in enumerate(mask):
        if bit:
            value |= 1 << q
    return f"{value:x}"


def ancilla_line(geom, t, a):
    row0 = mask_hex(geom.logical_mask(0))
    col0 = mask_hex(geom.logical_mask(1))
    head = [geom.d, t, a]
    if a >= geom.n_anc:
        return head + [0, geom.n_anc, geom.n_data] + [0] * 21 + [row0, col0]

    # Row of the ancilla among the rows that hold its type, and its place in that row
    i, j = geom.plaquette[t][a]
    rows = sorted({p[0] for p in geom.plaquette[t]})
    row = rows.index(i)
    column = sum(1 for (pi, pj) in geom.plaquette[t] if pi == i and pj < j)
    support = list(geom.support[t][a]) + [0] * (SPACE_SLOTS - len(geom.support[t][a]))
    exists = geom.slot_exists[t][a]
    neighbour = [n if n is not None else 0 for n in geom.slot_neighbor[t][a]]
    qubit = [geom.slot_qubit[t][a][s] if exists[s] else 0 for s in range(SPACE_SLOTS)]
    bound = list(geom.boundary_qubits[t][a])
    canon = geom.slot_qubit[t][a][SLOT_BOUND] if exists[SLOT_BOUND] else 0
    slot_bits = sum(1 << s for s in range(SPACE_SLOTS) if exists[s])
    line = head + [1, geom.n_anc, geom.n_data, row, column, len(geom.support[t][a])] + support
    line += [slot_bits] + neighbour + qubit
    line += [len(bound)] + (bound + [0, 0])[:2] + [int(exists[SLOT_BOUND]), canon, row0, col0]
    return line


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="geom_vectors.txt")
    args = parser.parse_args()

    lines = 0
    with open(args.out, "w", encoding="ascii") as handle:
        for d in DISTANCES:
            geom = geometry(d)
            for t in (TYPE_X, TYPE_Z):
                for a in range(ANC_SLOTS):
                    handle.write(" ".join(str(field) for field in ancilla_line(geom, t, a)) + "\n")
                    lines += 1
    print(f"geometry vectors: {lines} ancilla entries written to {args.out}")


if __name__ == "__main__":
    main()
