"""Hazard windows for the growth engine."""

from collections import Counter

import numpy as np

from .calib import random_table, reset_table, uniform_table, weighted_layers
from .decoder import DEFAULT_CLUSTER_CAP, Layer, Shape
from .geometry import SLOT_BOUND, geometry
from .groups import classify, late_unions, window_passes
from .windows import WEIGHTS_MIXED, random_window

CODE_ERASED = 0
CODE_LEAKED = 1
CODE_NORMAL = 2
SEARCH_TRIES = 400


def clean_codes(geom, shape, events):
    """Layers of normal flag codes with the given events."""
    return [Layer(np.array(events[k], dtype=np.uint8), np.full(geom.n_anc, CODE_NORMAL, dtype=np.uint8),
                  np.full(geom.n_data, CODE_NORMAL, dtype=np.uint8)) for k in range(shape.layers)]


def space_neighbours(geom, t, a):
    return [(s, geom.slot_neighbor[t][a][s]) for s in range(SLOT_BOUND) if geom.slot_exists[t][a][s]]


def set_edge_weight(geom, t, table, a, b, weight):
    """Set the table weight of the edge between ancillas a and b, time-like when a is b."""
    if a == b:
        table.time[t * geom.n_anc + a] = weight
        return
    for s, far in space_neighbours(geom, t, a):
        if far == b:
            table.data(t)[geom.slot_qubit[t][a][s]] = weight
            return
    raise ValueError(f"ancillas {a} and {b} are not neighbours")


def hazard_counts(geom, t, layers, shape, table, lanes, cluster_cap=DEFAULT_CLUSTER_CAP):
    window = window_passes(geom, t, weighted_layers(geom, t, table, layers), shape, cluster_cap)
    return classify(window, lanes)


# Neighbours across group borders


def band_rows(geom, t, first_row, count):
    """Ancillas of consecutive plaquette rows from first_row, enough to hold count of them."""
    rows = sorted({i for i, _ in geom.plaquette[t]})
    chosen = []
    for row in rows[rows.index(first_row):]:
        chosen.extend(a for a in range(geom.n_anc) if geom.plaquette[t][a][0] == row)
        if len(chosen) >= count and row != first_row:
            break
    return chosen


def band_window(geom, t, rng):
    """One layer with 5 to 12 defects on neighbouring ancillas of adjacent rows.

    The edges among them are light (1 to 9) and every other edge is 8 to 15,
    so the shared edges fuse while both ends still grow. Leaked and erased
    flags on the band's qubits shift single edges to other passes.
    """
    d = geom.d
    shape = Shape(2 * d, rng.random() < 0.3, rng.random() < 0.7)
    rows = sorted({i for i, _ in geom.plaquette[t]})
    count = int(rng.integers(5, 13))
    band = band_rows(geom, t, int(rng.choice(rows[:-1])), count)
    count = min(count, len(band))

    # Grow a connected set of defects inside the band
    chosen = [int(rng.choice(band))]
    while len(chosen) < count:
        reach = [far for a in chosen for _, far in space_neighbours(geom, t, a)
                 if far in band and far not in chosen]
        if not reach:
            reach = [a for a in band if a not in chosen]
        chosen.append(int(rng.choice(reach)))

    layer = int(rng.integers(1 if shape.bottom_open else 0, shape.layers))
    events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
    events[layer, chosen] = 1
    if rng.random() < 0.5:
        events ^= (rng.random(events.shape) < 0.005).astype(np.uint8)
        if shape.bottom_open:
            events[0] = 0
    layers = clean_codes(geom, shape, events)

    table = random_table(geom, rng, 8, 15)
    for a in chosen:
        for _, far in space_neighbours(geom, t, a):
            if far in chosen and far > a:
                set_edge_weight(geom, t, table, a, far, int(rng.integers(1, 10)))
    for a in band:
        for s in range(SLOT_BOUND):
            if geom.slot_exists[t][a][s] and rng.random() < 0.15:
                code = CODE_ERASED if rng.random() < 0.2 else CODE_LEAKED
                layers[layer].space_weight[geom.slot_qubit[t][a][s]] = code
    return layers, shape, table


def band_directed(geom, t, lanes, seed):
    """Every ancilla of two middle rows (three at small distances) as defects in the middle layer.

    Edges inside the band weigh 2 to 8 and every other edge 15. The weights
    are drawn again until an edge between neighbours in consecutive groups
    of the given lane count fuses in a pass where both of its ends grow.
    """
    d = geom.d
    shape = Shape(2 * d, False, True)
    rows = sorted({i for i, _ in geom.plaquette[t]})
    band = band_rows(geom, t, rows[len(rows) // 2 - 1], 5)[:12]
    events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
    events[d, band] = 1
    layers = clean_codes(geom, shape, events)
    rng = np.random.default_rng(seed)
    for _ in range(SEARCH_TRIES):
        table = uniform_table(15)
        for a in band:
            for _, far in space_neighbours(geom, t, a):
                if far in band and far > a:
                    set_edge_weight(geom, t, table, a, far, int(rng.integers(2, 9)))
        counts = hazard_counts(geom, t, layers, shape, table, lanes)
        if counts["both_ends_space_gap1"]:
            return layers, shape, table
    raise RuntimeError(f"no band weights for {lanes} lanes at d = {d}")


# One node the far end of two groups


def far_end_window(geom, t, rng):
    """An idle or growing node x with defects on two of its neighbours, space or time.

    Filler defects at lower addresses of the neighbours' layers move the
    group borders. x's two edges weigh 2 to 7, and the neighbours' other
    edges are heavier, so both reach x in the same pass or close to it.
    """
    d = geom.d
    shape = Shape(2 * d, False, True)
    layer = int(rng.integers(1, shape.layers - 1))
    a = int(rng.integers(geom.n_anc))
    ends = [(layer, far) for _, far in space_neighbours(geom, t, a)] + [(layer - 1, a), (layer + 1, a)]
    picks = rng.choice(len(ends), 2, replace=False)
    near = [ends[int(k)] for k in picks]

    events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
    for node in near:
        events[node] = 1
    events[layer, a] = int(rng.random() < 0.25)
    for _ in range(int(rng.integers(0, 8))):
        node_layer, node_a = near[int(rng.integers(2))]
        if node_a > 0:
            filler = int(rng.integers(node_a))
            if (node_layer, filler) != (layer, a):
                events[node_layer, filler] = 1
    layers = clean_codes(geom, shape, events)

    table = random_table(geom, rng, 8, 15)
    for _, node_a in near:
        set_edge_weight(geom, t, table, a, node_a, int(rng.integers(2, 8)))
    if rng.random() < 0.2:
        node_layer, node_a = near[int(rng.integers(2))]
        if node_layer == layer:
            slot = next(s for s, far in space_neighbours(geom, t, a) if far == node_a)
            layers[layer].space_weight[geom.slot_qubit[t][a][slot]] = CODE_LEAKED
        else:
            layers[min(layer, node_layer)].time_weight[a] = CODE_LEAKED
    return layers, shape, table


def far_end_time_directed(geom, t):
    """Defects at (l-1, a) and (l+1, a), alone in their layers, reach the idle node (l, a).

    The ancilla's time-like weight is 6, and leakage flags bring its two
    edges at (l, a) down to 3, so both fuse in the first pass, reported from
    the last group of layer l-1 and the first of layer l+1. Every space edge
    weighs 15.
    """
    d = geom.d
    shape = Shape(2 * d, False, True)
    a = geom.n_anc // 2
    events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
    events[d - 1, a] = events[d + 1, a] = 1
    layers = clean_codes(geom, shape, events)
    layers[d - 1].time_weight[a] = layers[d].time_weight[a] = CODE_LEAKED
    table = uniform_table(15)
    set_edge_weight(geom, t, table, a, a, 6)
    return layers, shape, table


def far_end_space_directed(geom, t, lanes):
    """Defects on the NW and SE neighbours of an idle node, the NW one last in its group.

    Filler defects at lower addresses of the layer, each with only edges of
    weight 15, put lanes - 1 growing nodes ahead of the NW neighbour. The
    node's two edges weigh 2 and fuse in the first pass.
    """
    d = geom.d
    shape = Shape(2 * d, False, True)
    table = uniform_table(15)
    for a in range(geom.n_anc):
        slots = dict((s, far) for s, far in space_neighbours(geom, t, a))
        if 0 not in slots or 3 not in slots or slots[0] < lanes - 1:
            continue
        nw, se = slots[0], slots[3]
        avoid = {a, nw, se} | {far for _, far in space_neighbours(geom, t, a)}
        filler = [b for b in range(nw) if b not in avoid][:lanes - 1]
        if len(filler) < lanes - 1:
            continue
        events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
        events[d, [nw, se] + filler] = 1
        set_edge_weight(geom, t, table, a, nw, 2)
        set_edge_weight(geom, t, table, a, se, 2)
        return clean_codes(geom, shape, events), shape, table
    raise RuntimeError(f"no node with both diagonal neighbours and room for filler at d = {d}")


# Dense windows for the root table


def dense_window(geom, t, rng):
    """Independent events at 8 to 20%, light or narrow weights and a few flags, so that unions
    chain and every group reports several fused edges."""
    d = geom.d
    shape = Shape(2 * d, rng.random() < 0.3, rng.random() < 0.7)
    density = float(rng.uniform(0.08, 0.20))
    layers, shape = random_window(geom, rng, density, shape=shape, mix=WEIGHTS_MIXED)
    choice = int(rng.integers(4))
    if choice == 0:
        table = reset_table()
    elif choice == 1:
        table = uniform_table(1)
    else:
        table = random_table(geom, rng, 1, 3 if choice == 2 else 6)
    return layers, shape, table


# Windows around a flush


def flush_pair(geom, t, rng, follow):
    """A window to be abandoned in a growth scan and the window decoded after it.

    The abandoned window has 5 to 12% events and a table of 1 to 8, and
    needs at least two passes. The next window is the same one again
    ("same"), its events one layer up so that growth runs through the nodes
    that the abandoned scan had in flight ("shifted"), or a new window with
    the same table ("fresh").
    """
    d = geom.d
    for _ in range(SEARCH_TRIES):
        shape = Shape(2 * d, rng.random() < 0.3, True)
        layers, shape = random_window(geom, rng, float(rng.uniform(0.05, 0.12)), shape=shape,
                                      mix=WEIGHTS_MIXED)
        table = random_table(geom, rng, 1, 8)
        window = window_passes(geom, t, weighted_layers(geom, t, table, layers), shape)
        if len(window.passes) >= 2:
            break
    else:
        raise RuntimeError(f"no window of two passes at d = {d}")

    if follow == "same":
        after = [Layer(layer.events.copy(), layer.time_weight.copy(), layer.space_weight.copy())
                 for layer in layers]
    elif follow == "shifted":
        after = []
        for k, layer in enumerate(layers):
            events = layers[k - 1].events.copy() if k > 0 else np.zeros_like(layer.events)
            after.append(Layer(events, layer.time_weight.copy(), layer.space_weight.copy()))
    else:
        after, _ = random_window(geom, rng, 0.05, shape=shape, mix=WEIGHTS_MIXED)
    return (layers, shape, table), (after, shape, table)


# Sets of windows for the testbenches

SETS = ("neighbours", "far_end", "dense", "flush", "late_union")
LANE_COUNTS = (1, 4)
FOLLOW_KINDS = ("same", "shifted", "fresh")
TARGETS = {
    "neighbours": ("both_ends_space_gap1", 2),
    "far_end": ("far_end_both_fuse", 2),
    "dense": ("merges_max", 4),
}


def add_counts(total, counts):
    for key, value in counts.items():
        total[key] = max(total[key], value) if key.endswith("_max") else total[key] + value
    total["far_end_both_fuse"] = total["far_end_idle_both_fuse"] + total["far_end_growing_both_fuse"]


def hit(counts, name):
    key, _ = TARGETS[name]
    if key == "far_end_both_fuse":
        return counts["far_end_idle_both_fuse"] + counts["far_end_growing_both_fuse"] > 0
    return counts[key] > 0


def hazard_set(name, t, distances, count, rng, cases=()):
    """Windows of one hazard set and the hazard counts of the model's passes.

    Returns a list of (d, layers, shape, table, cluster_cap, kind) and a dict
    of Counters by (d, lanes). Targeted random windows are kept only when
    they show the set's hazard at one lane count or more.
    """
    windows = []
    totals = {(d, lanes): Counter() for d in distances for lanes in LANE_COUNTS}

    def keep(d, layers, shape, table, kind, cluster_cap=DEFAULT_CLUSTER_CAP, require=False):
        geom = geometry(d)
        window = window_passes(geom, t, weighted_layers(geom, t, table, layers), shape, cluster_cap)
        counts = {lanes: classify(window, lanes) for lanes in LANE_COUNTS}
        if require and not any(hit(counts[lanes], name) for lanes in LANE_COUNTS):
            return False
        for lanes in LANE_COUNTS:
            add_counts(totals[(d, lanes)], counts[lanes])
        windows.append((d, layers, shape, table, cluster_cap, kind))
        return True

    for d in distances:
        geom = geometry(d)
        if name == "neighbours":
            for lanes in LANE_COUNTS:
                keep(d, *band_directed(geom, t, lanes, int(rng.integers(1 << 30))), f"band_directed_{lanes}")
            drawn = 0
            for _ in range(SEARCH_TRIES):
                if drawn == count:
                    break
                drawn += keep(d, *band_window(geom, t, rng), "band", require=True)
        elif name == "far_end":
            keep(d, *far_end_time_directed(geom, t), "far_end_time_directed")
            for lanes in LANE_COUNTS:
                keep(d, *far_end_space_directed(geom, t, lanes), f"far_end_space_directed_{lanes}")
            drawn = 0
            for _ in range(SEARCH_TRIES):
                if drawn == count:
                    break
                drawn += keep(d, *far_end_window(geom, t, rng), "far_end", require=True)
        elif name == "dense":
            for _ in range(count):
                keep(d, *dense_window(geom, t, rng), "dense")
        elif name == "flush":
            for k in range(count):
                follow = FOLLOW_KINDS[k % len(FOLLOW_KINDS)]
                abandoned, after = flush_pair(geom, t, rng, follow)
                keep(d, *abandoned, "flush")
                keep(d, *after, f"after_flush_{follow}")
        elif name == "late_union":
            for case in cases:
                if case["d"] != d or case["t"] != t:
                    continue
                weighted = weighted_layers(geom, t, case["table"], case["layers"])
                window = window_passes(geom, t, weighted, case["shape"], case["cluster_cap"])
                if not any(late.active_at_row != late.active_after for late in late_unions(window)):
                    raise RuntimeError(f"case {case['name']} no longer has a late union")
                keep(d, case["layers"], case["shape"], case["table"], case["name"], case["cluster_cap"])
        else:
            raise ValueError(f"unknown hazard set {name}")
    return windows, totals


def check_targets(name, totals):
    """Lines of the hazard counts, and the (d, lanes) pairs that miss the set's target."""
    lines = []
    missed = []
    keys = ("both_ends_space_gap1", "both_ends_space_gap2", "both_ends_time_gap1", "far_end_idle_both_fuse",
            "far_end_growing_both_fuse", "reports_group_max", "merges_max", "reports")
    for (d, lanes), counts in sorted(totals.items()):
        lines.append(f"d {d}, {lanes} lanes: " + ", ".join(f"{key} {counts[key]}" for key in keys))
        if name in TARGETS:
            key, least = TARGETS[name]
            if counts[key] < least:
                missed.append((d, lanes, key, counts[key], least))
    return lines, missed
