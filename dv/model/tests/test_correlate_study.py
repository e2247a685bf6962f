"""Logical error rate with correlation off and on, short run."""

import math

from ambmodel.study import OFF, format_study, mcnemar_one_sided, run_study, wilson

DISTANCE = 7
RATE = 0.03
MEAS_RATE = 0.015
FIRST_SEED = 100000
RUNS = 1600
SIGNIFICANCE = 0.01


def test_statistics():
    assert math.isclose(mcnemar_one_sided(5, 0), 1 / 32)
    assert math.isclose(mcnemar_one_sided(3, 1), 5 / 16)
    assert mcnemar_one_sided(0, 0) == 1.0
    low, high = wilson(0, 10)
    assert low < 1e-12 and math.isclose(high, 0.27753, abs_tol=1e-5)
    low, high = wilson(50, 100)
    assert math.isclose(low, 0.40383, abs_tol=1e-5) and math.isclose(high, 0.59617, abs_tol=1e-5)


def test_correlation_lowers_logical_errors(capsys):
    def report(text):
        with capsys.disabled():
            print(text, flush=True)

    result = run_study(DISTANCE, RUNS, RATE, MEAS_RATE, weights=(1,), seed=FIRST_SEED, report=report,
                       report_every=400)
    with capsys.disabled():
        print(format_study(result))

    # Ask for fewer failures with W_c at its reset value, by the paired test
    difference, low, high, p_value = result.lower(1)
    assert result.failures(OFF) > 0
    assert result.failures(1) < result.failures(OFF)
    assert p_value < SIGNIFICANCE
    assert low > 0.0


def test_weight_two_changes_nothing_at_reset_table(capsys):
    # Every edge of the reset table weighs 2 or less, so W_c = 2 lowers none
    result = run_study(DISTANCE, 200, RATE, MEAS_RATE, weights=(2,), seed=FIRST_SEED)
    assert result.wrong[2] == result.wrong[OFF]
    with capsys.disabled():
        print(f"\nW_c=2: {result.failures(2)} failures in {result.runs} runs, the same runs as off")
