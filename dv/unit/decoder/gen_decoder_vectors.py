#!/usr/bin/env python3
"""Decoder windows and the reference model's corrections for the amb_decoder testbench."""

import argparse

import numpy as np

from ambmodel.decoder import DECODE_OK, Layer, Shape, decode_window
from ambmodel.geometry import geometry
from ambmodel.windows import WEIGHTS_CLEAN, WEIGHTS_MIXED, fault_window, random_window

DISTANCES = (3, 5, 7, 9, 11)
MAX_ANC = 60
MAX_DATA = 121
WEIGHT_NORMAL = 2
DEFAULT_CAP = 1408
WEIGHTS_ERASED = (0.15, 0.10, 0.75)

# Window kinds of the functional set, in the order they are drawn at each distance
FUNCTIONAL_KINDS = (
    "empty",
    "random_1",
    "random_10",
    "mixed_1",
    "mixed_10",
    "erased",
    "boundary",
    "commit",
    "short",
    "capped",
)


def pack(values, width, count, pad):
    word = 0
    for k in range(count):
        value = int(values[k]) if k < len(values) else pad
        word |= (value & ((1 << width) - 1)) << (width * k)
    return word


def random_shape(rng, d, layers=None):
    count = layers if layers is not None else 2 * d
    bottom_open = bool(rng.integers(2)) and count >= 2
    return Shape(count, bottom_open, bool(rng.integers(2)))


def boundary_window(geom, t, rng):
    """Faults on boundary qubits, so that clusters end on B."""
    d = geom.d
    shape = random_shape(rng, d)
    bound = sorted({q for a in range(geom.n_anc) for q in geom.boundary_qubits[t][a]})
    faults = []
    for _ in range(int(rng.integers(1, 4))):
        layer = int(rng.integers(1 if shape.bottom_open else 0, shape.layers))
        faults.append(("data", layer, int(rng.choice(bound))))
    if rng.random() < 0.5:
        a = int(rng.integers(geom.n_anc))
        faults.append(("meas", shape.layers - 1, a))
    layers, _ = fault_window(geom, t, shape, faults, mix=WEIGHTS_CLEAN, rng=rng)
    return layers, shape


def commit_window(geom, t, rng):
    """Faults on both sides of the commit boundary between layers d-1 and d."""
    d = geom.d
    shape = Shape(2 * d, bool(rng.integers(2)), True)
    faults = []
    for _ in range(int(rng.integers(1, 5))):
        layer = d - 1 + int(rng.integers(2))
        if rng.random() < 0.5:
            faults.append(("meas", layer, int(rng.integers(geom.n_anc))))
        else:
            faults.append(("data", layer, int(rng.integers(geom.n_data))))
    mix = WEIGHTS_MIXED if rng.random() < 0.5 else WEIGHTS_CLEAN
    layers, _ = fault_window(geom, t, shape, faults, mix=mix, rng=rng)
    return layers, shape


def functional_window(geom, t, rng, kind):
    d = geom.d
    cap = DEFAULT_CAP
    if kind == "empty":
        layers, shape = random_window(geom, rng, 0.0, shape=random_shape(rng, d))
    elif kind in ("random_1", "random_10", "mixed_1", "mixed_10"):
        density = 0.01 if kind.endswith("_1") else 0.10
        mix = WEIGHTS_MIXED if kind.startswith("mixed") else WEIGHTS_CLEAN
        layers, shape = random_window(geom, rng, density, shape=random_shape(rng, d), mix=mix)
    elif kind == "erased":
        layers, shape = random_window(geom, rng, 0.05, shape=random_shape(rng, d), mix=WEIGHTS_ERASED)
    elif kind == "boundary":
        layers, shape = boundary_window(geom, t, rng)
    elif kind == "commit":
        layers, shape = commit_window(geom, t, rng)
    elif kind == "short":
        count = int(rng.integers(1, 2 * d))
        layers, shape = random_window(geom, rng, 0.05, shape=random_shape(rng, d, count), mix=WEIGHTS_MIXED)
    else:
        cap = int(rng.integers(2, 12))
        layers, shape = random_window(geom, rng, 0.10, shape=random_shape(rng, d))
    return layers, shape, cap


def boundary_cap_window(geom, rng):
    """Erased top round fused to B at load, then one defect that joins it under a low cap."""
    d = geom.d
    shape = Shape(2 * d, False, True)
    layers, _ = random_window(geom, rng, 0.0, shape=shape)
    top = layers[-1]
    top.time_weight[:] = 0
    ancilla = int(rng.integers(geom.n_anc))
    layers[-2].events[ancilla] = 1
    return layers, shape


def two_lane_window(geom, t, rng):
    """A data fault and a measurement fault in adjacent layers, reported in one group."""
    d = geom.d
    shape = Shape(2 * d, False, True)
    layer = int(rng.integers(1, 2 * d - 2))
    qubit = int(rng.integers(geom.n_data))
    ancilla = int(rng.integers(geom.n_anc))
    faults = [("data", layer, qubit), ("meas", layer + 1, ancilla)]
    layers, _ = fault_window(geom, t, shape, faults, mix=WEIGHTS_CLEAN, rng=rng)
    return layers, shape


def write_window(handle, index, geom, t, layers, shape, cap, kind):
    result = decode_window(geom, t, layers, shape, cluster_cap=cap)
    stats = result.stats
    handle.write(
        f"W {index} {kind} {geom.d} {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)} "
        f"{cap} {result.status} {len(result.corrections)} {stats['defects']} "
        f"{stats['growth_rounds']} {stats['tree_edges']}\n"
    )
    for number in range(shape.layers):
        layer = layers[number]
        events = pack(layer.events, 1, MAX_ANC, 0)
        time_weight = pack(layer.time_weight, 2, MAX_ANC, WEIGHT_NORMAL)
        space_weight = pack(layer.space_weight, 2, MAX_DATA, WEIGHT_NORMAL)
        handle.write(f"L {number} {events:x} {time_weight:x} {space_weight:x}\n")
    for kind_value, layer, qubit in result.corrections:
        handle.write(f"C {kind_value} {layer} {qubit}\n")
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--type", type=int, choices=(0, 1), default=0)
    parser.add_argument("--set", choices=("functional", "timing", "directed"), default="functional")
    parser.add_argument("--windows", type=int, default=3, help="windows of each kind per distance")
    parser.add_argument("--density", type=float, default=0.01, help="event density of the timing set")
    parser.add_argument("--distance", type=int, default=0, help="only this distance")
    parser.add_argument("--out", default="decoder_vectors.txt")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    t = args.type
    windows = []
    if args.set == "functional":
        for d in DISTANCES:
            if args.distance and d != args.distance:
                continue
            geom = geometry(d)
            for _ in range(args.windows):
                for kind in FUNCTIONAL_KINDS:
                    layers, shape, cap = functional_window(geom, t, rng, kind)
                    windows.append((geom, layers, shape, cap, kind))
    elif args.set == "directed":
        d = args.distance or 11
        geom = geometry(d)
        for _ in range(args.windows):
            layers, shape = boundary_cap_window(geom, rng)
            windows.append((geom, layers, shape, 50, "boundary_cap"))
            layers, shape = two_lane_window(geom, t, rng)
            windows.append((geom, layers, shape, DEFAULT_CAP, "two_lane"))
    else:
        d = args.distance or 11
        geom = geometry(d)
        kind = f"timing_{round(args.density * 100)}"
        for _ in range(args.windows):
            layers, shape = random_window(geom, rng, args.density, shape=Shape(2 * d, False, True))
            windows.append((geom, layers, shape, DEFAULT_CAP, kind))

    corrections = 0
    capped = 0
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(windows)}\n")
        for index, (geom, layers, shape, cap, kind) in enumerate(windows):
            result = write_window(handle, index, geom, t, layers, shape, cap, kind)
            corrections += len(result.corrections)
            capped += result.status != DECODE_OK
            if index % 100 == 99:
                print(f"decoder vectors: {index + 1} of {len(windows)} windows")
    print(f"decoder vectors: {len(windows)} windows of type {t}, {corrections} corrections, "
          f"{capped} capped, written to {args.out}")


if __name__ == "__main__":
    main()
