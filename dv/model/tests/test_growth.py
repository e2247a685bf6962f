"""Growth in passes against growth in unit rounds."""

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.calib import random_table, reset_table, weighted_layers
from ambmodel.check import syndrome_mismatch
from ambmodel.decoder import (GROWTH_PASSES, GROWTH_UNIT, SPACE, Layer, Shape, clean_layer,
                              decode_window)
from ambmodel.geometry import SLOT_BOUND, Geometry, node_address
from ambmodel.windows import WEIGHTS_CLEAN, WEIGHTS_MIXED, random_window

WINDOWS = {3: 120, 5: 60, 7: 30, 9: 16, 11: 10}


def reports(result):
    """Nonempty report batches with the unit round that reports them."""
    return [(entry["round"], entry["reports"]) for entry in result.rounds if entry["reports"]]


def decode_both(geom, t, layers, shape, cap=1408):
    unit = decode_window(geom, t, layers, shape, cap, record=True, growth=GROWTH_UNIT)
    passes = decode_window(geom, t, layers, shape, cap, record=True, growth=GROWTH_PASSES)
    assert passes.corrections == unit.corrections
    assert passes.tree_edges == unit.tree_edges
    assert reports(passes) == reports(unit)
    assert passes.status == unit.status
    assert passes.stats["growth_rounds"] == unit.stats["growth_rounds"]
    assert unit.stats["passes"] == unit.stats["growth_rounds"]
    assert passes.stats["passes"] <= unit.stats["growth_rounds"]
    return unit, passes


@pytest.mark.parametrize("d", (3, 5, 7, 9, 11))
@pytest.mark.parametrize("density", (0.01, 0.05, 0.10))
def test_passes_match_unit_rounds(d, density):
    geom = Geometry(d)
    rng = np.random.default_rng(7000 + 100 * d + int(density * 100))
    unit_rounds = passes = 0
    for k in range(WINDOWS[d]):
        t = k % 2
        mix = WEIGHTS_MIXED if k % 3 else WEIGHTS_CLEAN
        layers, shape = random_window(geom, rng, density, layers=int(rng.integers(1, 2 * d + 1)),
                                      mix=mix)
        if shape.bottom_open and shape.layers < 2:
            shape = Shape(2, True, shape.top_open)
            layers, shape = random_window(geom, rng, density, shape=shape, mix=mix)

        # Draw full tables, narrow ones for ties and high ones for long steps
        low, high = ((0, 15), (1, 3), (8, 15), (14, 15))[k % 4]
        table = random_table(geom, rng, low, high)
        weighted = weighted_layers(geom, t, table, layers)
        cap = 1408 if k % 7 else int(rng.integers(2, 30))
        unit, result = decode_both(geom, t, weighted, shape, cap)
        if result.status == 0:
            assert syndrome_mismatch(geom, t, weighted, shape, result.corrections) == []
        unit_rounds += unit.stats["growth_rounds"]
        passes += result.stats["passes"]
    print(f"d={d} density={density}: {WINDOWS[d]} windows, {unit_rounds} unit rounds in {passes} passes")


def test_reset_table_passes_match():
    geom = Geometry(11)
    rng = np.random.default_rng(31)
    for k in range(20):
        layers, shape = random_window(geom, rng, (0.01, 0.1)[k % 2], mix=WEIGHTS_MIXED)
        decode_both(geom, k % 2, weighted_layers(geom, k % 2, reset_table(), layers), shape)


def one_sided_triple(geom, t):
    """Boundary ancilla u, neighbour v and boundary ancilla x, a neighbour of v other than u."""
    for u in range(geom.n_anc):
        if not geom.boundary_qubits[t][u]:
            continue
        for su in range(4):
            v = geom.slot_neighbor[t][u][su]
            if v is None:
                continue
            for sv in range(4):
                x = geom.slot_neighbor[t][v][sv]
                if x is not None and x != u and geom.boundary_qubits[t][x]:
                    return (u, v, x, geom.slot_qubit[t][u][su], geom.slot_qubit[t][v][sv])
    raise AssertionError("no triple")


def test_one_sided_edges():
    # u-v 6, v-x 8, u-B 6, x-B 7 and every other slot 12 in one layer
    geom = Geometry(5)
    t = TYPE_Z
    u, v, x, q_uv, q_vx = one_sided_triple(geom, t)
    layer = clean_layer(geom)
    layer.space_weight[:] = 12
    layer.space_weight[q_uv] = 6
    layer.space_weight[q_vx] = 8
    layer.space_weight[geom.boundary_qubits[t][u]] = 6
    layer.space_weight[geom.boundary_qubits[t][x]] = 7
    layer.events[[u, v, x]] = 1
    unit, result = decode_both(geom, t, [layer], Shape(1))
    assert result.corrections == sorted([(SPACE, 0, q_uv), (SPACE, 0, geom.slot_qubit[t][x][SLOT_BOUND])])
    assert [r for r, _ in reports(unit)] == [3, 5, 7]
    assert result.stats["passes"] == 4
    assert result.stats["growth_rounds"] == 7


def test_isolated_defect_at_fifteen():
    geom = Geometry(11)
    t = TYPE_X
    inner = next(a for a in range(geom.n_anc) if not geom.boundary_qubits[t][a])
    layers = []
    for _ in range(6):
        layer = clean_layer(geom)
        layer.space_weight[:] = 15
        layer.time_weight[:] = 15
        layers.append(layer)
    layers[3].events[inner] = 1
    unit, result = decode_both(geom, t, layers, Shape(6, False, False))
    print(f"isolated defect at 15: {unit.stats['growth_rounds']} unit rounds, "
          f"{result.stats['passes']} passes")
    assert result.stats["passes"] < unit.stats["growth_rounds"] // 4
