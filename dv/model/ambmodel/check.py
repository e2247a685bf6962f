"""Syndrome check of a correction set."""

import numpy as np

SPACE = 0
TIME = 1


def correction_syndrome(geom, t, shape, corrections):
    """Node parities that a correction set leaves, from the stabilizer supports.

    Returns an array of events per layer and the parity taken by B. It uses
    the code supports only, so it does not share tables with the decoder.
    """
    n_anc = geom.n_anc
    parity = np.zeros((shape.layers, n_anc), dtype=np.uint8)
    boundary = 0
    for kind, layer, index in corrections:
        if kind == SPACE:
            if layer >= shape.layers or (layer == 0 and shape.bottom_open):
                raise ValueError(f"space correction in absent layer {layer}")
            hit = [a for a in range(n_anc) if index in geom.support[t][a]]
            for a in hit:
                parity[layer, a] ^= 1
            if len(hit) == 1:
                boundary ^= 1
            continue
        if kind != TIME or not 0 <= index < n_anc:
            raise ValueError(f"bad correction {(kind, layer, index)}")
        for end in (layer, layer + 1):
            if end == 0 and shape.bottom_open:
                boundary ^= 1
            elif end >= shape.layers:
                if not shape.top_open:
                    raise ValueError("time correction above a closed top")
                boundary ^= 1
            else:
                parity[end, index] ^= 1
    return parity, boundary


def syndrome_mismatch(geom, t, layers, shape, corrections):
    """List the (layer, ancilla) nodes whose event the corrections miss."""
    parity, _ = correction_syndrome(geom, t, shape, corrections)
    first = 1 if shape.bottom_open else 0
    wrong = []
    for layer in range(first, shape.layers):
        events = np.asarray(layers[layer].events, dtype=np.uint8) & 1
        for a in np.flatnonzero(parity[layer] != events):
            wrong.append((layer, int(a)))
    return wrong


def commit_mismatch(geom, t, corrections, events, first_round, last_round):
    """Check committed corrections against detection events across windows.

    corrections holds (kind, round, index) in absolute rounds and events maps
    a round to its event vector, before any carry. Nodes exist for rounds
    first_round to last_round. A time correction that leaves this range ends
    on B, which covers the open bottom, an open top and the carry into the
    next uncommitted round. Returns the (round, ancilla) nodes that differ.
    """
    n_anc = geom.n_anc
    parity = {r: np.zeros(n_anc, dtype=np.uint8) for r in range(first_round, last_round + 1)}
    for kind, rnd, index in corrections:
        if kind == SPACE:
            if rnd not in parity:
                raise ValueError(f"space correction outside the committed rounds at {rnd}")
            for a in range(n_anc):
                if index in geom.support[t][a]:
                    parity[rnd][a] ^= 1
        else:
            for end in (rnd, rnd + 1):
                if end in parity:
                    parity[end][index] ^= 1
    wrong = []
    for rnd in range(first_round, last_round + 1):
        for a in np.flatnonzero(parity[rnd] != (np.asarray(events[rnd], dtype=np.uint8) & 1)):
            wrong.append((rnd, int(a)))
    return wrong
