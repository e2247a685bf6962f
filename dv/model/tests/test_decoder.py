"""Decoder checks against independent rules."""

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.check import syndrome_mismatch
from ambmodel.decoder import (DECODE_CAPPED, DECODE_OK, SPACE, TIME, Layer, Shape,
                              clean_layer, decode_window)
from ambmodel.geometry import Geometry, node_address
from ambmodel.windows import WEIGHTS_CLEAN, WEIGHTS_MIXED, fault_window, random_window

DISTANCES = (3, 5, 7, 9, 11)
WINDOWS = {3: 100, 5: 60, 7: 40, 9: 25, 11: 16}


@pytest.mark.parametrize("d", DISTANCES)
@pytest.mark.parametrize("density", (0.01, 0.10))
@pytest.mark.parametrize("mix", (WEIGHTS_CLEAN, WEIGHTS_MIXED), ids=("clean", "mixed"))
def test_correction_syndrome(d, density, mix):
    geom = Geometry(d)
    rng = np.random.default_rng(1000 * d + int(density * 100) + int(mix[0] * 1000))
    for k in range(WINDOWS[d]):
        t = k % 2
        layers, shape = random_window(geom, rng, density, layers=int(rng.integers(2, 2 * d + 1)), mix=mix)
        result = decode_window(geom, t, layers, shape)
        assert result.status == DECODE_OK
        assert syndrome_mismatch(geom, t, layers, shape, result.corrections) == []
        assert len(result.corrections) == len(set(result.corrections))
    print(f"d={d} density={density}: {WINDOWS[d]} windows, last {result.stats}")


def other_end(geom, t, shape, address, slot):
    """Far node and correction of a tree edge, from the slot table of the specification."""
    layer, a = address >> 6, address & 63
    if slot < 4:
        i, j = geom.plaquette[t][a]
        di, dj = ((-1, -1), (-1, 1), (1, -1), (1, 1))[slot]
        nb = geom.plaquette[t].index((i + di, j + dj))
        qi, qj = ((-1, -1), (-1, 0), (0, -1), (0, 0))[slot]
        return node_address(layer, nb), (SPACE, layer, (i + qi) * geom.d + j + qj)
    if slot == 4:
        return 0x580, (SPACE, layer, min(geom.boundary_qubits[t][a]))
    if slot == 5:
        if layer == 1 and shape.bottom_open:
            return 0x580, (TIME, 0, a)
        return node_address(layer - 1, a), (TIME, layer - 1, a)
    if layer == shape.layers - 1:
        assert shape.top_open
        return 0x580, (TIME, layer, a)
    return node_address(layer + 1, a), (TIME, layer, a)


def peel_leaves(geom, t, layers, shape, tree_edges, rng):
    """Peel the forest leaf by leaf in random order."""
    adjacency = {}
    for address, slot in tree_edges:
        far, correction = other_end(geom, t, shape, address, slot)
        adjacency.setdefault(address, {})[far] = correction
        adjacency.setdefault(far, {})[address] = correction
    defect = {n: (int(layers[n >> 6].events[n & 63]) if n != 0x580 else 0) for n in adjacency}
    corrections = set()
    while True:
        leaves = [n for n, nbs in adjacency.items() if len(nbs) == 1 and n != 0x580]
        if not leaves:
            break
        leaf = leaves[int(rng.integers(len(leaves)))]
        (parent, correction), = adjacency[leaf].items()
        if defect[leaf]:
            corrections.add(correction)
            defect[parent] ^= 1
        del adjacency[parent][leaf]
        del adjacency[leaf]
    return sorted(corrections)


@pytest.mark.parametrize("d", (3, 5, 7, 11))
def test_peeling_order_free(d):
    geom = Geometry(d)
    rng = np.random.default_rng(77 + d)
    for k in range(WINDOWS[d]):
        t = k % 2
        density = (0.01, 0.05, 0.10)[k % 3]
        layers, shape = random_window(geom, rng, density, mix=WEIGHTS_MIXED)
        result = decode_window(geom, t, layers, shape)
        assert len(result.tree_edges) == result.stats["unions"]
        for _ in range(2):
            assert peel_leaves(geom, t, layers, shape, result.tree_edges, rng) == result.corrections


@pytest.mark.parametrize("d", (3, 7, 11))
def test_order_independence(d):
    geom = Geometry(d)
    rng = np.random.default_rng(500 + d)
    differ = 0
    for k in range(WINDOWS[d]):
        t = k % 2
        layers, shape = random_window(geom, rng, (0.02, 0.10)[k % 2], mix=WEIGHTS_MIXED)
        canonical = decode_window(geom, t, layers, shape, record=True)

        def shuffled(batch):
            batch = list(batch)
            rng.shuffle(batch)
            return batch

        other = decode_window(geom, t, layers, shape, report_order=shuffled, record=True)

        # Fused edges and cluster parities per round match
        assert len(canonical.rounds) == len(other.rounds)
        for a, b in zip(canonical.rounds, other.rounds):
            assert a["fused"] == b["fused"]
            assert a["clusters"] == b["clusters"]
        assert canonical.stats["growth_rounds"] == other.stats["growth_rounds"]
        assert syndrome_mismatch(geom, t, layers, shape, other.corrections) == []
        differ += canonical.tree_edges != other.tree_edges
    print(f"d={d}: shuffled forests differ in {differ} of {WINDOWS[d]} windows")


def five_fault_sets(geom, rng, count, layers):
    """Random sets of one to five faults, half of them packed close together."""
    d = geom.d
    for k in range(count):
        size = 1 + k % 5
        packed = k % 2 == 1
        if packed:
            centre_r, centre_c = rng.integers(d, size=2)
            centre_l = int(rng.integers(layers))
        faults = []
        for _ in range(size):
            if packed:
                r = int(np.clip(centre_r + rng.integers(-2, 3), 0, d - 1))
                c = int(np.clip(centre_c + rng.integers(-2, 3), 0, d - 1))
                layer = int(np.clip(centre_l + rng.integers(-2, 3), 0, layers - 1))
            else:
                r, c = (int(x) for x in rng.integers(d, size=2))
                layer = int(rng.integers(layers))
            if rng.random() < 0.5 or layer == layers - 1:
                faults.append(("data", layer, r * d + c))
            else:
                faults.append(("meas", layer, int(rng.integers(geom.n_anc))))
        yield faults


def run_five_faults(count, seed):
    geom = Geometry(11)
    layers = 22
    shape = Shape(layers, False, False)
    rng = np.random.default_rng(seed)
    failures = []
    for t in (TYPE_X, TYPE_Z):
        logical = geom.logical_mask(1 - t)
        for faults in five_fault_sets(geom, rng, count, layers):
            window, data = fault_window(geom, t, shape, faults)
            result = decode_window(geom, t, window, shape)
            assert syndrome_mismatch(geom, t, window, shape, result.corrections) == []
            residual = data.copy()
            for kind, layer, index in result.corrections:
                if kind == SPACE:
                    residual[index] ^= 1
            if int(residual @ logical) % 2:
                failures.append((t, faults))
    return failures


def test_five_faults(request):
    count = 20000 if request.config.getoption("--sweep") else 1000
    failures = run_five_faults(count, seed=11)
    print(f"d=11: {2 * count} fault sets of up to five faults, {len(failures)} logical errors")
    assert failures == []


def test_single_data_error():
    geom = Geometry(3)
    shape = Shape(1)
    events = np.zeros(4, dtype=np.uint8)
    events[[1, 2]] = 1
    result = decode_window(geom, TYPE_Z, [clean_layer(geom, events)], shape)
    assert result.corrections == [(SPACE, 0, 4)]
    assert result.tree_edges == [(1, 2)]
    assert result.stats["growth_rounds"] == 1


def test_single_defect_to_boundary():
    geom = Geometry(3)
    shape = Shape(1)
    events = np.zeros(4, dtype=np.uint8)
    events[1] = 1
    result = decode_window(geom, TYPE_Z, [clean_layer(geom, events)], shape)
    assert result.tree_edges == [(1, 2), (1, 3), (1, 4)]
    assert result.corrections == [(SPACE, 0, 1)]
    assert result.stats["growth_rounds"] == 2

    # A leaked qubit on the SE edge fuses it in the first round
    layer = clean_layer(geom, events)
    layer.space_weight[5] = 1
    result = decode_window(geom, TYPE_Z, [layer], shape)
    assert result.tree_edges == [(1, 3), (1, 2), (1, 4)]
    assert result.corrections == [(SPACE, 0, 1)]


def test_measurement_error():
    geom = Geometry(5)
    shape = Shape(4, False, False)
    layers = [clean_layer(geom) for _ in range(4)]
    layers[1].events[5] = 1
    layers[2].events[5] = 1
    result = decode_window(geom, TYPE_X, layers, shape)
    assert result.corrections == [(TIME, 1, 5)]
    assert result.tree_edges == [(node_address(1, 5), 6)]


def test_open_ends():
    geom = Geometry(5)

    # A defect in layer 1 of an open bottom leaves through time layer 0
    shape = Shape(3, True, False)
    layers = [clean_layer(geom) for _ in range(3)]
    layers[0].time_weight[6] = 0
    layers[1].events[6] = 1
    result = decode_window(geom, TYPE_Z, layers, shape)
    assert result.corrections == [(TIME, 0, 6)]
    assert result.stats["growth_rounds"] == 0

    # The top of an open window reaches B with the top layer's time weight
    shape = Shape(3, False, True)
    layers = [clean_layer(geom) for _ in range(3)]
    layers[2].events[6] = 1
    layers[2].time_weight[6] = 1
    result = decode_window(geom, TYPE_Z, layers, shape)
    assert result.corrections == [(TIME, 2, 6)]


def test_erased_edges_fuse_at_load():
    geom = Geometry(3)
    shape = Shape(2, False, True)
    layers = [clean_layer(geom) for _ in range(2)]
    layers[0].space_weight[4] = 0
    layers[0].time_weight[:] = 0
    result = decode_window(geom, TYPE_X, layers, shape)
    assert result.stats["load_fusions"] == 5
    assert result.stats["growth_rounds"] == 0
    assert result.corrections == []

    # Node order first, then slot order; X1 reports its edge to X2 through SE
    assert result.tree_edges == [(0, 6), (1, 3), (1, 6), (2, 6), (3, 6)]


def test_cluster_cap():
    geom = Geometry(5)
    shape = Shape(10, False, False)
    inner = next(a for a in range(geom.n_anc) if not geom.boundary_qubits[TYPE_X][a])
    layers = [clean_layer(geom) for _ in range(10)]
    layers[5].events[inner] = 1
    result = decode_window(geom, TYPE_X, layers, shape, cluster_cap=3)
    assert result.status == DECODE_CAPPED
    assert result.stats["growth_rounds"] == 2
    result = decode_window(geom, TYPE_X, layers, shape)
    assert result.status == DECODE_OK
    assert syndrome_mismatch(geom, TYPE_X, layers, shape, result.corrections) == []


def test_report_order_across_nodes():
    # Defects (2, a) and (3, b) on diagonal neighbours close a four-edge cycle
    # in growth round 2. Node order applies all of (2, a)'s reports first, so
    # the DOWN edge of (3, b) is the one dropped.
    geom = Geometry(5)
    t = TYPE_Z
    inner = [a for a in range(geom.n_anc) if not geom.boundary_qubits[t][a]]
    a, s = next((a, s) for a in inner for s in range(4)
                if geom.slot_neighbor[t][a][s] in inner)
    b = geom.slot_neighbor[t][a][s]
    q = geom.slot_qubit[t][a][s]
    shape = Shape(6, False, False)
    layers = [clean_layer(geom) for _ in range(6)]
    layers[2].events[a] = 1
    layers[3].events[b] = 1
    result = decode_window(geom, t, layers, shape)
    slots_a = [k for k in range(4) if geom.slot_exists[t][a][k]] + [5, 6]
    slots_b = [k for k in range(4) if geom.slot_exists[t][b][k]] + [6]
    assert result.tree_edges == ([(node_address(2, a), k) for k in slots_a]
                                 + [(node_address(3, b), k) for k in slots_b])
    assert result.corrections == [(SPACE, 3, q), (TIME, 2, a)]
    assert result.stats["growth_rounds"] == 2
    assert result.stats["dropped"] == 1
