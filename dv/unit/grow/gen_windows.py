#!/usr/bin/env python3
"""Random decoding windows and the reference model's corrections for them."""

import argparse
import random
import sys

import numpy as np

from ambmodel.calib import (expand_rows, pack_rows, random_table, reset_table, spread_rates,
                            table_from_rates, weighted_layers)
from ambmodel.cases import read_cases
from ambmodel.decoder import Layer, Shape, decode_window
from ambmodel.geometry import geometry
from ambmodel.hazards import check_targets, hazard_set


def random_window(rng, geom, t, layers, density, flag_rate, bottom_open, top_open):
    """Independent data and measurement faults, tuned to about density events per node."""
    n_anc, n_data = geom.n_anc, geom.n_data
    events = np.zeros((layers, n_anc), dtype=np.uint8)
    check = geom.check[t]
    p = density / 4.0
    for layer in range(1 if bottom_open else 0, layers):
        flips = (np.array([rng.random() for _ in range(n_data)]) < p).astype(np.uint8)
        events[layer] ^= (check.astype(np.int64) @ flips % 2).astype(np.uint8)
        for a in range(n_anc):
            if rng.random() < p and layer + 1 < layers:
                events[layer, a] ^= 1
                events[layer + 1, a] ^= 1
            elif rng.random() < p / 4:
                events[layer, a] ^= 1
    result = []
    for layer in range(layers):
        # Flag codes: erased 0, leaked 1, normal 2
        time_weight = np.full(n_anc, 2, dtype=np.uint8)
        space_weight = np.full(n_data, 2, dtype=np.uint8)
        for a in range(n_anc):
            if rng.random() < flag_rate:
                time_weight[a] = rng.choice([0, 1])
        for q in range(n_data):
            if rng.random() < flag_rate:
                space_weight[q] = rng.choice([0, 1])
        result.append(Layer(events[layer], time_weight, space_weight))
    return result


def hex_of(values, width):
    number = 0
    for index, value in enumerate(values):
        number |= int(value) << (index * width)
    return f"{number:x}"


def window_lines(geom, t, data, shape, cap, table):
    """W, L and C lines of one window, with the model's corrections and pass count."""
    result = decode_window(geom, t, weighted_layers(geom, t, table, data), shape, cap)
    lines = [f"W {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)} {cap} {result.status} "
             f"{len(result.corrections)} {sum(int(x.events.sum()) for x in data)} "
             f"{result.stats['passes']}"]
    for layer, entry in enumerate(data):
        lines.append(f"L {layer} {hex_of(entry.events, 1)} {hex_of(entry.time_weight, 2)} "
                     f"{hex_of(entry.space_weight, 2)}")
    for kind, layer, index in result.corrections:
        lines.append(f"C {kind} {layer} {index}")
    return lines, result


def hazard_windows(options):
    """Windows of the hazard sets at one distance, each after its own table."""
    rng = np.random.default_rng(options.seed)
    geom = geometry(options.distance)
    cases = read_cases(options.cases) if options.cases else ()
    lines = []
    for name in options.hazards:
        drawn, totals = hazard_set(name, options.type, [options.distance], options.windows, rng, cases)
        report, missed = check_targets(name, totals)
        for line in report:
            print(f"gen_windows: {name} hazards at {line}")
        for d, lanes, key, value, least in missed:
            print(f"gen_windows: {name} set misses its target at d {d}, {lanes} lanes: {key} {value}, "
                  f"at least {least}")
        if missed or not drawn:
            sys.exit(1)
        for _, data, shape, table, cap, kind in drawn:
            lines.append(f"T {pack_rows(expand_rows(geom, options.type, table)):x}")
            window_text, result = window_lines(geom, options.type, data, shape, cap, table)
            lines.extend(window_text)
            print(f"gen_windows: {kind}: {shape.layers} layers, {result.stats['defects']} defects, "
                  f"{len(result.corrections)} corrections, status {result.status}, "
                  f"{result.stats['growth_rounds']} rounds in {result.stats['passes']} passes")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--distance", type=int, default=11)
    parser.add_argument("--type", type=int, default=0)
    parser.add_argument("--windows", type=int, default=8)
    parser.add_argument("--density", type=float, default=0.01)
    parser.add_argument("--flag-rate", type=float, default=0.0)
    parser.add_argument("--shapes", default="normal", choices=["normal", "mixed"])
    parser.add_argument("--cap", type=int, default=1408)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--weights", nargs=2, type=int, metavar=("LOW", "HIGH"),
                        help="draw a calibration table from LOW to HIGH instead of the reset table")
    parser.add_argument("--rates", nargs=2, type=float, metavar=("RATE", "SCALE"),
                        help="derive the table of scale SCALE from rates of mean RATE spread over a decade")
    parser.add_argument("--hazards", nargs="+", choices=("neighbours", "far_end", "dense", "late_union"),
                        help="windows of these hazard sets, --windows of each kind, instead of random ones")
    parser.add_argument("--cases", help="case file of the late_union set")
    parser.add_argument("--out", default="windows.txt")
    options = parser.parse_args()
    if options.hazards:
        lines = hazard_windows(options) + ["X"]
        with open(options.out, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines) + "\n")
        return
    rng = random.Random(options.seed)
    geom = geometry(options.distance)
    d = options.distance

    # Calibration table and its expanded rows for the decoder's type
    table_rng = np.random.default_rng(options.seed)
    if options.weights:
        table = random_table(geom, table_rng, options.weights[0], options.weights[1])
    elif options.rates:
        p_data, p_meas = spread_rates(geom, options.rates[0], table_rng)
        table = table_from_rates(geom, p_data, p_meas, options.rates[1])
    else:
        table = reset_table()
    rows = expand_rows(geom, options.type, table)
    lines = [f"T {pack_rows(rows):x}"]
    print(f"gen_windows: table weights {int(table.data(options.type)[:geom.n_data].min())} to "
          f"{int(table.data(options.type)[:geom.n_data].max())}")
    for window in range(options.windows):
        layers = 2 * d
        bottom_open = False
        top_open = True
        cap = options.cap
        if options.shapes == "mixed":
            layers = rng.randint(2, 2 * d)
            bottom_open = rng.random() < 0.3
            top_open = rng.random() < 0.7
            cap = rng.choice([options.cap, options.cap, 4, 12])
        data = random_window(rng, geom, options.type, layers, options.density,
                             options.flag_rate, bottom_open, top_open)
        shape = Shape(layers, bottom_open, top_open)
        window_text, result = window_lines(geom, options.type, data, shape, cap, table)
        lines.extend(window_text)
        print(f"gen_windows: window {window}: {layers} layers, {result.stats['defects']} defects, "
              f"{len(result.corrections)} corrections, status {result.status}, "
              f"{result.stats['growth_rounds']} rounds in {result.stats['passes']} passes")
    lines.append("X")
    with open(options.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
