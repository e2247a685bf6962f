"""Five-fault sweep of sliding windows with X, Y and Z faults and correlation on."""

import numpy as np

from ambmodel.generator import generate
from ambmodel.instance import InstanceModel
from test_correlate_sweep import report


def run_instance_sweep(count, seed):
    d = 11
    rounds = 4 * d
    rng = np.random.default_rng(seed)
    failures = []
    for k in range(count):
        basis = k % 2

        # Pack the faults around one point, often across a window boundary
        centre = rng.integers(d, size=2)
        centre_round = int(rng.choice([d - 1, d, 2 * d - 1, 2 * d, int(rng.integers(rounds + 1))]))
        faults = []
        for _ in range(1 + k % 5):
            r = int(np.clip(centre_round + rng.integers(-3, 4), 0, rounds))
            if r == rounds or rng.random() < 0.5:
                row, col = (int(np.clip(c + rng.integers(-2, 3), 0, d - 1)) for c in centre)
                faults.append(("data", r, row * d + col, "XYZ"[rng.integers(3)]))
            else:
                faults.append(("meas", r, int(rng.integers(2)), int(rng.integers(60))))
        exp = generate(d, rounds, seed=k, init_basis=basis, final_basis=basis, faults=faults,
                       random_faults=False)
        model = InstanceModel(d, basis, correlate=True)
        model.feed_frames(exp.frames())
        if model.results().final[1] != exp.logical:
            failures.append((basis, faults))
        if (k + 1) % 100 == 0:
            print(f"instance sweep: {k + 1} of {count} sets, {len(failures)} logical errors", flush=True)
    return failures


def test_five_faults_correlated_sliding_windows(request):
    count = 3000 if request.config.getoption("--sweep") else 200
    failures = run_instance_sweep(count, seed=2025)
    report(f"d=11 sliding windows, {count} sets", failures)
    assert failures == []
