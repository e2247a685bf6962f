"""Scan groups and hazard windows."""

import os

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.calib import random_table, reset_table, weighted_layers
from ambmodel.cases import read_cases
from ambmodel.decoder import Shape, UnionFind
from ambmodel.geometry import geometry
from ambmodel.groups import classify, late_union_kind, late_unions, scan_groups, window_passes
from ambmodel.hazards import (band_directed, band_window, far_end_space_directed, far_end_time_directed,
                              far_end_window, hazard_counts)
from ambmodel.windows import WEIGHTS_MIXED, random_window

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "late_union.txt")


def test_groups_split_by_layer_and_lanes():
    n_anc = 12
    front = [2, 3, 5, 7, 9, 11, 12, 20, 40]
    assert scan_groups(front, n_anc, 4) == {2: 0, 3: 0, 5: 0, 7: 0, 9: 1, 11: 1, 12: 2, 20: 2, 40: 3}
    assert scan_groups(front, n_anc, 1) == {n: k for k, n in enumerate(front)}


def random_windows(seed, count):
    rng = np.random.default_rng(seed)
    for k in range(count):
        d = (5, 11)[k % 2]
        geom = geometry(d)
        t = (k // 2) % 2
        layers, shape = random_window(geom, rng, 0.05, shape=Shape(2 * d, k % 3 == 0, k % 4 != 0),
                                      mix=WEIGHTS_MIXED)
        table = reset_table() if k % 3 else random_table(geom, rng, 1, 8)
        yield geom, t, weighted_layers(geom, t, table, layers), shape


def test_fronts_and_reports_follow_the_decoder():
    for geom, t, layers, shape in random_windows(11, 16):
        window = window_passes(geom, t, layers, shape)
        stats = window.result.stats
        assert sum(len(p.front) for p in window.passes) == stats["node_grows"]
        assert len(window.passes) == stats["passes"]
        assert sum(len(p.reports) for p in window.passes) == stats["reports"]
        for growth_pass in window.passes:
            front = set(growth_pass.front)
            assert all(reporter in front for reporter, _, _ in growth_pass.reports)


def replay(window, upto_pass, upto_layer):
    """The model's own union-find after the load, the passes before upto_pass, and the reports of
    upto_pass from nodes up to upto_layer."""
    graph = window.graph
    uf = UnionFind(graph, window.defects, window.cluster_cap)
    for e in sorted(window.result.rounds[0]["fused"]):
        uf.union(graph.edge_u[e], graph.edge_v[e])
    for growth_pass in window.passes[:upto_pass]:
        last = growth_pass.number == upto_pass
        for reporter, _, e in growth_pass.reports:
            if last and window.layer(reporter) > upto_layer:
                break
            uf.union(graph.edge_u[e], graph.edge_v[e])
    return uf


def test_late_unions_against_the_decoder_union_find():
    checked = 0
    for geom, t, layers, shape in random_windows(12, 16):
        window = window_passes(geom, t, layers, shape)
        for late in late_unions(window):
            node = (late.node >> 6) * geom.n_anc + (late.node & 63)
            uf = replay(window, late.pass_number, late.node >> 6)
            assert uf.active(uf.find(node)) == late.active_at_row
            if not late.last_pass:
                assert (node in window.passes[late.pass_number].front) == late.active_after
            checked += 1
    assert checked > 20


@pytest.mark.parametrize("d", (5, 11))
@pytest.mark.parametrize("t", (TYPE_X, TYPE_Z))
def test_directed_windows_show_their_hazard(d, t):
    geom = geometry(d)
    for lanes in (1, 4):
        counts = hazard_counts(geom, t, *band_directed(geom, t, lanes, 7), lanes)
        assert counts["both_ends_space_gap1"] > 0
        counts = hazard_counts(geom, t, *far_end_space_directed(geom, t, lanes), lanes)
        assert counts["far_end_idle_both_fuse"] > 0
        counts = hazard_counts(geom, t, *far_end_time_directed(geom, t), lanes)
        assert counts["far_end_idle_both_fuse"] == 1


def test_targeted_windows_hit_more_often_than_random_ones():
    geom = geometry(11)
    rng = np.random.default_rng(13)
    band = sum(hazard_counts(geom, TYPE_X, *band_window(geom, TYPE_X, rng), 4)["both_ends_space_gap1"] > 0
               for _ in range(20))
    far = 0
    for _ in range(20):
        counts = hazard_counts(geom, TYPE_Z, *far_end_window(geom, TYPE_Z, rng), 1)
        far += counts["far_end_idle_both_fuse"] + counts["far_end_growing_both_fuse"] > 0
    assert band >= 10 and far >= 5


def test_late_union_cases_keep_their_kind():
    cases = read_cases(CASES)
    assert len(cases) == 16
    for case in cases:
        geom = geometry(case["d"])
        layers = weighted_layers(geom, case["t"], case["table"], case["layers"])
        window = window_passes(geom, case["t"], layers, case["shape"], case["cluster_cap"])
        kinds = {late_union_kind(late) for late in late_unions(window)}
        kind = case["name"].removeprefix("late_union_").rsplit("_", 2)[0]
        assert kind in kinds, (case["name"], kinds)


def test_classify_counts_one_far_end():
    geom = geometry(11)
    layers, shape, table = far_end_time_directed(geom, TYPE_X)
    window = window_passes(geom, TYPE_X, weighted_layers(geom, TYPE_X, table, layers), shape)
    assert len(window.passes) == 1
    counts = classify(window, 4)
    assert counts["far_end_idle"] == 1 and counts["far_end_idle_both_fuse"] == 1
    assert counts["merges_max"] == 2 and counts["reports"] == 2
