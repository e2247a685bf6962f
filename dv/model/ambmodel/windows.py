"""Random decoding windows."""

import numpy as np

from .decoder import Layer, Shape

# Weight mixes: probabilities of weights 0, 1, 2
WEIGHTS_CLEAN = (0.0, 0.0, 1.0)
WEIGHTS_MIXED = (0.03, 0.03, 0.94)


def random_weights(rng, size, mix):
    return rng.choice(3, size=size, p=mix).astype(np.uint8)


def random_window(geom, rng, density, layers=None, mix=WEIGHTS_CLEAN, shape=None):
    """Window of independent random events at the given density."""
    if shape is None:
        count = layers or 2 * geom.d
        shape = Shape(count, bool(rng.integers(2)), bool(rng.integers(2)))
    window = []
    for layer in range(shape.layers):
        events = (rng.random(geom.n_anc) < density).astype(np.uint8)
        if layer == 0 and shape.bottom_open:
            events[:] = 0
        window.append(Layer(events, random_weights(rng, geom.n_anc, mix),
                            random_weights(rng, geom.n_data, mix)))
    return window, shape


def fault_window(geom, t, shape, faults, mix=WEIGHTS_CLEAN, rng=None):
    """Window whose events come from explicit faults.

    A fault is ('data', layer, qubit), an error on the qubit just before the
    layer's measurement, or ('meas', layer, ancilla), a wrong measurement in
    that layer. Returns the layers and the data-error vector summed over
    layers.
    """
    events = np.zeros((shape.layers, geom.n_anc), dtype=np.uint8)
    data = np.zeros(geom.n_data, dtype=np.uint8)
    for kind, layer, index in faults:
        if kind == "data":
            for a in geom.stabilizers_of[t][index]:
                events[layer, a] ^= 1
            data[index] ^= 1
        else:
            events[layer, index] ^= 1
            if layer + 1 < shape.layers:
                events[layer + 1, index] ^= 1
    if shape.bottom_open:
        events[0, :] = 0
    window = []
    for layer in range(shape.layers):
        if rng is None:
            time_weight = np.full(geom.n_anc, 2, dtype=np.uint8)
            space_weight = np.full(geom.n_data, 2, dtype=np.uint8)
        else:
            time_weight = random_weights(rng, geom.n_anc, mix)
            space_weight = random_weights(rng, geom.n_data, mix)
        window.append(Layer(events[layer], time_weight, space_weight))
    return window, data


def pair_window(geom, shapes, faults, weights=None):
    """Windows of both types whose events come from explicit faults.

    shapes[t] is the Shape of type t. A fault is ('data', layer, qubit,
    pauli) with pauli X, Y or Z, or ('meas', layer, type, ancilla). weights,
    when given, is a function (t, layer) -> (time weights, space weights).
    Returns the layers of each type and the residual errors seen by each
    graph (Z errors for the X graph, X errors for the Z graph).
    """
    flips = {"X": (0, 1), "Y": (1, 1), "Z": (1, 0)}
    per_type = [[], []]
    for fault in faults:
        if fault[0] == "data":
            _, layer, qubit, pauli = fault
            for t in (0, 1):
                if flips[pauli][t]:
                    per_type[t].append(("data", layer, qubit))
        else:
            _, layer, t, ancilla = fault
            per_type[t].append(("meas", layer, ancilla))
    layers, errors = [None, None], [None, None]
    for t in (0, 1):
        layers[t], errors[t] = fault_window(geom, t, shapes[t], per_type[t])
        if weights is not None:
            for k, layer in enumerate(layers[t]):
                layer.time_weight, layer.space_weight = weights(t, k)
    return layers, errors
