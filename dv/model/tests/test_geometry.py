"""Geometry invariants."""

import itertools

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.geometry import Geometry, SLOT_BOUND, plaquette_type

DISTANCES = (3, 5, 7, 9, 11)


def pauli_commutes(support_a, support_b):
    return len(set(support_a) & set(support_b)) % 2 == 0


@pytest.mark.parametrize("d", DISTANCES)
def test_counts(d):
    geom = Geometry(d)
    print(f"d={d}: {geom.n_data} data, {geom.n_anc} ancillas per type")
    assert geom.n_data == d * d
    assert geom.n_anc == (d * d - 1) // 2
    for t in (TYPE_X, TYPE_Z):
        assert len(geom.plaquette[t]) == geom.n_anc
        assert geom.plaquette[t] == sorted(geom.plaquette[t])
        weights = [len(s) for s in geom.support[t]]
        assert weights.count(2) == d - 1
        assert weights.count(4) == geom.n_anc - (d - 1)


@pytest.mark.parametrize("d", DISTANCES)
def test_data_in_one_or_two(d):
    geom = Geometry(d)
    for t in (TYPE_X, TYPE_Z):
        for q in range(geom.n_data):
            count = sum(q in s for s in geom.support[t])
            assert count in (1, 2), (t, q, count)


@pytest.mark.parametrize("d", DISTANCES)
def test_stabilizers_commute(d):
    geom = Geometry(d)
    for sx in geom.support[TYPE_X]:
        for sz in geom.support[TYPE_Z]:
            assert pauli_commutes(sx, sz)


@pytest.mark.parametrize("d", DISTANCES)
def test_logicals(d):
    geom = Geometry(d)
    z_logical = geom.logical_support(0)
    x_logical = geom.logical_support(1)
    assert z_logical == list(range(d))
    assert x_logical == [r * d for r in range(d)]

    # Z_L commutes with X stabilizers, X_L with Z stabilizers
    for s in geom.support[TYPE_X]:
        assert pauli_commutes(z_logical, s)
    for s in geom.support[TYPE_Z]:
        assert pauli_commutes(x_logical, s)
    assert not pauli_commutes(z_logical, x_logical)

    # Logicals are not stabilizers: rank rises when added
    for t, logical in ((TYPE_Z, z_logical), (TYPE_X, x_logical)):
        h = geom.check[t]
        row = np.zeros(geom.n_data, dtype=np.uint8)
        row[logical] = 1
        assert gf2_rank(np.vstack([h, row])) == gf2_rank(h) + 1


def gf2_rank(matrix):
    m = matrix.copy() % 2
    rank = 0
    rows, cols = m.shape
    for c in range(cols):
        pivot = next((r for r in range(rank, rows) if m[r, c]), None)
        if pivot is None:
            continue
        m[[rank, pivot]] = m[[pivot, rank]]
        for r in range(rows):
            if r != rank and m[r, c]:
                m[r] ^= m[rank]
        rank += 1
    return rank


@pytest.mark.parametrize("d", DISTANCES)
def test_slots(d):
    geom = Geometry(d)
    for t in (TYPE_X, TYPE_Z):
        for a, (i, j) in enumerate(geom.plaquette[t]):
            for s in range(4):
                nb = geom.slot_neighbor[t][a][s]
                q = geom.slot_qubit[t][a][s]
                assert geom.slot_exists[t][a][s] == (nb is not None)
                if nb is None:
                    assert q is None
                    continue

                # Shared qubit lies in both stabilizers, neighbour links back
                assert q in geom.support[t][a] and q in geom.support[t][nb]
                assert plaquette_type(d, *geom.plaquette[t][nb]) == t
                assert geom.slot_neighbor[t][nb][3 - s] == a
                assert geom.slot_qubit[t][nb][3 - s] == q

            # Every support qubit is a space slot or a boundary qubit
            shared = {geom.slot_qubit[t][a][s] for s in range(4)} - {None}
            assert shared | set(geom.boundary_qubits[t][a]) == set(geom.support[t][a])
            assert not shared & set(geom.boundary_qubits[t][a])
            if geom.boundary_qubits[t][a]:
                assert geom.slot_exists[t][a][SLOT_BOUND]
                assert geom.slot_qubit[t][a][SLOT_BOUND] == min(geom.boundary_qubits[t][a])
            else:
                assert not geom.slot_exists[t][a][SLOT_BOUND]
                assert geom.slot_qubit[t][a][SLOT_BOUND] is None


@pytest.mark.parametrize("d", DISTANCES)
def test_boundary_pairs_differ_by_stabilizer(d):
    geom = Geometry(d)
    for t in (TYPE_X, TYPE_Z):
        other = [set(s) for s in geom.support[1 - t]]
        for a in range(geom.n_anc):
            bound = geom.boundary_qubits[t][a]
            assert len(bound) <= 2
            for q0, q1 in itertools.combinations(bound, 2):
                assert {q0, q1} in other, (t, a, q0, q1)


@pytest.mark.parametrize("d", DISTANCES)
def test_boundary_graph_connected(d):
    geom = Geometry(d)
    for t in (TYPE_X, TYPE_Z):
        seen = {0}
        stack = [0]
        while stack:
            a = stack.pop()
            for nb in geom.slot_neighbor[t][a]:
                if nb is not None and nb not in seen:
                    seen.add(nb)
                    stack.append(nb)
        assert len(seen) == geom.n_anc
        assert any(geom.boundary_qubits[t])


def test_small_distance_tables():
    geom = Geometry(3)
    assert geom.plaquette[TYPE_X] == [(0, 2), (1, 1), (2, 2), (3, 1)]
    assert geom.plaquette[TYPE_Z] == [(1, 0), (1, 2), (2, 1), (2, 3)]
    assert geom.support[TYPE_X] == [[1, 2], [0, 1, 3, 4], [4, 5, 7, 8], [6, 7]]
    assert geom.support[TYPE_Z] == [[0, 3], [1, 2, 4, 5], [3, 4, 6, 7], [5, 8]]
    assert geom.boundary_qubits[TYPE_X] == [[2], [0, 3], [5, 8], [6]]
    assert geom.boundary_qubits[TYPE_Z] == [[0], [1, 2], [6, 7], [8]]
