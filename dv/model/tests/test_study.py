"""Logical error rate with a calibrated table against the uniform table."""

import math

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.calib import reset_table, table_from_rates, weighted_layers
from ambmodel.decoder import SPACE, Shape, decode_window
from ambmodel.generator import generate
from ambmodel.geometry import geometry
from ambmodel.instance import InstanceModel
from ambmodel.windows import fault_window
from test_decoder import five_fault_sets

DISTANCE = 5
BASE_RATE = 0.02
HOT_QUBITS = (10, 11, 12, 13)
SCALE = 2.0
RUNS = 3000
Z_95 = 1.959964


def wilson(failures, runs):
    """95% Wilson interval of a binomial rate."""
    rate = failures / runs
    centre = (rate + Z_95 ** 2 / (2 * runs)) / (1 + Z_95 ** 2 / runs)
    half = Z_95 * math.sqrt(rate * (1 - rate) / runs + Z_95 ** 2 / (4 * runs ** 2)) / (1 + Z_95 ** 2 / runs)
    return centre - half, centre + half


def test_calibrated_table_lowers_logical_errors(capsys):
    # Raise four data qubits of the middle row to ten times the base rate
    geom = geometry(DISTANCE)
    p_data = np.full(geom.n_data, BASE_RATE)
    p_data[list(HOT_QUBITS)] = 10 * BASE_RATE
    p_meas = np.full(2 * geom.n_anc, BASE_RATE / 2)
    calibrated = table_from_rates(geom, p_data, p_meas, SCALE)
    uniform = reset_table()

    # Decode every experiment with both tables
    failures = {"uniform": 0, "calibrated": 0}
    only_uniform = only_calibrated = 0
    for seed in range(RUNS):
        exp = generate(DISTANCE, DISTANCE, seed, p_data=p_data, p_meas=p_meas)
        frames = exp.frames()
        wrong = {}
        for name, table in (("uniform", uniform), ("calibrated", calibrated)):
            model = InstanceModel(DISTANCE, 0, tables=table)
            model.feed_frames(frames)
            results = model.results()
            assert results.done
            wrong[name] = results.final[1] != exp.logical
            failures[name] += wrong[name]
        only_uniform += wrong["uniform"] and not wrong["calibrated"]
        only_calibrated += wrong["calibrated"] and not wrong["uniform"]
        if (seed + 1) % 1000 == 0:
            with capsys.disabled():
                print(f"\nstudy: {seed + 1} of {RUNS} runs, failures {failures}", flush=True)

    # Compare the paired rates with a 95% interval
    difference = (only_uniform - only_calibrated) / RUNS
    spread = math.sqrt(only_uniform + only_calibrated - (only_uniform - only_calibrated) ** 2 / RUNS) / RUNS
    low, high = difference - Z_95 * spread, difference + Z_95 * spread
    with capsys.disabled():
        print(f"study: d={DISTANCE}, {DISTANCE} rounds, data rate {BASE_RATE}, measurement rate "
              f"{BASE_RATE / 2}, qubits {list(HOT_QUBITS)} at {10 * BASE_RATE}, scale {SCALE}, {RUNS} runs")
        for name, count in failures.items():
            a, b = wilson(count, RUNS)
            print(f"study: {name:<10} logical error rate {count / RUNS:.4f} (95% interval {a:.4f} to {b:.4f})")
        print(f"study: uniform minus calibrated {difference:.4f} (95% interval {low:.4f} to {high:.4f})")
    assert failures["uniform"] > 0
    assert low > 0.0
    assert wilson(failures["calibrated"], RUNS)[1] < wilson(failures["uniform"], RUNS)[0]


def test_five_faults_at_reset_table(capsys):
    geom = geometry(11)
    layers = 22
    shape = Shape(layers, False, False)
    rng = np.random.default_rng(12)
    table = reset_table()
    count = 0
    for t in (TYPE_X, TYPE_Z):
        logical = geom.logical_mask(1 - t)
        for faults in five_fault_sets(geom, rng, 400, layers):
            window, data = fault_window(geom, t, shape, faults)
            result = decode_window(geom, t, weighted_layers(geom, t, table, window), shape)
            residual = data.copy()
            for kind, _, index in result.corrections:
                if kind == SPACE:
                    residual[index] ^= 1
            assert int(residual @ logical) % 2 == 0, (t, faults)
            count += 1
    with capsys.disabled():
        print(f"\nstudy: {count} sets of up to five faults at d=11 with the reset table, no logical error")
