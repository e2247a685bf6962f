"""Correlated Y decoding checks."""

import numpy as np
import pytest

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.calib import (CODE_LEAKED, CODE_NORMAL, CalTable, flag_weight, random_table,
                            reset_table, uniform_table, weighted_layers, with_correlated)
from ambmodel.check import syndrome_mismatch
from ambmodel.correlate import (MARK_LIST_SIZE, decode_correlated, marked_layers, target_edge)
from ambmodel.decoder import SPACE, TIME, Shape, decode_window, graph_for
from ambmodel.generator import fixed_type, generate, measured_type
from ambmodel.geometry import Geometry, geometry
from ambmodel.instance import COUNTERS, InstanceModel
from ambmodel.windows import WEIGHTS_MIXED, pair_window, random_window
from test_instance import check_windows

SEEN_BY = {TYPE_X: "Z", TYPE_Z: "X"}


def alone_qubits(geom, t, a):
    """Qubits of ancilla a that no other stabilizer of type t holds, from the supports alone."""
    return sorted(q for q in geom.support[t][a]
                  if sum(q in support for support in geom.support[t]) == 1)


def expected_mark(geom, t, correction, space_weight):
    kind, layer, qubit = correction
    if kind != SPACE:
        return None
    holders = [a for a in range(geom.n_anc) if qubit in geom.support[t][a]]
    if len(holders) == 2:
        return layer, qubit
    bound = alone_qubits(geom, t, holders[0])
    return layer, min(bound, key=lambda q: (int(space_weight[q]), q))


def space_edge_weights(geom, t, shape, layers):
    """Weight of every space-like edge by its correction."""
    graph = graph_for(geom, t, shape)
    weights = graph.weights(layers)
    return {graph.edge_correction[e]: int(weights[e]) for e in range(graph.n_edges)
            if graph.edge_correction[e][0] == SPACE}


def check_marked_weights(geom, t, shape, layers, marks, correlated):
    """Pass-2 edge weights against the mark rule, edge by edge."""
    marked = set(marks)
    before = space_edge_weights(geom, t, shape, layers)
    after = space_edge_weights(geom, t, shape, marked_layers(layers, marks, correlated))
    for (kind, layer, qubit), weight in before.items():
        holders = [a for a in range(geom.n_anc) if qubit in geom.support[t][a]]
        qubits = [qubit] if len(holders) == 2 else alone_qubits(geom, t, holders[0])
        own = [int(layers[layer].space_weight[q]) for q in qubits]
        lowered = [min(w, correlated) if (layer, q) in marked else w for q, w in zip(qubits, own)]
        assert weight == min(own)
        assert after[(kind, layer, qubit)] == min(lowered), (layer, qubits, own, correlated)
    return before, after


def logical_error(geom, t, corrections, errors):
    residual = errors.copy()
    for kind, _, qubit in corrections:
        if kind == SPACE:
            residual[qubit] ^= 1
    return int(residual @ geom.logical_mask(1 - t)) % 2


def flat_weights(geom, time=15, space=2):
    return lambda t, layer: (np.full(geom.n_anc, time, dtype=np.uint8),
                             np.full(geom.n_data, space, dtype=np.uint8))


def interior_qubit(geom):
    """A data qubit with two stabilizers of each type, near the centre."""
    centre = (geom.d // 2) * geom.d + geom.d // 2
    return min((q for q in range(geom.n_data)
                if all(len(geom.stabilizers_of[t][q]) == 2 for t in (TYPE_X, TYPE_Z))),
               key=lambda q: abs(q - centre))


def test_space_slot_mark():
    geom = geometry(5)
    shape = Shape(3)
    rng = np.random.default_rng(31)
    q = interior_qubit(geom)
    for t in (TYPE_X, TYPE_Z):
        other = 1 - t
        for correlated in (0, 1, 3):
            layers, _ = pair_window(geom, [shape, shape], [("data", 1, q, SEEN_BY[t])])

            # Give the target random weights so that W_c can bite or not
            for layer in layers[other]:
                layer.space_weight = rng.integers(1, 16, geom.n_data).astype(np.uint8)
            weights = [correlated, correlated]
            passes = decode_correlated(geom, layers, [shape, shape], weights)
            assert passes[t].first.corrections == [(SPACE, 1, q)]
            assert passes[other].marks == [(1, q)]
            assert target_edge(geom, other, q)[0] == "space"
            before, after = check_marked_weights(geom, other, shape, layers[other], passes[other].marks,
                                                 correlated)
            changed = [c for c in before if before[c] != after[c]]
            assert changed == ([(SPACE, 1, q)] if before[(SPACE, 1, q)] > correlated else [])
            assert passes[other].applied and passes[t].marks == []
    print(f"d=5: qubit {q} marks its space edge in the other graph")


@pytest.mark.parametrize("t", (TYPE_X, TYPE_Z))
def test_boundary_slot_marks(t):
    geom = geometry(5)
    shape = Shape(1)
    other = 1 - t
    single = next(a for a in range(geom.n_anc) if len(geom.boundary_qubits[t][a]) == 1)
    pair = next(a for a in range(geom.n_anc) if len(geom.boundary_qubits[t][a]) == 2)
    low, high = geom.boundary_qubits[t][pair]

    def run(qubit, own, codes=None):
        # Make the ancilla's own boundary the only cheap way out
        weight = np.full(geom.n_data, 15, dtype=np.uint8)
        for q, w in own.items():
            weight[q] = w
        if codes is not None:
            weight = flag_weight(codes, weight)
        layers, _ = pair_window(geom, [shape, shape], [("data", 0, qubit, SEEN_BY[t])],
                                lambda u, k: (np.full(geom.n_anc, 15, dtype=np.uint8),
                                              weight.copy() if u == t else
                                              np.full(geom.n_data, 9, dtype=np.uint8)))
        return decode_correlated(geom, layers, [shape, shape], (1, 1)), layers

    # Mark the only boundary qubit of a corner ancilla
    (corner,) = geom.boundary_qubits[t][single]
    passes, layers = run(corner, {corner: 4})
    assert passes[t].first.corrections == [(SPACE, 0, corner)]
    assert passes[other].marks == [(0, corner)]
    check_marked_weights(geom, other, shape, layers[other], passes[other].marks, 1)

    # Mark the lighter of two boundary qubits, the canonical one on a tie
    cases = [({low: 14, high: 4}, None, high), ({low: 4, high: 14}, None, low),
             ({low: 6, high: 6}, None, low), ({low: 14, high: 5}, {low: CODE_LEAKED}, high),
             ({low: 4, high: 14}, {high: CODE_LEAKED}, low), ({low: 9, high: 10}, {high: CODE_LEAKED}, high)]
    for own, flags, marked in cases:
        codes = None
        if flags is not None:
            codes = np.full(geom.n_data, CODE_NORMAL)
            for q, code in flags.items():
                codes[q] = code
        for error in (low, high):
            passes, layers = run(error, own, codes)
            assert passes[t].first.corrections == [(SPACE, 0, low)], (own, flags)
            assert passes[other].marks == [(0, marked)], (own, flags)
            assert expected_mark(geom, t, (SPACE, 0, low), layers[t][0].space_weight) == (0, marked)
            check_marked_weights(geom, other, shape, layers[other], passes[other].marks, 1)
    print(f"d=5 type {t}: ancilla {single} marks {corner}, ancilla {pair} marks {low} or {high}")


def test_mark_lowers_own_boundary_weight():
    # Use the two boundary qubits of one Z ancilla at d = 5
    geom = geometry(5)
    shape = Shape(1)
    pair = next(a for a in range(geom.n_anc) if len(geom.boundary_qubits[TYPE_Z][a]) == 2)
    first, second = geom.boundary_qubits[TYPE_Z][pair]
    slot = (SPACE, 0, first)
    layers, _ = pair_window(geom, [shape, shape], [])
    for own, correlated, marked, expected in (((9, 9), 1, second, 1), ((3, 9), 4, second, 3),
                                              ((9, 3), 4, first, 3), ((9, 7), 4, first, 4),
                                              ((9, 7), 0, second, 0), ((5, 5), 15, first, 5)):
        weight = np.full(geom.n_data, 2, dtype=np.uint8)
        weight[[first, second]] = own
        layers[TYPE_Z][0].space_weight = weight
        _, after = check_marked_weights(geom, TYPE_Z, shape, layers[TYPE_Z], [(0, marked)], correlated)
        assert after[slot] == expected, (own, correlated, marked)
    print(f"d=5: Z ancilla {pair} slot takes min of qubits {first} and {second} after the mark")


def test_time_like_marks_nothing():
    geom = geometry(5)
    shape = Shape(4)
    for t in (TYPE_X, TYPE_Z):
        layers, _ = pair_window(geom, [shape, shape], [("meas", 1, t, 5)])
        passes = decode_correlated(geom, layers, [shape, shape])
        assert passes[t].first.corrections == [(TIME, 1, 5)]
        other = passes[1 - t]
        assert other.marks == [] and other.dropped == []
        assert not other.applied and not other.overflow
        assert other.second is other.first
    print("d=5: a measurement error marks nothing")


@pytest.mark.parametrize("init_basis", (0, 1))
def test_dropped_mark_at_first_layer(init_basis):
    d = 5
    geom = geometry(d)
    closed = fixed_type(init_basis)
    other = 1 - closed
    q = interior_qubit(geom)
    exp = generate(d, 3 * d, seed=5, init_basis=init_basis, final_basis=init_basis,
                   faults=[("data", 0, q, SEEN_BY[closed])], random_faults=False)
    model = InstanceModel(d, init_basis, correlate=True)
    model.feed_frames(exp.frames())
    results = model.results()
    window = results.correlation[0]
    assert (SPACE, 0, q) in results.windows[closed][0][2]
    assert window[other].dropped == [(0, q)]
    assert window[other].marks == [] and not window[other].applied
    assert results.final[1] == exp.logical
    check_windows(exp, results)
    print(f"init basis {init_basis}: mark on layer 0 of type {other} dropped")


@pytest.mark.parametrize("basis", (0, 1))
def test_dropped_mark_at_final_layer(basis):
    d = 5
    rounds = 3 * d
    geom = geometry(d)
    measured = measured_type(basis)
    other = 1 - measured
    q = interior_qubit(geom)
    exp = generate(d, rounds, seed=6, init_basis=basis, final_basis=basis,
                   faults=[("data", rounds, q, SEEN_BY[measured])], random_faults=False)
    model = InstanceModel(d, basis, correlate=True)
    model.feed_frames(exp.frames())
    results = model.results()
    first, count, corrections = results.windows[measured][-1]
    top = rounds - first
    assert count == top + 1
    assert (SPACE, rounds, q) in corrections
    assert results.correlation[-1][other].dropped == [(top, q)]
    assert results.correlation[-1][other].marks == []
    assert results.correlation[-1][other].first.stats["defects"] == 0
    assert results.final[1] == exp.logical
    check_windows(exp, results)
    print(f"basis {basis}: mark on data-measurement layer {top} dropped for type {other}")


def test_marks_on_one_node():
    geom = geometry(11)
    shape = Shape(1)
    node = 7
    assert geom.support[TYPE_Z][node] == [13, 14, 24, 25]

    # Put Y errors on qubits 24 and 25
    layers, _ = pair_window(geom, [shape, shape], [("data", 0, 24, "Y"), ("data", 0, 25, "Y")])
    passes = decode_correlated(geom, layers, [shape, shape], (1, 1))
    two = passes[TYPE_Z].marks
    assert set(two) in ({(0, 13), (0, 14)}, {(0, 24), (0, 25)})

    # Make three of the node's qubits cheap in the X graph and the fourth dear
    def weights(t, layer):
        space = np.full(geom.n_data, 2, dtype=np.uint8)
        space[[13, 14, 24, 25]] = (1, 1, 1, 15) if t == TYPE_X else (6, 7, 8, 9)
        return np.full(geom.n_anc, 2, dtype=np.uint8), space

    layers, _ = pair_window(geom, [shape, shape], [("data", 0, q, "Z") for q in (13, 14, 24)], weights)
    passes = decode_correlated(geom, layers, [shape, shape], (1, 1))
    three = passes[TYPE_Z].marks
    assert three == [(0, 13), (0, 14), (0, 24)]

    # Land every mark on the node's own slots
    for marks in (two, three):
        for layer, qubit in marks:
            assert node in target_edge(geom, TYPE_Z, qubit)[1:]
        _, after = check_marked_weights(geom, TYPE_Z, shape, layers[TYPE_Z], marks, 1)
        graph = graph_for(geom, TYPE_Z, shape)
        lowered = [s for s, e in graph.node_slots[node] if graph.edge_correction[e] in
                   {(SPACE, 0, q) for _, q in marks}]
        assert len(lowered) == len(marks)
        assert all(after[(SPACE, 0, q)] == 1 for _, q in marks)
    print(f"d=11: Z ancilla 7 takes marks {two} and {three}")


def isolated_qubits(geom):
    """Interior qubits of the X graph whose ancillas touch no other chosen qubit's ancillas."""
    neighbours = [set(b for b in geom.slot_neighbor[TYPE_X][a][:4] if b is not None)
                  for a in range(geom.n_anc)]
    chosen, used = [], set()
    for q in range(geom.n_data):
        holders = geom.stabilizers_of[TYPE_X][q]
        reach = set(holders).union(*(neighbours[a] for a in holders))
        if len(holders) == 2 and not reach & used:
            chosen.append(q)
            used |= set(holders)
    return chosen


def overflow_window(geom, fill):
    """X faults that mark exactly fill + 6 qubits, six of them Y on a column from the top.

    Each Z fault on an isolated qubit corrects alone in the X graph when the
    time-like weights are high, so it marks its own qubit.
    """
    layers = 2 * geom.d
    busy = 10
    chosen = isolated_qubits(geom)
    slots = [(layer, q) for layer in range(layers) if layer != busy for q in chosen]
    assert len(slots) >= fill
    faults = [("data", layer, q, "Z") for layer, q in slots[:fill]]
    column = [r * geom.d + geom.d // 2 for r in range((geom.d + 1) // 2)]
    faults += [("data", busy, q, "Y") for q in column]
    return faults, Shape(layers)


def test_list_overflow():
    geom = geometry(11)
    results = {}
    for fill in (MARK_LIST_SIZE - 7, MARK_LIST_SIZE - 6, MARK_LIST_SIZE - 5):
        faults, shape = overflow_window(geom, fill)
        layers, errors = pair_window(geom, [shape, shape], faults, flat_weights(geom))
        passes = decode_correlated(geom, layers, [shape, shape], (1, 1))
        z = passes[TYPE_Z]
        assert len(passes[TYPE_X].first.corrections) == fill + 6
        assert len(z.marks) == fill + 6
        results[len(z.marks)] = z
        independent = logical_error(geom, TYPE_Z, z.first.corrections, errors[TYPE_Z])
        committed = logical_error(geom, TYPE_Z, z.second.corrections, errors[TYPE_Z])
        assert independent == 1
        if z.overflow:
            assert committed == 1
        else:
            assert committed == 0
        print(f"d=11: {len(z.marks)} marks, overflow {z.overflow}, logical error {committed}")

    # Apply 256 marks but not 257
    assert not results[255].overflow and results[255].applied
    assert not results[256].overflow and results[256].applied
    assert results[257].overflow and not results[257].applied
    assert results[257].second.corrections == results[257].first.corrections
    assert results[257].passes[0] == results[257].passes[1]


def test_overflow_in_instance():
    # Fill the 22 rounds of window 1 with X-graph corrections, 12 a layer at d = 11
    d = 11
    geom = geometry(d)
    faults = [("data", r, q, "Z") for r in range(d, 3 * d) for q in isolated_qubits(geom)]
    assert len(faults) > MARK_LIST_SIZE
    table = CalTable(np.full(121, 2), np.full(121, 2), np.full(120, 15))
    exp = generate(d, 4 * d, seed=2, faults=faults, random_faults=False)
    model = InstanceModel(d, 0, tables=table, correlate=True)
    model.feed_frames(exp.frames())
    results = model.results()
    assert len(results.correlation) == 4
    overflows = [[p.overflow for p in window] for window in results.correlation]
    applied = [[p.applied for p in window] for window in results.correlation]
    marks = [len(window[TYPE_Z].marks) for window in results.correlation]
    assert marks == [len(faults) // 2, len(faults), len(faults) // 2, 0]
    assert overflows == [[False, False], [False, True], [False, False], [False, False]]
    assert applied == [[False, True], [False, False], [False, True], [False, False]]
    assert results.counters["MARK_OVERFLOWS"] == 1
    assert results.final[1] == exp.logical
    check_windows(exp, results)

    # Clear the counter like the others
    model.clear_counters(after_frame=len(exp.frames()))
    assert model.results().counters["MARK_OVERFLOWS"] == 0
    print(f"d=11: marks per window {marks}, window 1 overflows")


@pytest.mark.parametrize("d", (3, 7, 11))
def test_random_windows(d):
    geom = Geometry(d)
    rng = np.random.default_rng(600 + d)
    applied = 0
    for k in range(12 if d < 11 else 6):
        table = random_table(geom, rng, 0, 15) if k % 2 else reset_table()
        correlated = (int(rng.integers(0, 4)), int(rng.integers(0, 4)))
        count = int(rng.integers(2, 2 * d + 1))
        bottom, top = bool(rng.integers(2)), bool(rng.integers(2))
        layers, shapes = [None, None], [Shape(count, bottom, top), Shape(count - 1, not bottom, True)]
        for t in (TYPE_X, TYPE_Z):
            codes, _ = random_window(geom, rng, (0.01, 0.05)[k % 2], shape=shapes[t], mix=WEIGHTS_MIXED)
            layers[t] = weighted_layers(geom, t, table, codes)
        passes = decode_correlated(geom, layers, shapes, correlated)
        for t in (TYPE_X, TYPE_Z):
            other = 1 - t
            p = passes[t]

            # Follow the other type's corrections in their order
            expected = [expected_mark(geom, other, c, layers[other][c[1]].space_weight)
                        for c in passes[other].first.corrections]
            expected = [m for m in expected if m is not None]
            present = range(1 if shapes[t].bottom_open else 0, shapes[t].layers)
            assert p.marks == [m for m in expected if m[0] in present]
            assert p.dropped == [m for m in expected if m[0] not in present]

            # Decode the marked weights again in reverse mark order
            check_marked_weights(geom, t, shapes[t], layers[t], p.marks, correlated[t])
            marked = marked_layers(layers[t], p.marks[::-1], correlated[t])
            again = decode_window(geom, t, marked, shapes[t])
            assert again.corrections == p.second.corrections
            assert again.tree_edges == p.second.tree_edges
            assert syndrome_mismatch(geom, t, layers[t], shapes[t], p.second.corrections) == []
            applied += p.applied
    print(f"d={d}: pass 2 applied marks in {applied} type-windows")


def test_correlated_weight_zero_and_fifteen():
    geom = geometry(7)
    rng = np.random.default_rng(77)
    fused = 0
    for k in range(16):
        table = random_table(geom, rng, 1, 15)
        shape = Shape(6, False, True)
        layers = [None, None]
        for t in (TYPE_X, TYPE_Z):
            codes, _ = random_window(geom, rng, 0.05, shape=shape)
            layers[t] = weighted_layers(geom, t, table, codes)

        # Lower nothing with W_c = 15
        passes = decode_correlated(geom, layers, [shape, shape], (15, 15))
        for p in passes:
            assert p.second.corrections == p.first.corrections
            assert p.second.tree_edges == p.first.tree_edges

        # Fuse every marked edge at load with W_c = 0
        passes = decode_correlated(geom, layers, [shape, shape], (0, 0))
        for t, p in enumerate(passes):
            before, after = check_marked_weights(geom, t, shape, layers[t], p.marks, 0)
            newly = sum(1 for c in before if before[c] > 0 and after[c] == 0)
            assert p.second.stats["load_fusions"] == p.first.stats["load_fusions"] + newly
            assert syndrome_mismatch(geom, t, layers[t], shape, p.second.corrections) == []
            fused += newly
    assert fused > 0
    print(f"d=7: W_c = 0 fused {fused} marked edges at load, W_c = 15 changed nothing")


def test_y_pattern_needs_correlation():
    # Y on qubits 2, 7 and 12, column 2 from the top row at d = 5. The Z graph
    # sees a chain of three X errors from its top boundary, and the two-edge
    # path to the bottom (qubits 16 and 20) is shorter, so it completes a
    # logical X. The X graph sees three Z errors between two defects far from
    # its left and right boundaries and corrects them up to a stabilizer
    # (qubits 1, 6 and 12). Marked at weight 1, the way to the top boundary
    # weighs 3 against 4 to the bottom, and pass 2 takes it.
    geom = geometry(5)
    shape = Shape(1)
    faults = [("data", 0, q, "Y") for q in (2, 7, 12)]
    layers, errors = pair_window(geom, [shape, shape], faults)
    independent = [decode_window(geom, t, layers[t], shape) for t in (TYPE_X, TYPE_Z)]
    assert independent[TYPE_Z].corrections == [(SPACE, 0, 16), (SPACE, 0, 20)]
    assert logical_error(geom, TYPE_Z, independent[TYPE_Z].corrections, errors[TYPE_Z]) == 1
    assert logical_error(geom, TYPE_X, independent[TYPE_X].corrections, errors[TYPE_X]) == 0
    outcome = {}
    for correlated in (0, 1, 2):
        passes = decode_correlated(geom, layers, [shape, shape], (correlated, correlated))
        assert passes[TYPE_X].first.corrections == [(SPACE, 0, 1), (SPACE, 0, 6), (SPACE, 0, 12)]
        assert passes[TYPE_Z].marks == [(0, 1), (0, 6), (0, 12)]
        outcome[correlated] = [logical_error(geom, t, passes[t].second.corrections, errors[t])
                               for t in (TYPE_X, TYPE_Z)]
    assert outcome == {0: [0, 0], 1: [0, 0], 2: [0, 1]}

    # Run it through the instance in both bases, the X basis with row 1. Put
    # the faults in round 4, because near round 0 the open bottom of the type
    # that the initial state leaves free is cheaper than the space path.
    for basis, qubits in ((0, (2, 7, 12)), (1, (5, 6, 7))):
        exp = generate(5, 9, seed=1, init_basis=basis, final_basis=basis,
                       faults=[("data", 4, q, "Y") for q in qubits], random_faults=False)
        right = {}
        for correlate in (False, True):
            model = InstanceModel(5, basis, correlate=correlate)
            model.feed_frames(exp.frames())
            right[correlate] = model.results().final[1] == exp.logical
        assert right == {False: False, True: True}, basis
    print("d=5: three Y errors fail independently and decode with correlation")


def test_correlation_off_equals_today():
    for d, seed in ((3, 1), (5, 2), (7, 3)):
        exp = generate(d, 4 * d, seed=seed, init_basis=seed % 2, final_basis=seed % 2,
                       density=0.05, leak_rate=0.01, erase_rate=0.01)
        frames = exp.frames()
        geom = geometry(d)
        table = random_table(geom, np.random.default_rng(seed), 1, 15)
        runs = {}
        for name, kwargs in (("default", {}),
                             ("off", {"correlate": False, "tables": with_correlated(reset_table(), 0)}),
                             ("on15", {"correlate": True, "tables": with_correlated(reset_table(), 15)}),
                             ("table", {"tables": table}),
                             ("table_off", {"correlate": False, "tables": with_correlated(table, 0)}),
                             ("table_on15", {"correlate": True, "tables": with_correlated(table, 15)})):
            model = InstanceModel(d, exp.init_basis, **kwargs)
            model.feed_frames(frames)
            runs[name] = model.results()
        for plain, same in (("default", "off"), ("table", "table_off")):
            a, b = runs[plain], runs[same]
            assert a.windows == b.windows and a.window_stats == b.window_stats
            assert [c.tolist() for c in a.carried[0]] == [c.tolist() for c in b.carried[0]]
            assert a.counters == b.counters and a.final == b.final and a.responses == b.responses
            assert list(a.counters) == list(COUNTERS)
            assert a.correlation == [] and b.correlation == []
        for plain, same in (("default", "on15"), ("table", "table_on15")):
            assert runs[plain].windows == runs[same].windows
            assert runs[plain].final == runs[same].final
            assert runs[same].counters["MARK_OVERFLOWS"] == 0
        print(f"d={d}: off equals the plain model, W_c = 15 equals off")


def test_depolarizing_faults():
    d = 5
    geom = geometry(d)

    # Leave older seeds alone when the rate is zero
    plain = generate(d, 10, seed=3, density=0.02)
    zero = generate(d, 10, seed=3, density=0.02, p_depol=0.0)
    for t in (TYPE_X, TYPE_Z):
        assert np.array_equal(plain.syndromes[t], zero.syndromes[t])
    assert plain.faults == zero.faults

    # Count each Pauli near a third of the rate
    rounds = 400
    exp = generate(d, rounds, seed=4, p_depol=0.06)
    faults = [f for f in exp.faults if f[4] == "depolarizing"]
    assert len(faults) == len(exp.faults)
    total = (rounds + 1) * geom.n_data
    rate = len(faults) / total
    assert abs(rate - 0.06) < 4 * np.sqrt(0.06 * 0.94 / total)
    for pauli in "XYZ":
        share = sum(1 for f in faults if f[3] == pauli) / len(faults)
        assert abs(share - 1 / 3) < 0.03, (pauli, share)

    # Take one rate per data qubit
    rates = np.zeros(geom.n_data)
    rates[7] = 0.5
    exp = generate(d, 100, seed=5, p_depol=rates)
    assert {f[2] for f in exp.faults} == {7}
    results = InstanceModel(d, 0, correlate=True)
    results.feed_frames(exp.frames())
    check_windows(exp, results.results())
    with pytest.raises(ValueError):
        generate(d, 4, seed=1, p_depol=np.zeros(3))
    print(f"d=5: depolarizing rate {rate:.4f}, {len(faults)} faults")


@pytest.mark.parametrize("d", (3, 7))
def test_noisy_runs_with_correlation(d):
    geom = geometry(d)
    for seed in range(3):
        rng = np.random.default_rng(300 + seed)
        tables = [with_correlated(random_table(geom, rng, 0, 15), seed),
                  with_correlated(uniform_table(2), (0, 2))]
        exp = generate(d, 5 * d, seed=seed, init_basis=seed % 2, final_basis=seed // 2 % 2,
                       p_depol=0.02, p_meas=0.01, leak_rate=0.01, erase_rate=0.01)
        model = InstanceModel(d, exp.init_basis, tables=lambda index: tables[index % 2], correlate=True)
        model.feed_frames(exp.frames())
        results = model.results()
        assert results.done
        assert len(results.correlation) == len(results.windows[TYPE_X])
        check_windows(exp, results)
    print(f"d={d}: noisy runs with correlation commit consistent windows")
