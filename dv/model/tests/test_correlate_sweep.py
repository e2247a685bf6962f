"""Five-fault sweep of windows with X, Y and Z faults and correlation on."""

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.check import syndrome_mismatch
from ambmodel.correlate import decode_correlated
from ambmodel.decoder import SPACE, Shape
from ambmodel.geometry import geometry
from ambmodel.windows import pair_window
from test_decoder import five_fault_sets


def pauli_faults(geom, rng, count, layers):
    """The decoder sweep's fault sets with a Pauli on every data fault and a type on every measurement."""
    for faults in five_fault_sets(geom, rng, count, layers):
        mixed = []
        for kind, layer, index in faults:
            if kind == "data":
                mixed.append(("data", layer, index, "XYZ"[rng.integers(3)]))
            else:
                mixed.append(("meas", layer, int(rng.integers(2)), index))
        yield mixed


def run_window_sweep(count, seed, correlated=(1, 1)):
    geom = geometry(11)
    shape = Shape(22, False, False)
    rng = np.random.default_rng(seed)
    failures = []
    for k, faults in enumerate(pauli_faults(geom, rng, count, shape.layers)):
        layers, errors = pair_window(geom, [shape, shape], faults)
        passes = decode_correlated(geom, layers, [shape, shape], correlated)
        for t in (TYPE_X, TYPE_Z):
            corrections = passes[t].second.corrections
            assert syndrome_mismatch(geom, t, layers[t], shape, corrections) == []
            residual = errors[t].copy()
            for kind, _, index in corrections:
                if kind == SPACE:
                    residual[index] ^= 1
            if int(residual @ geom.logical_mask(1 - t)) % 2:
                failures.append((t, faults))
        if (k + 1) % 500 == 0:
            print(f"window sweep: {k + 1} of {count} sets, {len(failures)} logical errors", flush=True)
    return failures


def report(name, failures):
    print(f"{name}: {len(failures)} failing sets")
    for failure in failures[:20]:
        print(f"  {failure}")


def test_five_faults_correlated(request):
    count = 20000 if request.config.getoption("--sweep") else 2000
    failures = run_window_sweep(count, seed=21)
    report(f"d=11 windows, {count} sets of up to five X, Y, Z and measurement faults", failures)
    assert failures == []
