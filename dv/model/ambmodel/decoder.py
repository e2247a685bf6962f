"""Weighted union-find decoder in the canonical order."""

from dataclasses import dataclass, field

import numpy as np

from .geometry import (ANC_SLOTS, BOUNDARY_NODE, SLOT_BOUND, SLOT_DOWN, SLOT_UP,
                       SLOT_COUNT)

SPACE = 0
TIME = 1
DECODE_OK = 0
DECODE_CAPPED = 1
DEFAULT_CLUSTER_CAP = 1408
WEIGHT_MAX = 15
GROWTH_UNIT = "unit"
GROWTH_PASSES = "passes"


@dataclass
class Layer:
    events: np.ndarray
    time_weight: np.ndarray
    space_weight: np.ndarray


@dataclass
class Shape:
    layers: int
    bottom_open: bool = False
    top_open: bool = False


@dataclass
class DecodeResult:
    corrections: list
    status: int
    tree_edges: list
    stats: dict = field(default_factory=dict)
    rounds: list = field(default_factory=list)


def clean_layer(geom, events=None):
    if events is None:
        events = np.zeros(geom.n_anc, dtype=np.uint8)
    return Layer(np.array(events, dtype=np.uint8),
                 np.full(geom.n_anc, 2, dtype=np.uint8),
                 np.full(geom.n_data, 2, dtype=np.uint8))


class Graph:
    """Static decoding graph of one type for one window shape.

    Nodes are numbered densely as layer * n_anc + ancilla, which keeps the
    order of node addresses. The boundary node B takes the next number.
    """

    def __init__(self, geom, t, shape):
        n_anc = geom.n_anc
        layers = shape.layers
        if not 1 <= layers <= 22:
            raise ValueError("window must have 1 to 22 layers")
        if shape.bottom_open and layers < 2:
            raise ValueError("an open bottom needs a second layer")
        self.geom = geom
        self.t = t
        self.shape = shape
        self.n_anc = n_anc
        self.n_nodes = layers * n_anc
        self.boundary = self.n_nodes
        first = 1 if shape.bottom_open else 0
        self.first_layer = first
        self.node_exists = [n // n_anc >= first for n in range(self.n_nodes)]
        self.address = [(n // n_anc) * ANC_SLOTS + n % n_anc for n in range(self.n_nodes)]
        self.address.append(BOUNDARY_NODE)

        # Edge table: ends, slot at each end, weight source, correction
        self.edge_u = []
        self.edge_v = []
        self.edge_slot_u = []
        self.edge_slot_v = []
        self.edge_source = []
        self.edge_correction = []
        self.node_slots = [[] for _ in range(self.n_nodes)]
        index_of = {}

        for n in range(self.n_nodes):
            if not self.node_exists[n]:
                continue
            layer, a = divmod(n, n_anc)
            for s in range(SLOT_COUNT):
                end = self._other_end(layer, a, s)
                if end is None:
                    continue
                v, slot_v, source, correction = end
                key = (min(n, v), max(n, v), correction)
                if key not in index_of:
                    index_of[key] = len(self.edge_u)
                    self.edge_u.append(n)
                    self.edge_v.append(v)
                    self.edge_slot_u.append(s)
                    self.edge_slot_v.append(slot_v)
                    self.edge_source.append(source)
                    self.edge_correction.append(correction)
                self.node_slots[n].append((s, index_of[key]))
        self.n_edges = len(self.edge_u)

        # Edges are created at their lower end, so index order is (node, slot) order
        assert all(u < v for u, v in zip(self.edge_u, self.edge_v))
        self._gather = None

    def _other_end(self, layer, a, s):
        geom, t, shape = self.geom, self.t, self.shape
        n_anc = self.n_anc
        if s < SLOT_BOUND:
            if not geom.slot_exists[t][a][s]:
                return None
            q = geom.slot_qubit[t][a][s]
            v = layer * n_anc + geom.slot_neighbor[t][a][s]
            return v, 3 - s, ("space", layer, q), (SPACE, layer, q)
        if s == SLOT_BOUND:
            if not geom.slot_exists[t][a][s]:
                return None
            return (self.boundary, None, ("bound", layer, a),
                    (SPACE, layer, geom.slot_qubit[t][a][s]))
        if s == SLOT_DOWN:
            if layer == 0:
                return None
            if layer == 1 and shape.bottom_open:
                return self.boundary, None, ("time", 0, a), (TIME, 0, a)
            return ((layer - 1) * n_anc + a, SLOT_UP, ("time", layer - 1, a),
                    (TIME, layer - 1, a))
        if layer == shape.layers - 1:
            if not shape.top_open:
                return None
            return self.boundary, None, ("time", layer, a), (TIME, layer, a)
        return (layer + 1) * n_anc + a, SLOT_DOWN, ("time", layer, a), (TIME, layer, a)

    def weights(self, layers):
        if self._gather is None:
            self._build_gather()
        count = self.shape.layers
        space = np.stack([np.asarray(layers[k].space_weight) for k in range(count)]).astype(np.int64).ravel()
        time = np.stack([np.asarray(layers[k].time_weight) for k in range(count)]).astype(np.int64).ravel()
        kind, first, second = self._gather
        return np.where(kind == 0, np.minimum(space[first], space[second]),
                        time[np.minimum(first, time.size - 1)])

    def _build_gather(self):
        # Index each edge's weight in the stacked per-layer vectors
        geom, t = self.geom, self.t
        kind, first, second = [], [], []
        for source, layer, index in self.edge_source:
            if source == "space":
                q0 = q1 = layer * geom.n_data + index
            elif source == "bound":
                qubits = geom.boundary_qubits[t][index]
                q0 = layer * geom.n_data + qubits[0]
                q1 = layer * geom.n_data + qubits[-1]
            else:
                kind.append(1)
                first.append(layer * self.n_anc + index)
                second.append(0)
                continue
            kind.append(0)
            first.append(q0)
            second.append(q1)
        self._gather = (np.array(kind), np.array(first), np.array(second))


_graphs = {}


def graph_for(geom, t, shape):
    key = (geom.d, t, shape.layers, bool(shape.bottom_open), bool(shape.top_open))
    if key not in _graphs:
        _graphs[key] = Graph(geom, t, Shape(*key[2:]))
    return _graphs[key]


class UnionFind:
    def __init__(self, graph, defects, cluster_cap):
        size = graph.n_nodes + 1
        self.graph = graph
        self.parent = list(range(size))
        self.size = [1] * size
        self.parity = list(defects) + [0]
        self.capped = [False] * size
        self.members = [[n] for n in range(size)]
        self.boundary = graph.boundary
        self.address = graph.address
        self.cluster_cap = cluster_cap
        self.odd_roots = {n for n in range(graph.n_nodes) if self.parity[n]}

    def find(self, n):
        parent = self.parent
        root = n
        while parent[root] != root:
            root = parent[root]
        while parent[n] != root:
            parent[n], n = root, parent[n]
        return root

    def union(self, u, v):
        """Merge the clusters of u and v. Return True for a tree edge."""
        ru = self.find(u)
        rv = self.find(v)
        if ru == rv:
            return False
        b = self.boundary
        if rv == b:
            ru, rv = rv, ru
        elif ru != b:
            if (self.size[rv] > self.size[ru]
                    or (self.size[rv] == self.size[ru] and self.address[rv] < self.address[ru])):
                ru, rv = rv, ru

        # Absorb rv into ru
        self.parent[rv] = ru
        self.size[ru] += self.size[rv]
        self.parity[ru] ^= self.parity[rv]
        self.capped[ru] = ru != b and self.size[ru] > self.cluster_cap
        self.members[ru].extend(self.members[rv])
        self.members[rv] = None
        self.odd_roots.discard(rv)
        if self.parity[ru] and ru != b:
            self.odd_roots.add(ru)
        else:
            self.odd_roots.discard(ru)
        return True

    def active(self, root):
        return self.parity[root] == 1 and root != self.boundary and not self.capped[root]


def peel(graph, uf, tree, defects):
    """Return the set of tree-edge indices that are corrections.

    A tree edge is a correction when the part it cuts away from its tree's
    root holds an odd number of defects. The root is B for B's tree, which
    makes the rule match the specification's for every tree that is even or
    holds B.
    """
    adjacency = {}
    for e in tree:
        u, v = graph.edge_u[e], graph.edge_v[e]
        adjacency.setdefault(u, []).append((v, e))
        adjacency.setdefault(v, []).append((u, e))

    corrected = set()
    visited = set()
    roots = sorted({uf.find(graph.edge_u[e]) for e in tree})
    for root in roots:
        # Order nodes from the root outwards
        order = [(root, None, None)]
        visited.add(root)
        k = 0
        while k < len(order):
            n = order[k][0]
            for m, e in adjacency.get(n, ()):
                if m not in visited:
                    visited.add(m)
                    order.append((m, n, e))
            k += 1

        # Accumulate parities from the leaves inwards
        parity = {n: (defects[n] if n < graph.n_nodes else 0) for n, _, _ in order}
        for n, up, e in reversed(order):
            if up is None:
                continue
            if parity[n]:
                corrected.add(e)
                parity[up] ^= 1
    return corrected


def decode_window(geom, t, layers, shape, cluster_cap=DEFAULT_CLUSTER_CAP,
                  report_order=None, record=False, growth=GROWTH_PASSES):
    """Decode one window of one type.

    growth selects unit rounds (GROWTH_UNIT, the specification's order) or
    passes of several unit rounds (GROWTH_PASSES), which give the same
    result. report_order, when given, reorders each batch of unions (the load
    batch and every round's or pass's reports) and serves the
    order-independence checks. record keeps each round's or pass's fused
    edges, clusters and reports.
    """
    if growth not in (GROWTH_UNIT, GROWTH_PASSES):
        raise ValueError(f"unknown growth mode {growth}")
    if len(layers) < shape.layers:
        raise ValueError("fewer layers than the shape needs")
    graph = graph_for(geom, t, shape)
    n_nodes = graph.n_nodes
    weight_array = graph.weights(layers)
    if np.any(weight_array > WEIGHT_MAX):
        raise ValueError("edge weight above 15")
    weight = weight_array.tolist()
    events = np.stack([np.asarray(layers[k].events, dtype=np.uint8) & 1 for k in range(shape.layers)])
    if shape.bottom_open:
        events[0] = 0
    defects = events.ravel().tolist()

    uf = UnionFind(graph, defects, cluster_cap)
    edge_u, edge_v = graph.edge_u, graph.edge_v
    edge_slot_u, edge_slot_v = graph.edge_slot_u, graph.edge_slot_v
    node_slots = graph.node_slots
    boundary = graph.boundary
    address = graph.address
    fused = [False] * graph.n_edges
    count_u = [0] * graph.n_edges
    count_v = [0] * graph.n_edges
    tree = []
    tree_edges = []
    stats = {"defects": sum(defects), "load_fusions": 0, "growth_rounds": 0, "passes": 0,
             "reports": 0, "unions": 0, "dropped": 0, "node_grows": 0,
             "slot_grows": 0, "frontier_max": 0}
    rounds = []

    def apply(batch):
        if report_order is not None:
            batch = report_order(batch)
        for reporter, slot, e in batch:
            if uf.union(edge_u[e], edge_v[e]):
                tree.append(e)
                tree_edges.append((address[reporter], slot))
                stats["unions"] += 1
            else:
                stats["dropped"] += 1

    # Fuse weight-0 edges at load
    batch = []
    for e in np.flatnonzero(weight_array == 0).tolist():
        fused[e] = True
        batch.append((edge_u[e], edge_slot_u[e], e))
    stats["load_fusions"] = len(batch)
    apply(batch)
    if record:
        rounds.append({"round": 0, "fused": {e for _, _, e in batch},
                       "reports": [(address[n], s) for n, s, _ in batch],
                       "clusters": clusters_of(uf, graph)})

    # Grow until no cluster is active
    previous = set()
    while True:
        roots = [r for r in uf.odd_roots if not uf.capped[r]]
        if not roots:
            break
        front = [n for r in roots for n in uf.members[r]]

        # Take the smallest limit over the edges of the last front and this one
        step = 1
        if growth == GROWTH_PASSES:
            growing = set(front)
            near = growing | previous
            limit = None
            for n in near:
                for s, e in node_slots[n]:
                    if fused[e]:
                        continue
                    far = edge_v[e] if edge_u[e] == n else edge_u[e]
                    remaining = weight[e] - count_u[e] - count_v[e]
                    if far != boundary and far in near:
                        remaining = (remaining + 1) // 2
                    if limit is None or remaining < limit:
                        limit = remaining
            step = max(1, limit or 1)
            previous = growing

        stats["passes"] += 1
        stats["growth_rounds"] += step
        grown_by = {}
        for n in front:
            for s, e in node_slots[n]:
                if fused[e]:
                    continue
                if edge_u[e] == n:
                    count_u[e] = min(count_u[e] + step, weight[e])
                else:
                    count_v[e] = min(count_v[e] + step, weight[e])
                stats["slot_grows"] += 1
                reporter = grown_by.get(e)
                grown_by[e] = n if reporter is None else min(reporter, n)
        stats["node_grows"] += len(front)
        stats["frontier_max"] = max(stats["frontier_max"], len(front))

        # Report the newly fused edges in (reporter, slot) order
        batch = []
        for e, reporter in grown_by.items():
            if count_u[e] + count_v[e] >= weight[e]:
                fused[e] = True
                slot = edge_slot_u[e] if reporter == edge_u[e] else edge_slot_v[e]
                batch.append((reporter, slot, e))
        batch.sort(key=lambda item: (address[item[0]], item[1]))
        stats["reports"] += len(batch)
        apply(batch)
        if record:
            rounds.append({"round": stats["growth_rounds"], "fused": {e for _, _, e in batch},
                           "reports": [(address[n], s) for n, s, _ in batch],
                           "clusters": clusters_of(uf, graph)})

    # Capped clusters left odd
    status = DECODE_OK
    for r in range(n_nodes):
        if uf.parent[r] == r and uf.capped[r] and uf.parity[r]:
            status = DECODE_CAPPED

    corrected = peel(graph, uf, tree, defects)
    corrections = sorted(graph.edge_correction[e] for e in corrected)
    stats["tree_edges"] = len(tree)
    stats["corrections"] = len(corrections)
    stats["clusters"] = sum(1 for r in range(n_nodes + 1)
                            if uf.parent[r] == r and uf.size[r] > 1)
    stats["max_cluster"] = max((uf.size[r] for r in range(n_nodes) if uf.parent[r] == r), default=0)
    return DecodeResult(corrections, status, tree_edges, stats, rounds)


def clusters_of(uf, graph):
    """Partition of nodes into clusters of more than one node, with parities."""
    groups = {}
    for n in range(graph.n_nodes + 1):
        groups.setdefault(uf.find(n), []).append(n)
    return {frozenset(members): uf.parity[root] for root, members in groups.items() if len(members) > 1}
