#!/usr/bin/env python3
"""Late-union case search."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ambmodel.calib import random_table, reset_table, weighted_layers  # noqa: E402
from ambmodel.cases import write_case  # noqa: E402
from ambmodel.decoder import DEFAULT_CLUSTER_CAP, Shape  # noqa: E402
from ambmodel.geometry import geometry  # noqa: E402
from ambmodel.groups import LATE_UNION_KINDS, late_union_kind, late_unions, window_passes  # noqa: E402
from ambmodel.hazards import clean_codes  # noqa: E402

SEARCH_WINDOWS = 2000


def findings(geom, t, events, shape, table, kind):
    layers = clean_codes(geom, shape, events)
    window = window_passes(geom, t, weighted_layers(geom, t, table, layers), shape)
    return [finding for finding in late_unions(window) if late_union_kind(finding) == kind]


def shrink(geom, t, events, shape, table, kind):
    """Remove defects, one at a time and then in pairs, while the window keeps a late union of the
    kind."""
    events = events.copy()
    for size in (1, 2):
        changed = True
        while changed:
            changed = False
            defects = list(zip(*np.nonzero(events)))
            for first in range(len(defects)):
                for second in range(first + 1, len(defects)) if size == 2 else (first,):
                    chosen = {defects[first], defects[second]}
                    for node in chosen:
                        events[node] = 0
                    if findings(geom, t, events, shape, table, kind):
                        changed = True
                        break
                    for node in chosen:
                        events[node] = 1
                if changed:
                    break
    return events


def search(d, t, kind, rng):
    geom = geometry(d)
    shape = Shape(2 * d, False, True)
    for number in range(SEARCH_WINDOWS):
        table = reset_table() if number % 2 == 0 else random_table(geom, rng, 1, 6)
        density = float(rng.uniform(0.02, 0.06))
        events = (rng.random((shape.layers, geom.n_anc)) < density).astype(np.uint8)
        if findings(geom, t, events, shape, table, kind):
            return geom, shape, shrink(geom, t, events, shape, table, kind), table
    raise RuntimeError(f"no late union of kind {kind} at d = {d}, type {t}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=4)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                      "late_union.txt"))
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)

    with open(options.out, "w", encoding="ascii") as handle:
        handle.write("# Late-union windows for the growth engine. Written by make_late_union.py "
                     f"--seed {options.seed}, do not edit.\n")
        handle.write("# In each window, the last union of a pass changes the activity of a node in an "
                     "earlier layer than the union's reporting node.\n\n")
        for d in (11, 5):
            for t in (0, 1):
                for kind, meaning in LATE_UNION_KINDS.items():
                    geom, shape, events, table = search(d, t, kind, rng)
                    finding = findings(geom, t, events, shape, table, kind)[0]
                    name = f"late_union_{kind}_d{d}_{'xz'[t]}"
                    note = (f"pass {finding.pass_number}: node {finding.node:#05x} {meaning}; "
                            f"last union reported by {finding.reporter:#05x}; "
                            f"{int(events.sum())} defects")
                    write_case(handle, name, d, t, clean_codes(geom, shape, events), shape, table,
                               DEFAULT_CLUSTER_CAP, note)
                    handle.write("\n")
                    print(f"make_late_union: {name}: {note}")
    print(f"make_late_union: cases written to {options.out}")


if __name__ == "__main__":
    main()
