"""Scan groups and hazards of the growth passes."""

from collections import Counter
from dataclasses import dataclass

import numpy as np

from .decoder import DEFAULT_CLUSTER_CAP, decode_window, graph_for
from .geometry import ANC_SLOTS, SLOT_BOUND

GAP_MAX = 3


class Partition:
    """Clusters of a window's nodes and B, rebuilt from a record of the model.

    Unions follow the model's rules only as far as membership, parity and
    size go, which is all that activity depends on.
    """

    def __init__(self, graph, defects, clusters, cluster_cap):
        size = graph.n_nodes + 1
        self.boundary = graph.boundary
        self.cluster_cap = cluster_cap
        self.parent = list(range(size))
        self.parity = list(defects) + [0]
        self.members = [[n] for n in range(size)]
        self.holds_boundary = [n == self.boundary for n in range(size)]
        for nodes, parity in clusters.items():
            nodes = sorted(nodes)
            root = nodes[0]
            for n in nodes[1:]:
                self.parent[n] = root
                self.members[n] = None
            self.members[root] = nodes
            self.parity[root] = parity
            self.holds_boundary[root] = self.boundary in nodes

    def find(self, n):
        while self.parent[n] != n:
            self.parent[n] = self.parent[self.parent[n]]
            n = self.parent[n]
        return n

    def root_active(self, root):
        return (self.parity[root] == 1 and len(self.members[root]) <= self.cluster_cap
                and not self.holds_boundary[root])

    def active(self, n):
        return self.root_active(self.find(n))

    def union(self, u, v):
        """Merge the clusters of u and v. Return the nodes whose activity changed, or None."""
        ru, rv = self.find(u), self.find(v)
        if ru == rv:
            return None
        nodes_u, nodes_v = self.members[ru], self.members[rv]
        active_u, active_v = self.root_active(ru), self.root_active(rv)
        active = (self.parity[ru] != self.parity[rv] and len(nodes_u) + len(nodes_v) <= self.cluster_cap
                  and not (self.holds_boundary[ru] or self.holds_boundary[rv]))
        changed = (list(nodes_u) if active_u != active else []) + (list(nodes_v) if active_v != active else [])

        # Merge the smaller member list into the larger
        if len(nodes_u) < len(nodes_v):
            ru, rv = rv, ru
        self.parent[rv] = ru
        self.parity[ru] ^= self.parity[rv]
        self.holds_boundary[ru] |= self.holds_boundary[rv]
        self.members[ru].extend(self.members[rv])
        self.members[rv] = None
        return changed


@dataclass
class GrowthPass:
    """One growth pass of the model: its front, its reports and the fusions around it."""

    number: int
    clusters: dict
    front: list
    reports: list
    fused: set
    fused_before: set


@dataclass
class WindowPasses:
    result: object
    graph: object
    defects: list
    cluster_cap: int
    passes: list

    def partition(self, growth_pass):
        """Clusters at the start of a pass, ready for its unions to be replayed."""
        return Partition(self.graph, self.defects, growth_pass.clusters, self.cluster_cap)

    def address(self, n):
        return (n // self.graph.n_anc) * ANC_SLOTS + n % self.graph.n_anc

    def layer(self, n):
        return n // self.graph.n_anc


def window_passes(geom, t, layers, shape, cluster_cap=DEFAULT_CLUSTER_CAP):
    """Decode a window of weights with the model and split its record into passes."""
    result = decode_window(geom, t, layers, shape, cluster_cap=cluster_cap, record=True)
    graph = graph_for(geom, t, shape)
    events = np.stack([np.asarray(layers[k].events, dtype=np.uint8) & 1 for k in range(shape.layers)])
    if shape.bottom_open:
        events[0] = 0
    defects = events.ravel().tolist()
    slot_edge = [dict(slots) for slots in graph.node_slots]

    passes = []
    fused_before = set(result.rounds[0]["fused"])
    for number in range(1, len(result.rounds)):
        clusters = result.rounds[number - 1]["clusters"]
        partition = Partition(graph, defects, clusters, cluster_cap)
        front = [n for n in range(graph.n_nodes) if partition.active(n)]
        reports = []
        for address, slot in result.rounds[number]["reports"]:
            n = (address >> 6) * graph.n_anc + (address & (ANC_SLOTS - 1))
            reports.append((n, slot, slot_edge[n][slot]))
        fused = set(result.rounds[number]["fused"])
        passes.append(GrowthPass(number, clusters, front, reports, fused, set(fused_before)))
        fused_before |= fused
    return WindowPasses(result, graph, defects, cluster_cap, passes)


def scan_groups(front, n_anc, lanes):
    """Group of each front node: up to lanes consecutive nodes of one layer, in address order."""
    group = {}
    number = -1
    layer = None
    taken = lanes
    for n in sorted(front):
        if n // n_anc != layer or taken == lanes:
            number += 1
            taken = 0
            layer = n // n_anc
        group[n] = number
        taken += 1
    return group


def classify(window, lanes):
    """Count the hazards between groups in flight, over every pass of a window.

    neighbours_<kind>_gap<g>: an unfused edge whose ends both grow, in groups g
    apart. both_ends_<kind>_gap<g>: the same edge fuses in that pass.
    far_end_<where>: a node with unfused edges to growing nodes of two
    consecutive groups, itself growing or idle, and far_end_<where>_both_fuse
    when both of those edges fuse in the pass. reports_group_max and
    merges_max are the most reports of one group and the most unions into
    one cluster in one pass.
    """
    graph = window.graph
    edge_u, edge_v = graph.edge_u, graph.edge_v
    counts = Counter()
    for growth_pass in window.passes:
        group = scan_groups(growth_pass.front, graph.n_anc, lanes)
        fused_before, fused = growth_pass.fused_before, growth_pass.fused

        # Edges between growing nodes, and the far ends of every group
        seen = set()
        near = {}
        for n in growth_pass.front:
            for slot, e in graph.node_slots[n]:
                if e in fused_before:
                    continue
                far = edge_v[e] if edge_u[e] == n else edge_u[e]
                if far == graph.boundary:
                    continue
                near.setdefault(far, []).append((group[n], e))
                if far not in group or e in seen:
                    continue
                seen.add(e)
                gap = group[edge_v[e]] - group[edge_u[e]]
                if 1 <= gap <= GAP_MAX:
                    kind = "space" if slot < SLOT_BOUND else "time"
                    counts[f"neighbours_{kind}_gap{gap}"] += 1
                    if e in fused:
                        counts[f"both_ends_{kind}_gap{gap}"] += 1

        for far, ends in near.items():
            fusing = -1
            for group_a, edge_a in ends:
                for group_b, edge_b in ends:
                    if group_b - group_a == 1:
                        fusing = max(fusing, (edge_a in fused) + (edge_b in fused))
            if fusing < 0:
                continue
            where = "growing" if far in group else "idle"
            counts[f"far_end_{where}"] += 1
            if fusing == 2:
                counts[f"far_end_{where}_both_fuse"] += 1

        # Reports per group and unions chained into one cluster
        per_group = Counter(group[n] for n, _, _ in growth_pass.reports)
        counts["reports_group_max"] = max(counts["reports_group_max"], max(per_group.values(), default=0))
        partition = window.partition(growth_pass)
        merges = {}
        for _, _, e in growth_pass.reports:
            ru, rv = partition.find(edge_u[e]), partition.find(edge_v[e])
            if partition.union(edge_u[e], edge_v[e]) is None:
                continue
            root = partition.find(ru)
            merges[root] = merges.pop(ru, 0) + merges.pop(rv, 0) + 1
        counts["merges_max"] = max(counts["merges_max"], max(merges.values(), default=0))
        counts["reports"] += len(growth_pass.reports)
    return counts


@dataclass
class LateUnion:
    """A node whose activity the last union of a pass changes, in an earlier layer than its reporter."""

    pass_number: int
    reporter: int
    node: int
    active_at_row: bool
    active_after: bool
    last_pass: bool
    boundary: bool


def late_unions(window):
    """Every node whose activity the last union of a pass changes, in an earlier layer than the
    union's reporting node, with the node's activity after the unions reported up to its own
    layer and after the whole pass, and whether its cluster then holds B."""
    graph = window.graph
    edge_u, edge_v = graph.edge_u, graph.edge_v
    found = []
    for growth_pass in window.passes:
        partition = window.partition(growth_pass)
        last = None
        for reporter, _, e in growth_pass.reports:
            changed = partition.union(edge_u[e], edge_v[e])
            if changed is not None:
                last = (reporter, changed)
        if last is None:
            continue
        reporter, changed = last
        for node in changed:
            if node == graph.boundary or window.layer(node) >= window.layer(reporter):
                continue
            early = window.partition(growth_pass)
            for n, _, e in growth_pass.reports:
                if window.layer(n) > window.layer(node):
                    break
                early.union(edge_u[e], edge_v[e])
            found.append(LateUnion(growth_pass.number, window.address(reporter), window.address(node),
                                   early.active(node), partition.active(node),
                                   growth_pass.number == len(window.passes),
                                   partition.holds_boundary[partition.find(node)]))
    return found


# Kinds of late union, by the node's activity after the unions of its own layer and after the pass
LATE_UNION_KINDS = {
    "ending_even": "active after the unions up to its own layer, and made even by the last union of "
                   "the last pass, so a query taken early would start one more pass",
    "ending_boundary": "active after the unions up to its own layer, and joined to B by the last union "
                       "of the last pass",
    "inactive_even": "active after the unions up to its own layer, and made even by the last union of "
                     "a pass that is not the last",
    "active": "inactive after the unions up to its own layer, and made odd by the last union of the pass",
}


def late_union_kind(finding):
    """Kind of a late union, or None when the node's activity at its own layer already holds."""
    if finding.active_at_row == finding.active_after:
        return None
    if finding.active_after:
        return "active"
    if not finding.last_pass:
        return None if finding.boundary else "inactive_even"
    return "ending_boundary" if finding.boundary else "ending_even"
