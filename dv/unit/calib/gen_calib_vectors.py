#!/usr/bin/env python3
"""Calibration tables and their expanded weights from the reference model's geometry."""

import argparse
import random

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.geometry import SLOT_BOUND, SLOT_DOWN, SLOT_UP, geometry

DISTANCES = (3, 5, 7, 9, 11)
MAX_DATA = 121
MAX_ANC = 60
TIME_ENTRIES = 2 * MAX_ANC
WEIGHT_RESET = 2
CORR_WEIGHT_RESET = 1
SPACE_SLOTS = 4
RANDOM_TABLES = 20


def pack_table(data_x, data_z, time_anc, correlated):
    """cal_table_t as one integer: correlated above time_anc above data_z above data_x."""
    value = 0
    for k, weight in enumerate(list(data_x) + list(data_z) + list(time_anc) + list(correlated)):
        value |= weight << (4 * k)
    return value


def expand_row(geom, t, a, data, time_anc):
    """Slot weights and second boundary weight of ancilla a of type t."""
    slots = [0] * 7
    second = 0
    if a >= geom.n_anc:
        return slots, second
    exists = geom.slot_exists[t][a]
    qubits = geom.slot_qubit[t][a]
    for s in range(SPACE_SLOTS):
        if exists[s]:
            slots[s] = data[qubits[s]]
    bound = sorted(geom.boundary_qubits[t][a])
    if len(bound) > 2:
        raise SystemExit(f"gen: d = {geom.d} type {t} ancilla {a} has {len(bound)} boundary qubits")
    if bound:
        slots[SLOT_BOUND] = data[bound[0]]
        second = data[bound[-1]]
    entry = a if t == TYPE_X else geom.n_anc + a
    slots[SLOT_DOWN] = time_anc[entry]
    slots[SLOT_UP] = time_anc[entry]
    return slots, second


def pack_rows(geom, t, data, time_anc):
    """cal_rows_t as one integer: row a at bits 32a, second above slot 6 to slot 0."""
    value = 0
    for a in range(MAX_ANC):
        slots, second = expand_row(geom, t, a, data, time_anc)
        row = second << 28
        for s, weight in enumerate(slots):
            row |= weight << (4 * s)
        value |= row << (32 * a)
    return value


def tables(rng):
    """The reset table, corner cases, then random tables with a spread of zero weights.

    Each table is (data_x, data_z, time_anc, correlated), with correlated the
    W_c of the X and Z graphs.
    """
    yield ([WEIGHT_RESET] * MAX_DATA, [WEIGHT_RESET] * MAX_DATA, [WEIGHT_RESET] * TIME_ENTRIES,
           [CORR_WEIGHT_RESET] * 2)
    yield [15] * MAX_DATA, [0] * MAX_DATA, [15] * TIME_ENTRIES, [0, 15]
    yield [q % 16 for q in range(MAX_DATA)], [(q * 7 + 3) % 16 for q in range(MAX_DATA)], \
        [(k * 5 + 1) % 16 for k in range(TIME_ENTRIES)], [15, 0]
    for index in range(RANDOM_TABLES):
        zeros = index % 4 * 0.1

        def draw(size):
            return [0 if rng.random() < zeros else rng.randrange(16) for _ in range(size)]

        yield draw(MAX_DATA), draw(MAX_DATA), draw(TIME_ENTRIES), draw(2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="calib_vectors.txt")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    count = 0
    with open(args.out, "w", encoding="ascii") as handle:
        all_tables = list(tables(rng))
        handle.write(f"tables {len(all_tables)}\n")
        for data_x, data_z, time_anc, correlated in all_tables:
            fields = [f"{pack_table(data_x, data_z, time_anc, correlated):0364x}"]
            for d in DISTANCES:
                geom = geometry(d)
                fields.append(f"{pack_rows(geom, TYPE_X, data_x, time_anc):0480x}")
                fields.append(f"{pack_rows(geom, TYPE_Z, data_z, time_anc):0480x}")
            handle.write(" ".join(fields) + "\n")
            count += 1
    print(f"calib vectors: {count} tables expanded at distances {DISTANCES} into {args.out}")


if __name__ == "__main__":
    main()
