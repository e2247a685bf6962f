"""Rotated surface-code geometry."""

import numpy as np

from . import TYPE_X, TYPE_Z

SLOT_NW, SLOT_NE, SLOT_SW, SLOT_SE, SLOT_BOUND, SLOT_DOWN, SLOT_UP = range(7)
SLOT_COUNT = 7
ANC_SLOTS = 64
MAX_LAYERS = 22
BOUNDARY_NODE = MAX_LAYERS * ANC_SLOTS

# Plaquette offset and data-qubit offset of each space slot
SPACE_OFFSETS = (
    ((-1, -1), (-1, -1)),
    ((-1, +1), (-1, 0)),
    ((+1, -1), (0, -1)),
    ((+1, +1), (0, 0)),
)


def node_address(layer, ancilla):
    return (layer << 6) | ancilla


def plaquette_type(d, i, j):
    """Stabilizer type carried by plaquette (i, j), or None."""
    if not (0 <= i <= d and 0 <= j <= d):
        return None
    even = (i + j) % 2 == 0
    if 1 <= i <= d - 1 and 1 <= j <= d - 1:
        return TYPE_X if even else TYPE_Z
    if (i == 0 or i == d) and 1 <= j <= d - 1:
        return TYPE_X if even else None
    if (j == 0 or j == d) and 1 <= i <= d - 1:
        return TYPE_Z if not even else None
    return None


class Geometry:
    def __init__(self, d):
        if d not in (3, 5, 7, 9, 11):
            raise ValueError(f"distance {d} not supported")
        self.d = d
        self.n_data = d * d
        self.n_anc = (d * d - 1) // 2
        self.n_qubits = 2 * d * d - 1

        # Enumerate plaquettes in raster order
        self.plaquette = [[], []]
        index_of = {}
        for i in range(d + 1):
            for j in range(d + 1):
                t = plaquette_type(d, i, j)
                if t is not None:
                    index_of[(t, i, j)] = len(self.plaquette[t])
                    self.plaquette[t].append((i, j))

        # Supports
        self.support = [[], []]
        for t in (TYPE_X, TYPE_Z):
            for (i, j) in self.plaquette[t]:
                qubits = []
                for (r, c) in ((i - 1, j - 1), (i - 1, j), (i, j - 1), (i, j)):
                    if 0 <= r < d and 0 <= c < d:
                        qubits.append(r * d + c)
                self.support[t].append(sorted(qubits))

        # Stabilizers containing each data qubit
        self.stabilizers_of = [[[] for _ in range(self.n_data)] for _ in range(2)]
        for t in (TYPE_X, TYPE_Z):
            for a, qubits in enumerate(self.support[t]):
                for q in qubits:
                    self.stabilizers_of[t][q].append(a)

        # Slots
        self.slot_exists = [[], []]
        self.slot_neighbor = [[], []]
        self.slot_qubit = [[], []]
        self.boundary_qubits = [[], []]
        for t in (TYPE_X, TYPE_Z):
            for a, (i, j) in enumerate(self.plaquette[t]):
                exists = [False] * 5
                neighbor = [None] * 4
                qubit = [None] * 5
                for s, ((di, dj), (qi, qj)) in enumerate(SPACE_OFFSETS):
                    key = (t, i + di, j + dj)
                    if key in index_of:
                        exists[s] = True
                        neighbor[s] = index_of[key]
                        qubit[s] = (i + qi) * d + (j + qj)
                bound = [q for q in self.support[t][a] if len(self.stabilizers_of[t][q]) == 1]
                if bound:
                    exists[4] = True
                    qubit[4] = bound[0]
                self.slot_exists[t].append(exists)
                self.slot_neighbor[t].append(neighbor)
                self.slot_qubit[t].append(qubit)
                self.boundary_qubits[t].append(bound)

        # Parity-check matrices
        self.check = []
        for t in (TYPE_X, TYPE_Z):
            h = np.zeros((self.n_anc, self.n_data), dtype=np.uint8)
            for a, qubits in enumerate(self.support[t]):
                h[a, qubits] = 1
            self.check.append(h)

    def logical_support(self, basis):
        d = self.d
        if basis == 0:
            return list(range(d))
        return [r * d for r in range(d)]

    def logical_mask(self, basis):
        mask = np.zeros(self.n_data, dtype=np.uint8)
        mask[self.logical_support(basis)] = 1
        return mask

    def syndrome(self, t, bits):
        """Parities of a data bit vector on the stabilizers of type t."""
        return (self.check[t].astype(np.int64) @ np.asarray(bits, dtype=np.int64) % 2).astype(np.uint8)

    def x_ancilla_qubit(self, a):
        return self.n_data + a

    def z_ancilla_qubit(self, a):
        return self.n_data + self.n_anc + a

    def ancilla_qubit(self, t, a):
        return self.n_data + t * self.n_anc + a


_cache = {}


def geometry(d):
    """Shared Geometry instance per distance."""
    if d not in _cache:
        _cache[d] = Geometry(d)
    return _cache[d]
