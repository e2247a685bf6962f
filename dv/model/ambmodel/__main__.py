"""Command-line entry point of the reference model."""

import argparse
import sys

import numpy as np

from . import TYPE_X, TYPE_Z
from .calib import calibrated_table, reset_table, with_correlated
from .decoder import decode_window
from .generator import generate, rates_for_density
from .geometry import geometry
from .instance import InstanceModel
from .study import format_study, run_study
from .windows import WEIGHTS_CLEAN, WEIGHTS_MIXED, random_window

STAT_KEYS = ("defects", "load_fusions", "growth_rounds", "passes", "node_grows", "slot_grows",
             "reports", "unions", "dropped", "corrections", "max_cluster")
CORRELATED_KEYS = ("first_passes", "marks")


def progress(text):
    print(text, file=sys.stderr, flush=True)


def hex_bits(bits):
    value = 0
    for k, bit in enumerate(bits):
        value |= (int(bit) & 1) << k
    return f"{value:x}"


def hex_weights(weights):
    value = 0
    for k, weight in enumerate(weights):
        value |= (int(weight) & 15) << (4 * k)
    return f"{value:x}"


def correlated_weights(text):
    """W_c of the X and Z graphs from "X,Z", or one value for both."""
    values = [int(value) for value in text.split(",")]
    if len(values) == 1:
        values *= 2
    if len(values) != 2 or not all(0 <= value <= 15 for value in values):
        raise argparse.ArgumentTypeError("W_c takes one or two weights of 0 to 15")
    return tuple(values)


def summarize(samples, keys, out):
    out.write(f"{'item':<14}{'mean':>10}{'p50':>8}{'p99':>8}{'max':>8}\n")
    for key in keys:
        values = np.array([s[key] for s in samples], dtype=float)
        out.write(f"{key:<14}{values.mean():>10.1f}{np.percentile(values, 50):>8.0f}"
                  f"{np.percentile(values, 99):>8.0f}{values.max():>8.0f}\n")


def command_stats(args):
    """Decode statistics per window and type from simulated experiments."""
    samples = []
    seed = args.seed
    while len(samples) < args.windows:
        rates = {"density": args.density}
        table = None
        if args.scale:
            # Spread the rates of each experiment over a decade and calibrate to them
            geom = geometry(args.d)
            rate, _ = rates_for_density(args.d, args.density)
            table, p_data, p_meas = calibrated_table(geom, rate, np.random.default_rng(seed), args.scale)
            rates = {"p_data": p_data, "p_meas": p_meas}
        exp = generate(args.d, args.rounds, seed, leak_rate=args.leak, erase_rate=args.erase,
                       p_depol=args.depol, **rates)
        table = with_correlated(table if table is not None else reset_table(), args.wc)
        model = InstanceModel(args.d, 0, tables=table, correlate=args.correlate)
        model.feed_frames(exp.frames())
        results = model.results()
        for k, stats in enumerate(results.window_stats):
            for t, values in stats.items():
                if args.correlate:
                    passes = results.correlation[k][t]
                    values = dict(values, first_passes=passes.passes[0], marks=len(passes.marks))
                samples.append(values)
        progress(f"seed {seed}: {len(samples)} window decodes")
        seed += 1
    samples = samples[:args.windows]
    table = f" calibrated scale={args.scale}" if args.scale else ""
    correlate = f" correlated W_c={args.wc[0]},{args.wc[1]}" if args.correlate else ""
    correlate += f" depolarizing={args.depol}" if args.depol else ""
    print(f"d={args.d} density={args.density} leak={args.leak} erase={args.erase}{table}{correlate} "
          f"decodes={len(samples)}")
    summarize(samples, STAT_KEYS + (CORRELATED_KEYS if args.correlate else ()), sys.stdout)


def command_windows(args):
    """Random decoder windows with their loads and expected results."""
    geom = geometry(args.d)
    rng = np.random.default_rng(args.seed)
    mix = WEIGHTS_MIXED if args.mixed else WEIGHTS_CLEAN
    with open(args.out, "w") as out:
        for k in range(args.count):
            t = k % 2
            count = int(rng.integers(2, 2 * args.d + 1)) if args.random_layers else 2 * args.d
            layers, shape = random_window(geom, rng, args.density, layers=count, mix=mix)
            result = decode_window(geom, t, layers, shape, args.cap)
            out.write(f"window {t} {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)}\n")
            for index, layer in enumerate(layers):
                out.write(f"layer {index} {hex_bits(layer.events)} {hex_weights(layer.time_weight)} "
                          f"{hex_weights(layer.space_weight)}\n")
            for address, slot in result.tree_edges:
                out.write(f"tree {address:x} {slot}\n")
            for kind, layer, index in result.corrections:
                out.write(f"corr {kind} {layer} {index}\n")
            out.write(f"status {result.status}\nend\n")
            if (k + 1) % 50 == 0:
                progress(f"{k + 1} of {args.count} windows")
    progress(f"wrote {args.count} windows to {args.out}")


def write_marks(out, passes):
    """Mark lists, marker bits and pass counts of one window."""
    for t in (TYPE_X, TYPE_Z):
        if passes[t] is None:
            continue
        entry = passes[t]
        out.write(f"passes {t} {entry.passes[0]} {entry.passes[1]} applied {int(entry.applied)} "
                  f"overflow {int(entry.overflow)}\n")
        for layer, qubit in entry.marks:
            out.write(f"mark {t} {layer} {qubit}\n")


def command_experiment(args):
    """Frames of one experiment and the instance's expected results."""
    exp = generate(args.d, args.rounds, args.seed, init_basis=args.init_basis,
                   final_basis=args.final_basis, density=args.density,
                   leak_rate=args.leak, erase_rate=args.erase, p_depol=args.depol)
    frames = exp.frames(jitter=args.jitter)
    model = InstanceModel(args.d, args.init_basis, tables=with_correlated(reset_table(), args.wc),
                          correlate=args.correlate)
    model.feed_frames(frames)
    results = model.results()
    with open(args.frames, "w") as out:
        for frame in frames:
            flags = frame.tlast()
            for word, last in zip(frame.words, flags):
                out.write(f"{frame.send_cycle} {last} {word:08x}\n")
    with open(args.expected, "w") as out:
        for k, (first, count, _) in enumerate(results.windows[TYPE_X]):
            out.write(f"window {first} {count}\n")
            for t in (TYPE_X, TYPE_Z):
                for kind, rnd, index in sorted(results.windows[t][k][2]):
                    out.write(f"corr {t} {kind} {rnd} {index}\n")
                out.write(f"carry {t} {hex_bits(results.carried[t][k])}\n")
            if args.correlate:
                write_marks(out, results.correlation[k])
        if results.final is not None:
            out.write("final {} {} {}\n".format(*results.final))
        for name, value in results.counters.items():
            out.write(f"counter {name} {value}\n")
    progress(f"{len(frames)} frames, {len(results.windows[TYPE_X])} windows, "
             f"final {results.final}, logical {exp.logical}")


def command_study(args):
    """Logical error rate with correlation off and on for each W_c."""
    weights = tuple(int(w) for w in args.weights.split(","))
    for d in (int(x) for x in args.d.split(",")):
        result = run_study(d, args.runs, args.rate, args.meas_rate, args.rounds or d, weights,
                           args.seed, progress, args.report_every)
        print(format_study(result), flush=True)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m ambmodel")
    commands = parser.add_subparsers(dest="command", required=True)

    stats = commands.add_parser("stats", help="decode statistics for budget sizing")
    stats.add_argument("--d", type=int, default=11)
    stats.add_argument("--density", type=float, default=0.01)
    stats.add_argument("--windows", type=int, default=200)
    stats.add_argument("--rounds", type=int, default=200)
    stats.add_argument("--leak", type=float, default=0.0)
    stats.add_argument("--erase", type=float, default=0.0)
    stats.add_argument("--scale", type=float, default=0.0,
                       help="calibrated table of this scale from rates spread over a decade")
    stats.add_argument("--correlate", action="store_true", help="decode in two passes with marks")
    stats.add_argument("--wc", type=correlated_weights, default=(1, 1),
                       help="W_c of the X and Z graphs, X,Z or one value")
    stats.add_argument("--depol", type=float, default=0.0,
                       help="depolarizing data error rate on top of the density's")
    stats.add_argument("--seed", type=int, default=1)
    stats.set_defaults(run=command_stats)

    windows = commands.add_parser("windows", help="decoder test vectors")
    windows.add_argument("--d", type=int, default=11)
    windows.add_argument("--density", type=float, default=0.01)
    windows.add_argument("--count", type=int, default=100)
    windows.add_argument("--mixed", action="store_true", help="weights 0 and 1 as well as 2")
    windows.add_argument("--random-layers", action="store_true")
    windows.add_argument("--cap", type=int, default=1408)
    windows.add_argument("--seed", type=int, default=1)
    windows.add_argument("--out", required=True)
    windows.set_defaults(run=command_windows)

    experiment = commands.add_parser("experiment", help="frames and expected results")
    experiment.add_argument("--d", type=int, default=11)
    experiment.add_argument("--rounds", type=int, default=100)
    experiment.add_argument("--density", type=float, default=0.01)
    experiment.add_argument("--leak", type=float, default=0.0)
    experiment.add_argument("--erase", type=float, default=0.0)
    experiment.add_argument("--init-basis", type=int, default=0)
    experiment.add_argument("--final-basis", type=int, default=0)
    experiment.add_argument("--jitter", type=int, default=0)
    experiment.add_argument("--correlate", action="store_true", help="decode in two passes with marks")
    experiment.add_argument("--wc", type=correlated_weights, default=(1, 1),
                            help="W_c of the X and Z graphs, X,Z or one value")
    experiment.add_argument("--depol", type=float, default=0.0,
                            help="depolarizing data error rate on top of the density's")
    experiment.add_argument("--seed", type=int, default=1)
    experiment.add_argument("--frames", required=True)
    experiment.add_argument("--expected", required=True)
    experiment.set_defaults(run=command_experiment)

    study = commands.add_parser("study", help="logical error rate with correlation off and on")
    study.add_argument("--d", default="5,7", help="distances, comma separated")
    study.add_argument("--runs", type=int, default=20000)
    study.add_argument("--rate", type=float, default=0.03, help="depolarizing data error rate")
    study.add_argument("--meas-rate", type=float, default=0.015)
    study.add_argument("--rounds", type=int, default=0, help="syndrome rounds, d when 0")
    study.add_argument("--weights", default="0,1,2", help="W_c values, comma separated")
    study.add_argument("--seed", type=int, default=100000)
    study.add_argument("--report-every", type=int, default=1000)
    study.set_defaults(run=command_study)

    args = parser.parse_args(argv)
    args.run(args)


if __name__ == "__main__":
    main()
