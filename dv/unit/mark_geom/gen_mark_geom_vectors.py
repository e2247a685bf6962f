#!/usr/bin/env python3
"""Mark node vectors from the reference model's geometry."""

import argparse

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.geometry import SLOT_BOUND, geometry

DISTANCES = (3, 5, 7, 9, 11)
DATA_SLOTS = 128


def qubit_line(geom, t, q):
    """d, type, qubit, pair, second, both ancillas and both slots."""
    head = [geom.d, t, q]
    if q >= geom.n_data:
        return head + [0] * 6
    ancillas = sorted(geom.stabilizers_of[t][q])
    if len(ancillas) == 2:
        slots = []
        for k, a in enumerate(ancillas):
            other = ancillas[1 - k]
            found = [s for s in range(4)
                     if geom.slot_qubit[t][a][s] == q and geom.slot_neighbor[t][a][s] == other]
            assert len(found) == 1, (geom.d, t, q, a)
            slots.append(found[0])
        return head + [1, 0, ancillas[0], ancillas[1], slots[0], slots[1]]
    a = ancillas[0]
    second = int(geom.boundary_qubits[t][a][0] != q)
    return head + [0, second, a, 0, SLOT_BOUND, 0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="mark_geom_vectors.txt")
    args = parser.parse_args()

    lines = 0
    with open(args.out, "w", encoding="ascii") as handle:
        for d in DISTANCES:
            geom = geometry(d)
            for t in (TYPE_X, TYPE_Z):
                for q in range(DATA_SLOTS):
                    handle.write(" ".join(str(field) for field in qubit_line(geom, t, q)) + "\n")
                    lines += 1
    print(f"mark node vectors: {lines} qubit entries written to {args.out}")


if __name__ == "__main__":
    main()
