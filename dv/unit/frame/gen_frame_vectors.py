#!/usr/bin/env python3
"""Frame tracker vectors: committed windows, feed-forward requests and their allowed answers."""

import argparse
import random

from ambmodel import BASIS_X, BASIS_Z
from ambmodel.geometry import Geometry

SPACE = 0
TIME = 1

OK = 0
LOST = 1
EXPIRED = 2
INVALID = 3

HISTORY = 256
FIFO_DEPTH = 16
MAX_LAYERS = 22


class Request:
    def __init__(self, rnd, basis, raw, tag):
        self.round = rnd
        self.basis = basis
        self.raw = raw
        self.tag = tag
        self.allowed = set()
        self.outcome = 0
        self.decided = False
        self.c_low = None


class Model:
    """Feed-forward table of the specification, evaluated over the range of possible answer times."""

    def __init__(self, rng):
        self.rng = rng
        self.ops = []
        self.requests = []
        self.open = []
        self.answered = 0
        self.enabled = False
        self.lost = False
        self.tag = 0
        self.d = 3
        self.geom = Geometry(3)
        self.new_experiment()

    def new_experiment(self):
        self.committed = -1
        self.settled = -1
        self.final_done = False
        self.final_round = None
        self.parity = [0, 0]
        self.observable = {}

    # Configuration and instance state

    def distance(self, d):
        assert not self.enabled
        self.d = d
        self.geom = Geometry(d)
        self.ops.append(f"x {d}")

    def enable(self):
        self.sync()
        self.enabled = True
        self.lost = False
        self.new_experiment()
        self.ops.append("enable")

    def disable(self):
        self.sync()
        self.settle_open(lost=True)
        self.enabled = False
        self.lost = False
        self.ops.append("disable")

    def patch_lost(self):
        self.sync()
        self.settle_open(lost=True)
        self.lost = True
        self.ops.append("lost")

    def reset(self):
        """Core reset: every decidable request is drained first, the rest are discarded."""
        self.drain()
        self.sync()
        self.open = []
        self.enabled = False
        self.lost = False
        self.ops.append("reset")

    def sync(self):
        self.ops.append("sync")

    def idle(self, cycles):
        self.ops.append(f"idle {cycles}")

    # Windows

    def window(self, count, final=False, basis=BASIS_Z, raw=0, settle=True, entries=None):
        assert self.enabled and not self.lost
        d = self.d
        first = self.committed + 1
        traces = [[], []]
        for t in range(2):
            total = entries if entries is not None else self.rng.randint(0, 3 * d)
            for _ in range(total):
                layer = self.rng.randrange(count)
                if self.rng.random() < 0.25:
                    traces[t].append((TIME, first + layer, self.rng.randrange(self.geom.n_anc)))
                elif self.rng.random() < 0.5:
                    support = self.geom.logical_support(BASIS_X if t == 0 else BASIS_Z)
                    traces[t].append((SPACE, first + layer, self.rng.choice(support)))
                else:
                    traces[t].append((SPACE, first + layer, self.rng.randrange(self.geom.n_data)))

        # Observables per round: X trace moves O_X on column 0, Z trace moves O_Z on row 0
        for rnd in range(first, first + count):
            for t in range(2):
                support = self.geom.logical_support(BASIS_X if t == 0 else BASIS_Z)
                for kind, entry_round, index in traces[t]:
                    if kind == SPACE and entry_round == rnd and index in support:
                        self.parity[t] ^= 1
            self.observable[rnd] = (self.parity[0], self.parity[1])
        self.committed = first + count - 1
        final_round = first + count - 1
        if final:
            self.final_done = True
            self.final_round = final_round
            self.final_basis = basis
            self.final_raw = raw
        if settle:
            self.settled = self.committed

        self.ops.append(f"w {first} {count} {int(final)} {final_round} {basis} {raw} {int(settle)} "
                        f"{len(traces[0])} {len(traces[1])}")
        for t in range(2):
            for kind, rnd, index in traces[t]:
                self.ops.append(f"e {kind} {rnd} {index}")

        # Requests waiting for these rounds become decidable
        for request in self.open:
            if request.c_low is None and self.decidable(request):
                request.c_low = request.round if request.round <= self.committed else self.committed

    def final_outcome(self):
        b = self.final_basis
        obs = self.observable[self.final_round][0 if b == BASIS_X else 1]
        self.ops.append(f"final {b} {self.final_raw} {self.final_raw ^ obs}")

    def no_final(self):
        self.ops.append("nofinal")

    # Requests

    def decidable(self, request):
        if self.final_done and request.round >= self.final_round:
            return True
        return request.round <= self.committed

    def request(self, rnd, basis=None, raw=None):
        if basis is None:
            basis = self.rng.randint(0, 1)
        if raw is None:
            raw = self.rng.randint(0, 1)
        request = Request(rnd, basis, raw, self.tag)
        self.tag = (self.tag + 1) % 256
        self.requests.append(request)
        if not self.enabled or self.lost:
            request.allowed = {LOST}
            request.decided = True
            self.answered += 1
        else:
            if self.decidable(request):
                request.c_low = max(self.settled, min(rnd, self.committed))
                if self.final_done and rnd >= self.final_round:
                    request.c_low = self.committed
            self.open.append(request)
        self.ops.append(f"q {rnd} {basis} {raw} {request.tag} @{len(self.requests) - 1}")
        return request

    def resolve(self, request, c_high, lost):
        allowed = set()
        if request.c_low is not None:
            if self.final_done and request.round >= self.final_round:
                allowed.add(INVALID)
            else:
                if request.round + HISTORY <= request.c_low:
                    allowed.add(EXPIRED)
                elif request.round + HISTORY > c_high:
                    allowed.add(OK)
                else:
                    allowed |= {OK, EXPIRED}
                if OK in allowed:
                    obs = self.observable[request.round][0 if request.basis == BASIS_X else 1]
                    request.outcome = request.raw ^ obs
        if lost:
            allowed.add(LOST)
        request.allowed = allowed
        request.decided = True
        self.answered += 1

    def ordered_low(self):
        """Answers leave in order, so a request is decided no earlier than those ahead of it."""
        running = -1
        for request in self.open:
            if request.c_low is None:
                break
            running = max(running, request.c_low)
            request.c_low = running

    def settle_open(self, lost):
        self.ordered_low()
        for request in self.open:
            self.resolve(request, self.committed, lost)
        self.open = []

    def drain(self):
        """Wait for every request that can be answered now."""
        self.ordered_low()
        waiting = []
        for request in self.open:
            if request.c_low is not None and not waiting:
                self.resolve(request, self.committed, False)
            else:
                waiting.append(request)
        self.open = waiting
        self.ops.append("free")
        self.ops.append(f"drain {self.answered}")

    def hold(self):
        self.ops.append("hold")

    def free(self):
        self.ops.append("free")

    def full(self):
        self.ops.append("full")

    def write(self, path):
        with open(path, "w", encoding="ascii") as handle:
            handle.write(f"requests {len(self.requests)}\n")
            for request in self.requests:
                mask = sum(1 << status for status in request.allowed)
                handle.write(f"{mask} {request.outcome}\n")
            handle.write(f"ops {sum(1 for op in self.ops if not op.startswith('e '))}\n")
            for op in self.ops:
                handle.write(op.split(" @")[0] + "\n")


def committed_request(m, spread=40):
    low = max(0, m.committed - spread)
    return m.request(m.rng.randint(low, m.committed))


def scenario_basic(m, rng, d, final_basis):
    m.distance(d)
    m.request(0)
    m.enable()
    m.no_final()
    m.request(0)
    m.request(d + 1)
    for k in range(30):
        m.window(d, settle=rng.random() < 0.7)
        for _ in range(rng.randint(0, 4)):
            pick = rng.random()
            if pick < 0.5:
                committed_request(m)
            elif pick < 0.8:
                m.request(m.committed + rng.randint(1, 3 * d))
            else:
                m.request(m.committed)
        if rng.random() < 0.3:
            m.drain()
    pending_beyond = [m.request(m.committed + 2 * d + k) for k in range(3)]
    count = rng.randint(d + 1, 2 * d)
    m.window(count, final=True, basis=final_basis, raw=rng.randint(0, 1))
    final_round = m.final_round
    m.request(final_round)
    m.request(final_round - 1)
    m.request(final_round + 5)
    m.drain()
    m.final_outcome()
    assert all(r.allowed == {INVALID} for r in pending_beyond if r.round >= final_round)
    m.disable()
    m.final_outcome()


def scenario_expire(m, rng):
    m.distance(3)
    m.enable()
    for k in range(110):
        m.window(3, entries=rng.randint(0, 4))
        if k % 10 == 9:
            committed_request(m, spread=20)
    m.drain()

    # Exactly at the history's edge, with no commit before the answers
    m.hold()
    top = m.committed
    for offset in (0, 1, 254, 255, 256, 257, 300):
        m.request(top - offset, basis=offset % 2)
    m.free()
    m.drain()

    # Waiting requests answered as their windows commit, while older ones expire
    future = [m.request(m.committed + k) for k in (1, 2, 5, 9)]
    old = m.request(m.committed - 250)
    for _ in range(4):
        m.window(3)
    m.drain()
    assert all(r.allowed == {OK} for r in future)
    assert old.allowed == {EXPIRED}
    m.window(4, final=True, basis=BASIS_X, raw=1)
    m.request(m.final_round)
    m.request(m.final_round - 200)
    m.drain()
    m.final_outcome()
    m.disable()


def scenario_lost(m, rng):
    m.distance(5)
    m.enable()
    for _ in range(6):
        m.window(5)
    m.drain()

    # FIFO of 16 with the response side stalled
    m.hold()
    for _ in range(20):
        committed_request(m)
    m.full()
    m.free()
    m.drain()

    # Disable with answers owed, requests while disabled, enable before they drain
    m.hold()
    for k in range(6):
        m.request(m.committed + 1 + k)
    committed_request(m)
    m.disable()
    for _ in range(3):
        m.request(rng.randint(0, 40))
    m.enable()
    m.request(0)
    m.request(2)
    m.free()
    m.window(5)
    m.drain()

    # Patch lost answers pending and new requests
    for _ in range(3):
        m.window(5)
    m.drain()
    m.request(m.committed + 3)
    m.request(m.committed + 20)
    m.patch_lost()
    m.request(0)
    m.request(m.committed)
    m.drain()
    m.disable()
    m.request(1)
    m.drain()

    # Final outcome in the Z basis after a new start
    m.enable()
    m.no_final()
    for _ in range(3):
        m.window(5)
    m.window(7, final=True, basis=BASIS_Z, raw=0)
    m.request(m.final_round + 1)
    m.drain()
    m.final_outcome()
    m.disable()


def scenario_reset(m, rng):
    m.distance(3)
    m.enable()
    for _ in range(10):
        m.window(3)
    m.request(m.committed - 4)
    m.request(m.committed + 6)
    m.request(m.committed + 7)
    m.reset()
    m.request(0)
    m.request(5)
    m.drain()
    m.distance(7)
    m.enable()
    m.request(3)
    for _ in range(4):
        m.window(7)
    m.drain()
    m.window(10, final=True, basis=BASIS_Z, raw=1)
    m.drain()
    m.final_outcome()
    m.request(m.final_round + 1)
    m.reset()
    m.request(9)
    m.drain()


def scenario_random(m, rng):
    for experiment in range(4):
        d = rng.choice((3, 5, 7, 9, 11))
        m.distance(d)
        m.enable()
        windows = rng.randint(5, 40)
        for _ in range(windows):
            m.window(d, settle=rng.random() < 0.6)
            for _ in range(rng.randint(0, 3)):
                if m.committed >= 0 and rng.random() < 0.6:
                    committed_request(m, spread=rng.choice((5, 60, 300)))
                else:
                    m.request(m.committed + rng.randint(1, 2 * d))
            if rng.random() < 0.2:
                m.drain()
            if rng.random() < 0.05:
                m.hold()
            elif rng.random() < 0.2:
                m.free()
        m.free()
        if experiment % 2 == 0:
            m.window(rng.randint(d + 1, 2 * d), final=True, basis=rng.randint(0, 1),
                     raw=rng.randint(0, 1))
            m.request(m.final_round + rng.randint(0, 3))
            m.drain()
            m.final_outcome()
        else:
            m.request(m.committed + 2)
            if rng.random() < 0.5:
                m.patch_lost()
        m.disable()
        m.drain()


def scenario_final_small(m, rng):
    # The final window is window 0 with one to three rounds
    for d in (3, 11):
        m.distance(d)
        for final_round in (0, 1, 2):
            for basis in (BASIS_Z, BASIS_X):
                m.enable()
                m.no_final()
                early = [m.request(rnd) for rnd in range(final_round + 3)]
                m.window(final_round + 1, final=True, basis=basis, raw=rng.randint(0, 1),
                         entries=rng.randint(0, 2 * d))
                for rnd in range(final_round + 2):
                    m.request(rnd)
                m.drain()
                m.final_outcome()
                assert all(r.allowed == {INVALID} for r in early if r.round >= final_round)
                m.disable()
                m.drain()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="frame_vectors.txt")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    m = Model(rng)
    if args.scenario == "basic":
        scenario_basic(m, rng, 5, BASIS_Z)
        scenario_basic(m, rng, 11, BASIS_X)
    elif args.scenario == "expire":
        scenario_expire(m, rng)
    elif args.scenario == "lost":
        scenario_lost(m, rng)
    elif args.scenario == "reset":
        scenario_reset(m, rng)
    elif args.scenario == "random":
        scenario_random(m, rng)
    elif args.scenario == "final_small":
        scenario_final_small(m, rng)
    else:
        raise SystemExit(f"unknown scenario {args.scenario}")
    m.write(args.out)
    windows = sum(1 for op in m.ops if op.startswith("w "))
    statuses = {}
    for request in m.requests:
        for status in request.allowed:
            statuses[status] = statuses.get(status, 0) + 1
    print(f"frame vectors: scenario {args.scenario}, {windows} windows, {len(m.requests)} requests, "
          f"allowed statuses {dict(sorted(statuses.items()))}, written to {args.out}")


if __name__ == "__main__":
    main()
