"""Transaction-level model of one instance."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import TYPE_X, TYPE_Z
from .calib import CalTable, layer_weights, reset_table
from .correlate import decode_correlated
from .decoder import DECODE_CAPPED, SPACE, TIME, Layer, Shape, decode_window
from .frames import FRAME_FINAL, check_frame
from .generator import fixed_type, measured_type
from .geometry import geometry

NORMAL = 0
ERASED = 1
FINAL = 2

FF_OK = 0
FF_LOST = 1
FF_EXPIRED = 2
FF_INVALID = 3

LOST_OVERFLOW = 0
LOST_BUDGET = 1
LOST_CAPPED = 2
LOST_LINK = 3
LOST_START = 4
LOST_NAMES = ("OVERFLOW", "BUDGET", "CAPPED", "LINK", "START")

IRQ_LOST = 0
IRQ_DONE = 1
IRQ_STALL = 2
IRQ_FRAME_ERROR = 3
IRQ_THROTTLE = 4
IRQ_HOT = 5

QUEUE_ROUNDS = 256
OBS_HISTORY = 256
HOT_WINDOW = 256

DEFAULT_REGS = {
    "ROUND_PERIOD": 80,
    "ROUND_TIMEOUT": 240,
    "START_TIMEOUT": 80000,
    "LINK_LIMIT": 8,
    "WINDOW_BUDGET": 12000,
    "CLUSTER_CAP": 1408,
    "HOT_THRESHOLD": 128,
}

COUNTERS = ("FRAMES_OK", "CRC_ERRORS", "LENGTH_ERRORS", "HEADER_ERRORS", "DUPLICATES",
            "LATE_FRAMES", "GAP_ROUNDS", "TIMEOUT_ROUNDS", "WINDOWS", "FF_REQUESTS")
CORRELATION_COUNTERS = ("MARK_OVERFLOWS",)
ERROR_COUNTER = {"crc": "CRC_ERRORS", "length": "LENGTH_ERRORS", "header": "HEADER_ERRORS"}


@dataclass
class Record:
    round: int
    status: int
    basis: int = 0
    raw: int = 0
    events: list = None
    time_weight: list = None
    space_weight: np.ndarray = None
    data_leak: np.ndarray = None
    data_erase: np.ndarray = None


@dataclass
class ExperimentResult:
    windows: list = field(default_factory=lambda: [[], []])
    events: list = field(default_factory=lambda: [[], []])
    carried: list = field(default_factory=lambda: [[], []])
    window_stats: list = field(default_factory=list)
    correlation: list = field(default_factory=list)
    records: list = field(default_factory=list)
    queued: list = field(default_factory=list)
    final: tuple = None
    lost_causes: set = field(default_factory=set)
    commit_round: int = None
    done: bool = False

    def committed_rounds(self):
        rounds = []
        for first, count, _ in self.windows[TYPE_X]:
            rounds.extend(range(first, first + count))
        return rounds

    def corrections(self, t):
        merged = set()
        for _, _, corrections in self.windows[t]:
            merged |= corrections
        return merged


@dataclass
class Results:
    experiments: list
    responses: list
    counters: dict
    irq: set
    lost_causes: set

    def __getattr__(self, name):
        # Fields of the last experiment
        if name.startswith("__") or not self.experiments:
            raise AttributeError(name)
        return getattr(self.experiments[-1], name)


def table_lookup(tables):
    """Function of the window index that returns its CalTable."""
    if tables is None:
        table = reset_table()
        return lambda index: table
    if isinstance(tables, CalTable):
        return lambda index: tables
    if callable(tables):
        return tables
    tables = list(tables)
    if not tables:
        raise ValueError("empty table list")
    return lambda index: tables[min(index, len(tables) - 1)]


class _Run:
    def __init__(self, d, init_basis, regs, tables=None, correlate=False):
        self.d = d
        self.correlate = correlate
        self.counter_names = COUNTERS + (CORRELATION_COUNTERS if correlate else ())
        self.table_for = table_lookup(tables)
        self.window_index = 0
        self.geom = geometry(d)
        self.init_basis = init_basis
        self.regs = regs
        self.counters = {name: 0 for name in self.counter_names}
        self.irq = set()
        self.responses = []
        self.experiments = []
        self.enabled = False
        self.lost = False
        self.buffer = []
        self.pending = []

    # Instance state

    def enable(self, cycle):
        self.enabled = True
        self.lost = False
        self.enable_cycle = cycle
        self.result = ExperimentResult()
        self.experiments.append(self.result)
        n_anc = self.geom.n_anc
        self.expected = 0
        self.started = False
        self.final_accepted = False
        self.erased = set()
        self.erased_run = 0
        self.last_record = cycle
        self.previous = [np.zeros(n_anc, dtype=np.uint8), np.zeros(n_anc, dtype=np.uint8)]
        self.history = [deque(), deque()]
        self.hot_count = [np.zeros(n_anc, dtype=np.int64), np.zeros(n_anc, dtype=np.int64)]
        self.hot = [np.zeros(n_anc, dtype=bool), np.zeros(n_anc, dtype=bool)]
        self.queue = []
        self.head = 0
        self.carry = [np.zeros(n_anc, dtype=np.uint8), np.zeros(n_anc, dtype=np.uint8)]
        self.commit = None
        self.final_round = None
        self.final_committed = False
        self.observable = [{}, {}]
        self.running = [0, 0]

    def disable(self):
        self._fail_pending()
        self.enabled = False
        self.lost = False
        self.queue = []

    def core_reset(self):
        self.pending = []
        self.enabled = False
        self.lost = False
        self.queue = []
        self.buffer = []
        self.counters = {name: 0 for name in self.counter_names}
        self.irq = set()

    def clear_counters(self):
        self.counters = {name: 0 for name in self.counter_names}

    def count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, 0xFFFFFFFF)

    def lose(self, cause):
        self.result.lost_causes.add(cause)
        if not self.lost:
            self.lost = True
            self.irq.add(IRQ_LOST)
            self.queue = []
            self._fail_pending()

    def _fail_pending(self):
        for request in self.pending:
            self.responses.append((request[3], 0, FF_LOST))
        self.pending = []

    def live(self):
        return self.enabled and not self.lost

    # Timers

    def tick(self, cycle):
        if not self.live():
            return
        if not self.started:
            if cycle - self.enable_cycle >= self.regs["START_TIMEOUT"]:
                self.lose(LOST_START)
            return
        timeout = self.regs["ROUND_TIMEOUT"]
        while self.live() and not self.final_accepted and cycle - self.last_record >= timeout:
            self.last_record += timeout
            self.count("TIMEOUT_ROUNDS")
            self.insert_erased(self.last_record)

    # Ingest

    def words(self, words, last, cycle):
        for k, word in enumerate(words):
            self.buffer.append(word & 0xFFFFFFFF)
            if k in last:
                frame = self.buffer
                self.buffer = []
                self.judge(frame, cycle)

    def judge(self, words, cycle):
        self.tick(cycle)
        if not self.live():
            return
        if self.final_accepted:
            self.count("LATE_FRAMES")
            return
        error, parsed = check_frame(words, self.d)
        if error is not None:
            self.count(ERROR_COUNTER[error])
            self.irq.add(IRQ_FRAME_ERROR)
            return

        n = parsed.round
        expected = self.expected
        limit = self.regs["LINK_LIMIT"]
        if n == expected:
            self.count("FRAMES_OK")
            self.accept(parsed, n, cycle)
        elif expected < n <= expected + limit:
            for _ in range(n - expected):
                self.count("GAP_ROUNDS")
                self.insert_erased(cycle)
                if not self.live():
                    return
            self.count("FRAMES_OK")
            self.accept(parsed, n, cycle)
        elif n > expected + limit:
            self.lose(LOST_LINK)
        elif n >= expected - QUEUE_ROUNDS and n in self.erased:
            self.count("LATE_FRAMES")
            if parsed.kind == FRAME_FINAL:
                self.count("FRAMES_OK")
                self.accept(parsed, expected, cycle)
        elif n < expected - QUEUE_ROUNDS:
            self.count("LATE_FRAMES")
        else:
            self.count("DUPLICATES")

    def accept(self, parsed, rnd, cycle):
        if parsed.kind == FRAME_FINAL:
            record = Record(rnd, FINAL, basis=parsed.basis)
            self.final_accepted = True
            self.final_round = rnd
        else:
            record = Record(rnd, NORMAL)
            self.erased_run = 0
        self.expected = rnd + 1
        self.detect(record, parsed)
        self.enter(record, cycle)

    def insert_erased(self, cycle):
        rnd = self.expected
        self.expected += 1
        self.erased.add(rnd)
        self.erased.discard(rnd - QUEUE_ROUNDS - 1)
        record = Record(rnd, ERASED)
        self.detect(record, None)
        self.enter(record, cycle)
        self.erased_run += 1
        if self.erased_run > self.regs["LINK_LIMIT"]:
            self.lose(LOST_LINK)

    def enter(self, record, cycle):
        if not self.started:
            self.started = True
        self.last_record = cycle
        if len(self.queue) >= QUEUE_ROUNDS:
            self.lose(LOST_OVERFLOW)
            return
        self.queue.append(record)
        self.result.records.append((record.round, record.status))
        self.result.queued.append(record)
        self.launch()

    # Detection

    def detect(self, record, parsed):
        geom = self.geom
        n_anc, n_data = geom.n_anc, geom.n_data
        record.events = [None, None]
        record.time_weight = [None, None]
        record.space_weight = np.full(n_data, 2, dtype=np.uint8)
        record.data_leak = np.zeros(n_data, dtype=np.uint8)
        record.data_erase = np.zeros(n_data, dtype=np.uint8)
        first = record.round == 0
        if record.status == NORMAL:
            leak = parsed.leak
            erase = parsed.erase
            record.data_leak = np.asarray(leak[:n_data], dtype=np.uint8).copy()
            record.data_erase = np.asarray(erase[:n_data], dtype=np.uint8).copy()
            record.space_weight = np.where(erase[:n_data] == 1, 0,
                                           np.where(leak[:n_data] == 1, 1, 2)).astype(np.uint8)
        if record.status == FINAL:
            data = parsed.data_bits
            record.raw = int(data @ geom.logical_mask(record.basis)) % 2

        for t in (TYPE_X, TYPE_Z):
            if record.status == NORMAL:
                syndrome = parsed.synd_x if t == TYPE_X else parsed.synd_z
            elif record.status == ERASED:
                syndrome = self.previous[t]
            elif t == measured_type(record.basis):
                syndrome = geom.syndrome(t, data)
            else:
                syndrome = None

            if syndrome is None or (first and t != fixed_type(self.init_basis)):
                events = np.zeros(n_anc, dtype=np.uint8)
            else:
                events = (syndrome ^ self.previous[t]).astype(np.uint8)
            if syndrome is not None and record.status != FINAL:
                self.previous[t] = np.asarray(syndrome, dtype=np.uint8).copy()
            record.events[t] = events
            self.result.events[t].append((record.round, events.copy()))

            # Hot detector over the last 256 rounds
            hot = np.zeros(n_anc, dtype=bool)
            if record.status != FINAL:
                history = self.history[t]
                history.append(events.astype(np.int64))
                self.hot_count[t] += history[-1]
                if len(history) > HOT_WINDOW:
                    self.hot_count[t] -= history.popleft()
                hot = self.hot_count[t] > self.regs["HOT_THRESHOLD"]
                if np.any(hot & ~self.hot[t]):
                    self.irq.add(IRQ_HOT)
                self.hot[t] = hot

            # Time weights
            weight = np.full(n_anc, 2, dtype=np.uint8)
            if record.status == ERASED:
                weight[:] = 0
            elif record.status == NORMAL:
                flags = slice(n_data + t * n_anc, n_data + (t + 1) * n_anc)
                weight[parsed.leak[flags] == 1] = 1
                weight[parsed.erase[flags] == 1] = 0
                weight[hot] = 0
            record.time_weight[t] = weight

    # Windows

    def launch(self):
        d = self.d
        while self.live() and self.queue:
            first = self.head
            last = self.queue[-1]
            if last.status == FINAL and last.round <= first + 2 * d - 1:
                self.decode(self.queue[:], final=True)
                return
            if len(self.queue) >= 2 * d:
                self.decode(self.queue[:2 * d], final=False)
            else:
                return

    def window_layers(self, records, final, table):
        """Layers and shape of each type, both None for a type without a graph."""
        geom = self.geom
        first = self.head
        basis = records[-1].basis
        layers, shapes = [None, None], [None, None]
        for t in (TYPE_X, TYPE_Z):
            count = len(records)
            if final and t != measured_type(basis):
                count -= 1
            bottom_open = first == 0 and t != fixed_type(self.init_basis)
            top_open = not final or t != measured_type(basis)
            if count < (2 if bottom_open else 1):
                continue
            layers[t] = []
            for layer, record in enumerate(records[:count]):
                events = record.events[t].copy()
                if layer == 0:
                    events ^= self.carry[t]
                time_weight, space_weight = layer_weights(geom, t, table, record.time_weight[t],
                                                          record.space_weight)
                layers[t].append(Layer(events, time_weight, space_weight))
            shapes[t] = Shape(count, bottom_open, top_open)
        return layers, shapes

    def decode(self, records, final):
        d = self.d
        geom = self.geom
        first = self.head
        found = [set(), set()]
        carry = [np.zeros(geom.n_anc, dtype=np.uint8), np.zeros(geom.n_anc, dtype=np.uint8)]
        stats = {}
        table = self.table_for(self.window_index)
        layers, shapes = self.window_layers(records, final, table)

        # Decode each type once, or in two passes with marks
        passes = None
        if self.correlate:
            passes = decode_correlated(geom, layers, shapes, table.correlated, self.regs["CLUSTER_CAP"])
            if any(p is not None and DECODE_CAPPED in (p.first.status, p.second.status) for p in passes):
                self.lose(LOST_CAPPED)
                return
            results = [None if p is None else p.second for p in passes]
        else:
            results = [None, None]
            for t in (TYPE_X, TYPE_Z):
                if shapes[t] is None:
                    continue
                results[t] = decode_window(geom, t, layers[t], shapes[t], self.regs["CLUSTER_CAP"])
                if results[t].status == DECODE_CAPPED:
                    self.lose(LOST_CAPPED)
                    return

        # Keep the commit region
        for t in (TYPE_X, TYPE_Z):
            if results[t] is None:
                continue
            stats[t] = results[t].stats
            for kind, layer, index in results[t].corrections:
                if final or layer < d:
                    found[t].add((kind, first + layer, index))
                if not final and kind == TIME and layer == d - 1:
                    carry[t][index] ^= 1

        committed = len(records) if final else d
        self.commit_window(first, committed, found, carry, stats, final, records[-1], passes)

    def commit_window(self, first, committed, found, carry, stats, final, last, passes=None):
        result = self.result
        for t in (TYPE_X, TYPE_Z):
            result.windows[t].append((first, committed, found[t]))
            result.carried[t].append(carry[t].copy())
            self.carry[t] = carry[t]
        result.window_stats.append(stats)
        if self.correlate:
            result.correlation.append(passes)
            for t in (TYPE_X, TYPE_Z):
                if passes[t] is not None and passes[t].overflow:
                    self.count("MARK_OVERFLOWS")
        self.window_index += 1

        # Observable changes per round
        for t in (TYPE_X, TYPE_Z):
            basis = 1 - t
            support = set(self.geom.logical_support(basis))
            changes = {}
            for kind, rnd, index in found[t]:
                if kind == SPACE and index in support:
                    changes[rnd] = changes.get(rnd, 0) ^ 1
            for rnd in range(first, first + committed):
                self.running[basis] ^= changes.get(rnd, 0)
                self.observable[basis][rnd] = self.running[basis]
                self.observable[basis].pop(rnd - OBS_HISTORY - 32, None)

        self.commit = first + committed - 1
        result.commit_round = self.commit
        self.head = first + committed
        self.queue = self.queue[committed:]
        self.count("WINDOWS")
        if final:
            self.final_committed = True
            result.done = True
            result.final = (last.basis, last.raw ^ self.observable[last.basis][last.round], last.raw)
            self.irq.add(IRQ_DONE)
        self.answer_pending()

    # Feed-forward

    def request(self, rnd, basis, raw, tag):
        self.count("FF_REQUESTS")
        entry = (rnd, basis, raw, tag)
        if not self.live():
            self.responses.append((tag, 0, FF_LOST))
            return
        self.pending.append(entry)
        self.answer_pending()

    def status_of(self, rnd):
        if self.final_committed and rnd >= self.final_round:
            return FF_INVALID
        if self.commit is None or rnd > self.commit:
            return None
        if rnd + OBS_HISTORY <= self.commit:
            return FF_EXPIRED
        return FF_OK

    def answer_pending(self):
        # Answer in request order, so a waiting head holds the rest
        while self.pending:
            rnd, basis, raw, tag = self.pending[0]
            status = self.status_of(rnd)
            if status is None:
                return
            outcome = raw ^ self.observable[basis][rnd] if status == FF_OK else 0
            self.responses.append((tag, outcome, status))
            self.pending.pop(0)


class InstanceModel:
    """Feeds frames and requests in arrival order and returns the expected results.

    Inputs are kept and replayed in order by results(). A request with
    after_frame=N arrives after the first N frames and before the next one.
    """

    def __init__(self, d, init_basis, regs=None, enable_cycle=0, tables=None, correlate=False):
        self.d = d
        self.init_basis = init_basis
        self.tables = tables
        self.correlate = correlate
        self.regs = dict(DEFAULT_REGS)
        self.regs.update(regs or {})
        self.enable_cycle = enable_cycle
        self.inputs = []
        self.frame_count = 0
        self._results = None

    def _add(self, after_frame, kind, payload):
        slot = self.frame_count if after_frame is None else after_frame
        self.inputs.append((slot, 0 if kind != "frame" else 1, len(self.inputs), kind, payload))
        self._results = None

    def feed_frame(self, words, arrival_cycle, last=None):
        """Add a frame. last lists the word positions with tlast high."""
        if last is None:
            last = [len(words) - 1]
        self._add(self.frame_count, "frame", (list(words), set(last), arrival_cycle))
        self.frame_count += 1

    def feed_frames(self, frames, cycle_of=None):
        for frame in frames:
            cycle = frame.send_cycle + len(frame.words) if cycle_of is None else cycle_of(frame)
            self.feed_frame(frame.words, cycle, frame.last)

    def feed_request(self, round, basis, raw, tag, after_frame=None):
        self._add(after_frame, "request", (round, basis, raw, tag))

    def advance(self, cycle, after_frame=None):
        """Let time pass to cycle with no frame, for the timers."""
        self._add(after_frame, "advance", cycle)

    def disable(self, after_frame=None):
        self._add(after_frame, "disable", None)

    def enable(self, cycle, after_frame=None):
        self._add(after_frame, "enable", cycle)

    def core_reset(self, after_frame=None):
        self._add(after_frame, "reset", None)

    def clear_counters(self, after_frame=None):
        self._add(after_frame, "clear", None)

    def set_tables(self, tables):
        """Tables by window index: None (reset table), one CalTable, a list, or a function."""
        self.tables = tables
        self._results = None

    def recompute(self, generations, tables):
        """Results with window k decoded with tables[generations[k]].

        generations lists the generation that each committed window's marker
        named, in commit order. Windows past the list take its last entry.
        """
        generations = list(generations)

        def lookup(index):
            if not generations:
                return reset_table()
            return tables[generations[min(index, len(generations) - 1)]]

        self.set_tables(lookup)
        return self.results()

    def results(self):
        if self._results is None:
            self._results = self._replay()
        return self._results

    def _replay(self):
        run = _Run(self.d, self.init_basis, self.regs, self.tables, self.correlate)
        run.enable(self.enable_cycle)
        for _, _, _, kind, payload in sorted(self.inputs):
            if kind == "frame":
                words, last, cycle = payload
                run.words(words, last, cycle)
            elif kind == "request":
                run.request(*payload)
            elif kind == "advance":
                run.tick(payload)
            elif kind == "disable":
                run.disable()
            elif kind == "enable":
                run.enable(payload)
            elif kind == "reset":
                run.core_reset()
            elif kind == "clear":
                run.clear_counters()
        return Results(run.experiments, run.responses, dict(run.counters), set(run.irq),
                       set(run.experiments[-1].lost_causes) if run.experiments else set())
