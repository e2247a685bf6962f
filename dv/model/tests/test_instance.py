"""Instance model checks."""

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.check import commit_mismatch
from ambmodel.decoder import TIME
from ambmodel.frames import encode_round
from ambmodel.generator import fixed_type, generate, measured_type
from ambmodel.geometry import geometry
from ambmodel.instance import (FF_EXPIRED, FF_INVALID, FF_LOST, FF_OK, IRQ_HOT,
                               LOST_LINK, LOST_START, InstanceModel)


def run(exp, link_faults=(), regs=None, requests=(), arrival=None):
    model = InstanceModel(exp.d, exp.init_basis, regs=regs)
    frames = exp.frames(link_faults=link_faults)
    for k, frame in enumerate(frames):
        cycle = frame.send_cycle + len(frame.words) if arrival is None else arrival(k, frame)
        model.feed_frame(frame.words, cycle, frame.last)
    for request in requests:
        model.feed_request(*request)
    return model.results()


def check_windows(exp, results):
    """Contiguous commits, carry and syndrome of every committed correction."""
    d = exp.d
    geom = geometry(d)
    rounds = results.committed_rounds()
    assert rounds == list(range(len(rounds)))
    for t in (TYPE_X, TYPE_Z):
        windows = results.windows[t]
        assert [w[:2] for w in windows] == [w[:2] for w in results.windows[0]]
        for k, (first, count, corrections) in enumerate(windows[:-1]):
            carried = np.zeros(geom.n_anc, dtype=np.uint8)
            for kind, rnd, index in corrections:
                assert first <= rnd < first + count
                if kind == TIME and rnd == first + count - 1:
                    carried[index] ^= 1
            assert np.array_equal(results.carried[t][k], carried)
        events = dict(results.events[t])
        first_round = 0 if t == fixed_type(exp.init_basis) else 1
        last_round = rounds[-1]
        if results.done and t != measured_type(exp.final_basis):
            last_round -= 1
        mismatch = commit_mismatch(geom, t, results.corrections(t), events, first_round, last_round)
        assert mismatch == []


@pytest.mark.parametrize("d", (3, 11))
@pytest.mark.parametrize("init_basis", (0, 1))
@pytest.mark.parametrize("final_basis", (0, 1))
def test_clean_run(d, init_basis, final_basis):
    exp = generate(d, 3 * d + 1, seed=d + 10 * init_basis + 20 * final_basis,
                   init_basis=init_basis, final_basis=final_basis)
    results = run(exp)
    print(f"d={d} bases {init_basis}/{final_basis}: final {results.final}, logical {exp.logical}")
    assert results.done
    assert results.final == (final_basis, exp.logical, exp.raw_parity())
    assert results.committed_rounds() == list(range(exp.rounds + 1))
    assert results.counters["FRAMES_OK"] == exp.rounds + 1
    assert results.counters["WINDOWS"] == len(results.windows[0])
    for t in (TYPE_X, TYPE_Z):
        assert all(not corrections for _, _, corrections in results.windows[t])
        assert np.array_equal(np.array([e for _, e in results.events[t]]), exp.detection_events(t))
    check_windows(exp, results)


@pytest.mark.parametrize("d", (3, 11))
@pytest.mark.parametrize("basis", (0, 1))
def test_faulty_runs(d, basis):
    rng = np.random.default_rng(40 + d + basis)
    rounds = 3 * d + 2
    geom = geometry(d)
    count = 12 if d == 11 else 40
    for k in range(count):
        # Up to (d - 1) / 2 faults, placed anywhere
        faults = []
        for _ in range(1 + k % ((d - 1) // 2)):
            r = int(rng.integers(rounds + 1))
            if r == rounds or rng.random() < 0.5:
                faults.append(("data", r, int(rng.integers(geom.n_data)), "XYZ"[rng.integers(3)]))
            else:
                faults.append(("meas", r, int(rng.integers(2)), int(rng.integers(geom.n_anc))))
        exp = generate(d, rounds, seed=k, init_basis=basis, final_basis=basis, faults=faults,
                       random_faults=False)
        results = run(exp)
        assert results.final[1] == exp.logical, faults
        check_windows(exp, results)
        for t in (TYPE_X, TYPE_Z):
            assert np.array_equal(np.array([e for _, e in results.events[t]]), exp.detection_events(t))


@pytest.mark.parametrize("d", (3, 11))
def test_noisy_runs_stay_consistent(d):
    for seed in range(4):
        exp = generate(d, 4 * d, seed=seed, init_basis=seed % 2, final_basis=seed // 2,
                       density=0.05, leak_rate=0.01, erase_rate=0.01)
        results = run(exp)
        assert results.done
        check_windows(exp, results)


def test_window_commit_boundary():
    # A measurement error in the last committed round is carried to window 1
    d = 5
    exp = generate(d, 4 * d, seed=3, faults=[("meas", d - 1, TYPE_Z, 7)], random_faults=False)
    results = run(exp)
    assert results.windows[TYPE_Z][0][2] == {(TIME, d - 1, 7)}
    assert results.carried[TYPE_Z][0][7] == 1
    assert results.windows[TYPE_Z][1][2] == set()
    assert results.final[1] == exp.logical
    check_windows(exp, results)


def test_link_errors_counted():
    d = 5
    exp = generate(d, 40, seed=5)
    cases = [
        ((), {"FRAMES_OK": 41}),
        ((("drop", 7),), {"FRAMES_OK": 40, "GAP_ROUNDS": 1}),
        ((("crc", 7),), {"CRC_ERRORS": 1, "GAP_ROUNDS": 1}),
        ((("truncate", 7),), {"LENGTH_ERRORS": 1, "GAP_ROUNDS": 1}),
        ((("long", 7),), {"LENGTH_ERRORS": 1, "GAP_ROUNDS": 1}),
        ((("no_tlast", 7),), {"LENGTH_ERRORS": 1, "GAP_ROUNDS": 2, "FRAMES_OK": 39}),
        ((("header", 7),), {"HEADER_ERRORS": 1, "GAP_ROUNDS": 1}),
        ((("duplicate", 7),), {"DUPLICATES": 1, "FRAMES_OK": 41}),
        ((("late", 7, 200),), {"LATE_FRAMES": 1, "GAP_ROUNDS": 1, "FRAMES_OK": 40}),
        ((("gap", 7, 3),), {"GAP_ROUNDS": 3, "FRAMES_OK": 38}),
        ((("round", 7, 6),), {"DUPLICATES": 1, "GAP_ROUNDS": 1}),
        ((("drop", 12), ("drop", 30), ("crc", 31)), {"GAP_ROUNDS": 3, "CRC_ERRORS": 1}),
    ]
    for faults, expected in cases:
        results = run(exp, link_faults=faults, regs={"ROUND_TIMEOUT": 1000})
        print(f"{faults}: {results.counters}")
        for name, value in expected.items():
            assert results.counters[name] == value, (faults, name)
        others = {"CRC_ERRORS", "LENGTH_ERRORS", "HEADER_ERRORS", "DUPLICATES", "LATE_FRAMES",
                  "GAP_ROUNDS", "TIMEOUT_ROUNDS"} - set(expected)
        assert all(results.counters[name] == 0 for name in others), faults

        # Lost rounds become erased records, and the noiseless outcome holds
        assert results.done and results.final[1] == exp.logical
        assert results.committed_rounds() == list(range(41))
        check_windows(exp, results)


def test_lost_round_in_buffer_with_fault():
    d = 5
    for r in range(d, 2 * d):
        exp = generate(d, 5 * d, seed=r, faults=[("data", r, 12, "Y"), ("meas", r + 1, TYPE_X, 3)],
                       random_faults=False)
        results = run(exp, link_faults=[("drop", r)])
        erased = [rnd for rnd, status in results.records if status == 1]
        assert erased == [r]
        assert results.final[1] == exp.logical
        check_windows(exp, results)


def test_gap_beyond_link_limit():
    exp = generate(3, 30, seed=1)
    results = run(exp, link_faults=[("gap", 10, 9)],
                  requests=[(20, 0, 0, 5, 3), (2, 0, 1, 6, 2)])
    assert results.lost_causes == {LOST_LINK}
    assert not results.done
    assert results.responses == [(6, 1, FF_OK), (5, 0, FF_LOST)]


def test_round_timeout_and_late_final():
    d = 3
    exp = generate(d, 12, seed=2)

    # Every frame from round 6 on arrives 300 cycles late
    def arrival(k, frame):
        return frame.send_cycle + 6 + (300 if frame.round >= 6 else 0)

    results = run(exp, arrival=arrival)
    assert results.counters["TIMEOUT_ROUNDS"] == 1
    assert results.counters["LATE_FRAMES"] == 1
    assert results.final[1] == exp.logical

    # A FINAL frame after its round timed out is taken at the next round
    def late_final(k, frame):
        return frame.send_cycle + 6 + (300 if frame.round == 12 else 0)

    results = run(exp, arrival=late_final)
    assert results.counters["TIMEOUT_ROUNDS"] == 1
    assert results.counters["LATE_FRAMES"] == 1
    assert results.counters["FRAMES_OK"] == 13
    assert results.committed_rounds() == list(range(14))
    assert results.final[1] == exp.logical

    # Silence after round 5 loses the link after LINK_LIMIT + 1 timeouts
    model = InstanceModel(d, 0)
    for frame in exp.frames()[:6]:
        model.feed_frame(frame.words, frame.send_cycle + 6)
    model.advance(6 * 80 + 240 * 9)
    results = model.results()
    assert results.counters["TIMEOUT_ROUNDS"] == 9
    assert results.lost_causes == {LOST_LINK}


def test_start_timeout():
    exp = generate(3, 6, seed=1)
    results = run(exp, arrival=lambda k, frame: 80000 + frame.send_cycle)
    assert results.lost_causes == {LOST_START}
    assert results.counters["FRAMES_OK"] == 0


def test_feed_forward():
    d = 3
    exp = generate(d, 300, seed=4, faults=[("data", 10, 0, "X"), ("data", 40, 2, "X")],
                   random_faults=False)
    frames = exp.frames()
    model = InstanceModel(d, 0)
    requests = []
    for k, frame in enumerate(frames):
        model.feed_frame(frame.words, frame.send_cycle + 6)
        if k in (5, 15, 45, 120):
            for rnd in (k - 5, k - 1, k + 3):
                tag = len(requests)
                model.feed_request(rnd, 0, tag & 1, tag)
                requests.append((rnd, tag & 1, tag))
    model.feed_request(2, 0, 0, 90)
    model.feed_request(300, 0, 0, 91)
    model.feed_request(299, 1, 1, 92)
    results = model.results()
    answered = {tag: (outcome, status) for tag, outcome, status in results.responses}
    assert [tag for tag, _, _ in results.responses] == list(range(len(requests))) + [90, 91, 92]
    for rnd, raw, tag in requests:
        assert answered[tag] == (raw ^ exp.error_parity(0, rnd), FF_OK), (rnd, tag)
    assert answered[90] == (0, FF_EXPIRED)
    assert answered[91] == (0, FF_INVALID)
    assert answered[92] == (1 ^ exp.error_parity(1, 299), FF_OK)
    assert results.final[1] == exp.logical


def test_request_pending_at_disable():
    exp = generate(3, 20, seed=6)
    model = InstanceModel(3, 0)
    for frame in exp.frames()[:8]:
        model.feed_frame(frame.words, frame.send_cycle + 6)
    model.feed_request(15, 0, 1, 1)
    model.feed_request(1, 0, 1, 2)
    model.disable()
    model.feed_request(1, 0, 1, 3)
    model.enable(5000)
    for frame in exp.frames():
        model.feed_frame(frame.words, 5000 + frame.send_cycle + 6)
    results = model.results()
    assert results.responses == [(1, 0, FF_LOST), (2, 0, FF_LOST), (3, 0, FF_LOST)]
    assert len(results.experiments) == 2
    assert results.final[1] == exp.logical
    assert results.counters["FRAMES_OK"] == 8 + 21


@pytest.mark.parametrize("d", (3, 11))
@pytest.mark.parametrize("final_round", (0, 1, 2))
@pytest.mark.parametrize("init_basis", (0, 1))
@pytest.mark.parametrize("final_basis", (0, 1))
def test_final_at_early_round(d, final_round, init_basis, final_basis):
    # One data error just before the data measurement, seen only by the measured type
    geom = geometry(d)
    qubit = (5 * final_round + 3 * d) % geom.n_data
    exp = generate(d, final_round, seed=60 + d + final_round,
                   init_basis=init_basis, final_basis=final_basis,
                   faults=[("data", final_round, qubit, "X" if final_basis == 0 else "Z")],
                   random_faults=False)
    requests = [(rnd, basis, 1, 4 * rnd + basis) for rnd in range(final_round + 1)
                for basis in (0, 1)]
    results = run(exp, requests=requests)
    assert results.done
    assert results.final[0] == final_basis and results.final[2] == exp.raw_parity()
    if init_basis == final_basis:
        assert results.final[1] == exp.logical
    for t in (TYPE_X, TYPE_Z):
        assert [w[:2] for w in results.windows[t]] == [(0, final_round + 1)]
        assert np.array_equal(np.array([e for _, e in results.events[t]]), exp.detection_events(t))

        # A type without a detector layer decodes an empty graph
        first = 0 if t == fixed_type(init_basis) else 1
        last = final_round if t == measured_type(final_basis) else final_round - 1
        if first > last:
            assert results.corrections(t) == set()
    check_windows(exp, results)

    # Requests for rounds below F are answered at the final commit, F itself is INVALID
    answered = {tag: (outcome, status) for tag, outcome, status in results.responses}
    for rnd, basis, raw, tag in requests:
        if rnd == final_round:
            assert answered[tag] == (0, FF_INVALID)
        else:
            assert answered[tag][1] == FF_OK


def test_disable_after_commit():
    # Frames up to the launch round of window 1, then a disable: both windows stay committed.
    # A measurement error on window 1's last committed round leaves a carried defect.
    d = 5
    exp = generate(d, 40, seed=12, density=0.02, faults=[("meas", 2 * d - 1, TYPE_Z, 3)])
    frames = exp.frames()
    model = InstanceModel(d, 0)
    for frame in frames[:3 * d]:
        model.feed_frame(frame.words, frame.send_cycle + 8)
    model.feed_request(30, 0, 1, 1)
    model.disable()
    model.enable(5000)
    for frame in frames:
        model.feed_frame(frame.words, 5000 + frame.send_cycle + 8)
    results = model.results()
    cut, clean = results.experiments
    assert [w[:2] for w in cut.windows[TYPE_X]] == [(0, d), (d, d)]
    assert any(vector.any() for t in (TYPE_X, TYPE_Z) for vector in cut.carried[t][-1:])
    assert results.responses[0] == (1, 0, FF_LOST)

    # The next experiment starts without the carried defects
    alone = run(exp)
    for t in (TYPE_X, TYPE_Z):
        assert clean.windows[t] == alone.windows[t]
    assert clean.final == alone.final


def test_stuck_ancilla_turns_hot():
    d = 5
    exp = generate(d, 60, seed=8, stuck=[(TYPE_Z, 4)],
                   faults=[("data", 30, 7, "X")], random_faults=False)
    results = run(exp, regs={"HOT_THRESHOLD": 8})
    assert IRQ_HOT in results.irq
    assert results.final[1] == exp.logical
    check_windows(exp, results)


def test_five_faults_sliding_windows(request):
    d = 11
    rounds = 4 * d
    count = 3000 if request.config.getoption("--sweep") else 200
    rng = np.random.default_rng(2024)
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
        results = run(exp)
        if results.final[1] != exp.logical:
            failures.append(faults)
        if (k + 1) % 100 == 0:
            print(f"{k + 1} of {count} fault sets, {len(failures)} logical errors")
    assert failures == []
