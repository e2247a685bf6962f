"""Calibrated edge weights."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import TYPE_X
from .decoder import Layer
from .geometry import SLOT_BOUND, SLOT_COUNT, SLOT_DOWN, SLOT_UP

MAX_DATA = 121
MAX_ANC = 60
TIME_ENTRIES = 2 * MAX_ANC
WEIGHT_MAX = 15
WEIGHT_RESET = 2

CODE_ERASED = 0
CODE_LEAKED = 1
CODE_NORMAL = 2

TABLE_X_BASE = 0x100
TABLE_Z_BASE = 0x140
TABLE_TIME_BASE = 0x180
TABLE_CORR = 0x1BC
CORRELATED_RESET = 1


def flag_weight(code, weight):
    """Weight after a flag code: erased 0, leaked ceil(w/2), normal w."""
    code = np.asarray(code)
    weight = np.asarray(weight, dtype=np.int64)
    result = np.where(code == CODE_ERASED, 0,
                      np.where(code == CODE_LEAKED, (weight >> 1) + (weight & 1), weight))
    return result.astype(np.uint8)


def weight_of_probability(p, scale):
    """Table weight min(15, round(S ln((1 - p) / p))), rounded half up and at least 0."""
    if p <= 0.0:
        return WEIGHT_MAX
    if p >= 1.0:
        return 0
    value = math.floor(scale * math.log((1.0 - p) / p) + 0.5)
    return int(min(WEIGHT_MAX, max(0, value)))


@dataclass
class CalTable:
    """Calibration table in the frame format's qubit numbering.

    x_data[q] and z_data[q] are the X-graph and Z-graph weights of data qubit
    q, and time[k] the time-like weight of ancilla qubit d*d + k (X ancilla a
    is entry a, Z ancilla a is entry n_anc + a). correlated[t] is W_c of the
    graph of type t, which only correlated decoding reads.
    """

    x_data: np.ndarray
    z_data: np.ndarray
    time: np.ndarray
    correlated: np.ndarray = field(default_factory=lambda: np.full(2, CORRELATED_RESET))

    def __post_init__(self):
        self.x_data = _entries(self.x_data, MAX_DATA)
        self.z_data = _entries(self.z_data, MAX_DATA)
        self.time = _entries(self.time, TIME_ENTRIES)
        self.correlated = _entries(np.broadcast_to(self.correlated, (2,)), 2, CORRELATED_RESET)

    def data(self, t):
        return self.x_data if t == TYPE_X else self.z_data

    def time_of(self, geom, t):
        """Time-like weights of the ancillas of type t at the geometry's distance."""
        return self.time[t * geom.n_anc:(t + 1) * geom.n_anc]

    def correlated_weight(self, t):
        return int(self.correlated[t])

    def copy(self):
        return CalTable(self.x_data.copy(), self.z_data.copy(), self.time.copy(), self.correlated.copy())

    def is_reset(self):
        return (all(np.all(v == WEIGHT_RESET) for v in (self.x_data, self.z_data, self.time))
                and np.all(self.correlated == CORRELATED_RESET))

    def __eq__(self, other):
        return (isinstance(other, CalTable) and np.array_equal(self.x_data, other.x_data)
                and np.array_equal(self.z_data, other.z_data) and np.array_equal(self.time, other.time)
                and np.array_equal(self.correlated, other.correlated))

    def packed(self):
        """cal_table_t as an integer: data_x at the bottom, then data_z, time_anc and correlated."""
        value = 0
        for k, weight in enumerate(np.concatenate([self.x_data, self.z_data, self.time, self.correlated])):
            value |= int(weight) << (4 * k)
        return value

    def register_words(self):
        """(offset, value) of every TABLE_X, TABLE_Z and TABLE_TIME word."""
        words = []
        for base, entries in ((TABLE_X_BASE, self.x_data), (TABLE_Z_BASE, self.z_data),
                              (TABLE_TIME_BASE, self.time)):
            for w in range((len(entries) + 7) // 8):
                value = 0
                for k, weight in enumerate(entries[8 * w:8 * w + 8]):
                    value |= int(weight) << (4 * k)
                words.append((base + 4 * w, value))
        return words

    def correlated_word(self):
        """(offset, value) of the TABLE_CORR word: X graph in bits 3:0, Z graph in bits 7:4."""
        return TABLE_CORR, int(self.correlated[0]) | int(self.correlated[1]) << 4


def _entries(values, count, fill=WEIGHT_RESET):
    array = np.asarray(values, dtype=np.int64).ravel()
    if array.size > count or np.any(array < 0) or np.any(array > WEIGHT_MAX):
        raise ValueError("table entries must be 0 to 15, at most one per qubit")
    full = np.full(count, fill, dtype=np.uint8)
    full[:array.size] = array
    return full


def reset_table():
    return uniform_table(WEIGHT_RESET)


def uniform_table(weight):
    return CalTable(np.full(MAX_DATA, weight), np.full(MAX_DATA, weight), np.full(TIME_ENTRIES, weight))


def with_correlated(table, weights):
    """Copy of a table with W_c set, one value for both graphs or one per graph."""
    copy = table.copy()
    copy.correlated = _entries(np.broadcast_to(weights, (2,)), 2, CORRELATED_RESET)
    return copy


def random_table(geom, rng, low=0, high=WEIGHT_MAX):
    """Table with weights drawn uniformly from low to high for the geometry's qubits."""
    table = reset_table()
    table.x_data[:geom.n_data] = rng.integers(low, high + 1, geom.n_data)
    table.z_data[:geom.n_data] = rng.integers(low, high + 1, geom.n_data)
    table.time[:2 * geom.n_anc] = rng.integers(low, high + 1, 2 * geom.n_anc)
    return table


def table_from_rates(geom, p_data, p_meas, scale):
    """Table from per-qubit error rates.

    p_data holds the rate of each data qubit, with X, Y and Z equally likely,
    so each graph sees a flip with 2p/3. p_meas holds the measurement error
    rate of each ancilla in frame order (X ancillas, then Z).
    """
    p_data = np.broadcast_to(np.asarray(p_data, dtype=float), (geom.n_data,))
    p_meas = np.broadcast_to(np.asarray(p_meas, dtype=float), (2 * geom.n_anc,))
    table = reset_table()
    data = [weight_of_probability(2.0 * p / 3.0, scale) for p in p_data]
    table.x_data[:geom.n_data] = data
    table.z_data[:geom.n_data] = data
    table.time[:2 * geom.n_anc] = [weight_of_probability(p, scale) for p in p_meas]
    return table


def spread_rates(geom, rate, rng, spread=10.0):
    """Per-qubit rates spread log-uniformly over a factor of spread, with mean rate.

    Returns (p_data per data qubit, p_meas per ancilla in frame order). The
    measurement rates have mean rate / 2, as in rates_for_density.
    """
    low = rate * math.log(spread) / (spread - 1.0)

    def draw(count):
        return low * np.exp(rng.uniform(0.0, math.log(spread), count))

    return draw(geom.n_data), draw(2 * geom.n_anc) / 2


def calibrated_table(geom, rate, rng, scale=2.0, spread=10.0):
    """Rates spread over a decade around a mean data rate, and the table of scale S for them.

    Returns (table, p_data, p_meas), the rates ready for generate().
    """
    p_data, p_meas = spread_rates(geom, rate, rng, spread)
    return table_from_rates(geom, p_data, p_meas, scale), p_data, p_meas


def layer_weights(geom, t, table, time_code, space_code):
    """Edge weights of one layer of type t: (time weights per ancilla, space weights per data qubit)."""
    time_code = np.asarray(time_code)[:geom.n_anc]
    space_code = np.asarray(space_code)[:geom.n_data]
    return (flag_weight(time_code, table.time_of(geom, t)),
            flag_weight(space_code, table.data(t)[:geom.n_data]))


def weighted_layers(geom, t, table, layers):
    """Layers whose weights are flag codes, returned with the table's weights after the flags."""
    weighted = []
    for layer in layers:
        time_weight, space_weight = layer_weights(geom, t, table, layer.time_weight, layer.space_weight)
        weighted.append(Layer(np.asarray(layer.events, dtype=np.uint8), time_weight, space_weight))
    return weighted


def expand_rows(geom, t, table):
    """Expanded weights of type t: per ancilla, the seven slot weights and the second boundary weight.

    Returns an array of shape (60, 8), column 7 being the second boundary
    qubit. Slots that do not exist and ancillas past the distance are 0.
    """
    rows = np.zeros((MAX_ANC, SLOT_COUNT + 1), dtype=np.uint8)
    data = table.data(t)
    time = table.time_of(geom, t)
    for a in range(geom.n_anc):
        for s in range(SLOT_BOUND + 1):
            if geom.slot_exists[t][a][s]:
                rows[a, s] = data[geom.slot_qubit[t][a][s]]
        bound = geom.boundary_qubits[t][a]
        if bound:
            rows[a, SLOT_COUNT] = data[bound[-1]]
        rows[a, SLOT_DOWN] = time[a]
        rows[a, SLOT_UP] = time[a]
    return rows


def pack_rows(rows):
    """cal_rows_t as an integer: row 0 at the bottom, slot 0 at the bottom of a row, second on top."""
    value = 0
    for a, row in enumerate(rows):
        for s, weight in enumerate(row):
            value |= int(weight) << (32 * a + 4 * s)
    return value
