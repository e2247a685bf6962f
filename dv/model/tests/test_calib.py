"""Calibration table, weight rule and expansion checks."""

import math

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.calib import (CODE_ERASED, calibrated_table, CODE_LEAKED, CODE_NORMAL, CalTable, expand_rows,
                            flag_weight, layer_weights, pack_rows, random_table, reset_table,
                            spread_rates, table_from_rates, weight_of_probability,
                            weighted_layers)
from ambmodel.decoder import decode_window
from ambmodel.generator import generate
from ambmodel.geometry import Geometry, geometry
from ambmodel.instance import InstanceModel
from ambmodel.windows import WEIGHTS_MIXED, random_window

DISTANCES = (3, 5, 7, 9, 11)


def test_weight_of_probability():
    cases = [
        (0.01, 1.0, 5),     # ln 99 = 4.60
        (0.01, 2.0, 9),     # 9.19
        (0.1, 2.0, 4),      # 4.39
        (0.001, 2.0, 14),   # 13.81
        (0.001, 3.0, 15),   # 20.7, limited
        (0.5, 2.0, 0),
        (0.7, 2.0, 0),
        (0.0, 1.0, 15),
    ]
    for p, scale, expected in cases:
        assert weight_of_probability(p, scale) == expected, (p, scale)

    # Round half-way values up
    p = 1.0 / (1.0 + math.exp(2.5))
    assert weight_of_probability(p, 1.0) == 3


def test_flag_weight():
    for w in range(16):
        assert flag_weight(CODE_ERASED, w) == 0
        assert flag_weight(CODE_LEAKED, w) == (w + 1) // 2
        assert flag_weight(CODE_NORMAL, w) == w

    # The reset weight gives the codes of version 1.0
    assert [int(flag_weight(code, 2)) for code in (0, 1, 2)] == [0, 1, 2]


def test_table_layout():
    table = reset_table()
    assert table.is_reset()
    words = dict(table.register_words())
    assert len(words) == 16 + 16 + 15
    assert words[0x100] == 0x22222222
    assert words[0x13C] == 0x2
    assert words[0x17C] == 0x2
    assert words[0x1B8] == 0x22222222

    # Place single entries in their nibbles
    table = CalTable(np.zeros(121), np.zeros(121), np.zeros(120))
    table.x_data[9] = 5
    table.z_data[120] = 7
    table.time[119] = 15
    words = dict(table.register_words())
    assert words[0x104] == 5 << 4
    assert words[0x17C] == 7
    assert words[0x1B8] == 15 << 28
    assert sum(1 for value in words.values() if value) == 3
    packed = table.packed()
    assert packed == (5 << 36) | (7 << (4 * 241)) | (15 << (4 * 361)) | (1 << (4 * 362)) | (1 << (4 * 363))

    # Put W_c in TABLE_CORR and at the top of cal_table_t
    table.correlated[:] = (3, 9)
    assert table.correlated_word() == (0x1BC, 0x93)
    assert table.packed() >> (4 * 362) == 0x93


def shared_qubit(geom, t, a, b):
    (q,) = set(geom.support[t][a]) & set(geom.support[t][b])
    return q


@pytest.mark.parametrize("d", DISTANCES)
def test_expand_rows(d):
    geom = Geometry(d)
    rng = np.random.default_rng(d)
    table = random_table(geom, rng, 1, 15)
    for t in (TYPE_X, TYPE_Z):
        rows = expand_rows(geom, t, table)
        data = table.x_data if t == TYPE_X else table.z_data
        for a in range(60):
            if a >= geom.n_anc:
                assert not rows[a].any()
                continue
            i, j = geom.plaquette[t][a]

            # Find the qubit that diagonal neighbours share from the supports alone
            for s, (di, dj) in enumerate(((-1, -1), (-1, 1), (1, -1), (1, 1))):
                if (i + di, j + dj) in geom.plaquette[t]:
                    b = geom.plaquette[t].index((i + di, j + dj))
                    assert rows[a][s] == data[shared_qubit(geom, t, a, b)]
                else:
                    assert rows[a][s] == 0

            # Take the qubits that lie in this stabilizer alone
            alone = sorted(q for q in geom.support[t][a]
                           if sum(q in support for support in geom.support[t]) == 1)
            if alone:
                assert rows[a][4] == data[alone[0]]
                assert rows[a][7] == data[alone[-1]]
            else:
                assert rows[a][4] == 0 and rows[a][7] == 0
            assert rows[a][5] == rows[a][6] == table.time[t * geom.n_anc + a]

    # Pack row a at bit 32a, slot s at 4s and the second weight on top
    rows = np.zeros((60, 8), dtype=np.uint8)
    rows[1, 0] = 3
    rows[59, 7] = 9
    assert pack_rows(rows) == (3 << 32) | (9 << (32 * 59 + 28))
    print(f"d={d}: expanded rows match the supports for both types")


def test_layer_weights():
    geom = geometry(3)
    table = reset_table()
    table.x_data[:9] = np.arange(9) + 5
    table.time[:8] = np.arange(8) + 1
    time_code = np.array([2, 1, 0, 1])
    space_code = np.array([2, 1, 0, 2, 2, 1, 2, 2, 2])
    time_weight, space_weight = layer_weights(geom, TYPE_X, table, time_code, space_code)
    assert time_weight.tolist() == [1, 1, 0, 2]
    assert space_weight.tolist() == [5, 3, 0, 8, 9, 5, 11, 12, 13]

    # Read Z ancillas from entry n_anc up
    time_weight, _ = layer_weights(geom, TYPE_Z, table, time_code, space_code)
    assert time_weight.tolist() == [5, 3, 0, 4]


@pytest.mark.parametrize("d", (3, 7, 11))
def test_reset_table_decodes_as_before(d):
    geom = Geometry(d)
    rng = np.random.default_rng(90 + d)
    table = reset_table()
    for k in range(12):
        t = k % 2
        layers, shape = random_window(geom, rng, (0.01, 0.1)[k % 2], mix=WEIGHTS_MIXED)
        before = decode_window(geom, t, layers, shape)
        after = decode_window(geom, t, weighted_layers(geom, t, table, layers), shape)
        assert after.corrections == before.corrections
        assert after.tree_edges == before.tree_edges


def test_instance_tables():
    d = 5
    geom = geometry(d)
    exp = generate(d, 6 * d, seed=4, density=0.05, leak_rate=0.01, erase_rate=0.01)
    frames = exp.frames()

    def run(tables=None):
        model = InstanceModel(d, 0, tables=tables)
        model.feed_frames(frames)
        return model

    plain = run().results()
    assert len(plain.windows[TYPE_X]) >= 4
    reset = run(reset_table()).results()
    assert reset.windows == plain.windows
    assert reset.carried[TYPE_Z][0].tolist() == plain.carried[TYPE_Z][0].tolist()

    # Compare a per-window list with tables by marker generation
    rng = np.random.default_rng(3)
    other = random_table(geom, rng, 0, 15)
    listed = run([reset_table(), other, reset_table()]).results()
    model = run()
    by_marker = model.recompute([0, 1, 0, 0, 0, 0, 0, 0, 0], {0: reset_table(), 1: other})
    assert by_marker.windows == listed.windows
    assert listed.windows[TYPE_X][0] == plain.windows[TYPE_X][0]
    assert listed.windows != plain.windows
    assert all("passes" in stats[TYPE_X] for stats in listed.window_stats)

    # Look tables up by window index
    function = run(lambda index: other if index == 1 else reset_table()).results()
    assert function.windows == listed.windows
    print(f"d={d}: {len(plain.windows[TYPE_X])} windows, window 1 differs with a random table")


def test_calibrated_table_from_rates():
    geom = geometry(11)
    rng = np.random.default_rng(8)
    p_data, p_meas = spread_rates(geom, 0.003, rng)
    assert p_data.shape == (121,) and p_meas.shape == (120,)
    assert p_data.max() / p_data.min() <= 10.0 and p_data.max() / p_data.min() > 5.0
    table = table_from_rates(geom, p_data, p_meas, 2.0)
    q = int(np.argmax(p_data))
    assert table.x_data[q] == weight_of_probability(2 * p_data[q] / 3, 2.0)
    assert table.x_data[q] == table.z_data[q]
    assert table.time[7] == weight_of_probability(p_meas[7], 2.0)
    assert table.x_data[q] < table.x_data[int(np.argmin(p_data))]

    # Draw the same rates and table in one call
    again, p_again, m_again = calibrated_table(geom, 0.003, np.random.default_rng(8), 2.0)
    assert again == table
    assert np.array_equal(p_again, p_data) and np.array_equal(m_again, p_meas)


@pytest.mark.parametrize("d", (3, 7))
def test_calibrated_runs_stay_consistent(d):
    from test_instance import check_windows

    geom = geometry(d)
    for seed in range(3):
        rng = np.random.default_rng(200 + seed)
        p_data, p_meas = spread_rates(geom, 0.01, rng)
        exp = generate(d, 5 * d, seed=seed, init_basis=seed % 2, final_basis=seed % 2,
                       p_data=p_data, p_meas=p_meas, leak_rate=0.01, erase_rate=0.01)
        tables = [table_from_rates(geom, p_data, p_meas, 2.0), random_table(geom, rng, 0, 15)]
        model = InstanceModel(d, exp.init_basis, tables=lambda index: tables[index % 2])
        model.feed_frames(exp.frames())
        results = model.results()
        assert results.done
        check_windows(exp, results)
