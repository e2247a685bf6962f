"""Correlated Y decoding in two passes."""

from dataclasses import dataclass, field

import numpy as np

from . import TYPE_X, TYPE_Z
from .calib import CORRELATED_RESET
from .decoder import (DEFAULT_CLUSTER_CAP, GROWTH_PASSES, SPACE, DecodeResult, Layer,
                      decode_window)

MARK_LIST_SIZE = 256


@dataclass
class TypePasses:
    """Both passes of one type and the mark list that pass 2 used."""

    first: DecodeResult
    second: DecodeResult
    marks: list = field(default_factory=list)
    dropped: list = field(default_factory=list)
    overflow: bool = False

    @property
    def applied(self):
        return bool(self.marks) and not self.overflow

    @property
    def passes(self):
        return self.first.stats["passes"], self.second.stats["passes"]


def layer_range(shape):
    """Window layers that hold nodes of a type, or an empty range without a graph."""
    if shape is None:
        return range(0)
    return range(1 if shape.bottom_open else 0, shape.layers)


def mark_qubit(geom, t, correction, space_weight):
    """Data qubit that a pass-1 correction of type t marks, or None.

    space_weight holds the type's weights of the correction's layer after the
    table and the flags. A boundary slot with two qubits marks the one whose
    weight set the slot's weight, the canonical (lower) one on a tie.
    """
    kind, _, qubit = correction
    if kind != SPACE:
        return None
    ancillas = geom.stabilizers_of[t][qubit]
    if len(ancillas) == 2:
        return qubit
    bound = geom.boundary_qubits[t][ancillas[0]]
    return min(bound, key=lambda q: (int(space_weight[q]), q))


def target_edge(geom, t, qubit):
    """Edge of a qubit in the graph of type t: ('space', a, b) or ('bound', a)."""
    ancillas = geom.stabilizers_of[t][qubit]
    if len(ancillas) == 2:
        return ("space", ancillas[0], ancillas[1])
    return ("bound", ancillas[0])


def mark_list(geom, source, corrections, layers, target_shape):
    """Marks for the other type from the pass-1 corrections of type source.

    Returns (marks, dropped), each a list of (layer, qubit) in the order of
    the corrections. A mark on a layer without nodes of the target type is
    dropped.
    """
    present = layer_range(target_shape)
    marks, dropped = [], []
    for correction in corrections:
        qubit = mark_qubit(geom, source, correction, layers[correction[1]].space_weight)
        if qubit is None:
            continue
        mark = (correction[1], qubit)
        (marks if mark[0] in present else dropped).append(mark)
    return marks, dropped


def marked_layers(layers, marks, correlated_weight):
    """Copies of the layers with min(w, W_c) on every marked qubit's weight."""
    marked = [Layer(layer.events, layer.time_weight, np.array(layer.space_weight, dtype=np.uint8))
              for layer in layers]
    for layer, qubit in marks:
        weight = marked[layer].space_weight
        weight[qubit] = min(int(weight[qubit]), correlated_weight)
    return marked


def decode_correlated(geom, layers, shapes, correlated_weights=(CORRELATED_RESET, CORRELATED_RESET),
                      cluster_cap=DEFAULT_CLUSTER_CAP, growth=GROWTH_PASSES, list_size=MARK_LIST_SIZE):
    """Decode both types of one window in two passes.

    layers[t] and shapes[t] describe type t, both None for a type without a
    graph. Returns a TypePasses per type, or None for a type without a graph.
    The caller commits the second pass and treats a capped first or second
    pass as a lost patch.
    """
    first = [None, None]
    for t in (TYPE_X, TYPE_Z):
        if shapes[t] is not None:
            first[t] = decode_window(geom, t, layers[t], shapes[t], cluster_cap, growth=growth)

    outcome = [None, None]
    for t in (TYPE_X, TYPE_Z):
        if shapes[t] is None:
            continue
        source = 1 - t
        marks, dropped = [], []
        if first[source] is not None:
            marks, dropped = mark_list(geom, source, first[source].corrections, layers[source],
                                       shapes[t])
        overflow = len(marks) > list_size

        # Repeat pass 1 when no mark applies
        if marks and not overflow:
            second = decode_window(geom, t, marked_layers(layers[t], marks, correlated_weights[t]),
                                   shapes[t], cluster_cap, growth=growth)
        else:
            second = first[t]
        outcome[t] = TypePasses(first[t], second, marks, dropped, overflow)
    return outcome
