#!/usr/bin/env python3
"""Root table port streams, recorded or random, as vectors with the lane-order reference's results."""

import argparse
import os
import random
import sys

from gen_root import BOUNDARY, EPOCHS, NODE_COUNT, UnionFind

BANKS = 4
BANK_WORDS = NODE_COUNT // BANKS
SCRUB_QUOTA = (BANK_WORDS + EPOCHS - 2) // (EPOCHS - 1)
GAP_LIMIT = 8
CAPS = [3, 8, 20, NODE_COUNT]
CASES = ["random", "same_node", "bank", "queries", "abrupt", "reset", "cap", "load", "prompt"]

# Where each event kind holds the idle flag that the recording saw
IDLE_FIELD = {
    "E": lambda fields: fields[1],
    "K": lambda fields: fields[1],
    "F": lambda fields: fields[0],
    "C": lambda fields: fields[1],
    "S": lambda fields: fields[2],
    "D": lambda fields: fields[0],
}


class StreamError(Exception):
    pass


class Table(UnionFind):
    def __init__(self, cap):
        super().__init__(set(), cap)
        self.load_writes = 0

    def set_defect(self, node):
        if node in self.parent and (self.parent[node] != node or self.size[node] != 1):
            raise StreamError(f"defect write to node {node}, which a union has already reached")
        self.defects.add(node)
        if node in self.parent:
            self.parity[node] = 1
        self.load_writes += 1


# Stream files


def read_stream(path):
    """Events of a stream file as (kind, cycle, fields), and its lane count."""
    events = []
    lanes = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                if len(words) == 3 and words[1] == "lanes":
                    lanes = int(words[2])
                continue
            try:
                events.append((words[0], int(words[1]), [int(word) for word in words[2:]]))
            except (ValueError, IndexError):
                raise StreamError(f"{path}:{number}: malformed line") from None
    if lanes is None:
        raise StreamError(f"{path}: no lanes line")
    if not events or events[-1][0] != "X":
        raise StreamError(f"{path}: the stream does not end in its X line")
    requests = sum(1 for event in events if event[0] == "R")
    if events[-1][2][0] != requests:
        raise StreamError(f"{path}: {requests} requests, the X line says {events[-1][2][0]}")
    return events, lanes


def write_stream(path, events, lanes, title):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"# {title}\n# lanes {lanes}\n")
        for kind, cycle, fields in events:
            handle.write(" ".join([kind, str(cycle)] + [str(field) for field in fields]) + "\n")


# Vectors with expected results


def lane_result(table, entry):
    """Expected fields of one lane: tree, active, capped_odd, root, joined active and inactive."""
    valid, query, u, v, _ = entry
    if not valid:
        return [0, 0, 0, 0, 0, 0]
    if query:
        active, capped_odd, root = table.query(u)
        return [0, active, capped_odd, root, 0, 0]
    tree, joined_active, joined_inactive = table.union(u, v)
    return [int(tree), 0, 0, table.find(u), int(joined_active), int(joined_inactive)]


def convert(events, lanes_in, lanes_out):
    """Vector lines of a stream, and counts of requests."""
    out = []
    table = None
    cap = NODE_COUNT
    previous = None
    window_requests = 0
    previous_cycle = None
    index = 0
    stats = {"requests": 0, "unions": 0, "windows": 0, "aborted": 0, "resets": 0, "cap_changes": 0,
             "late_loads": 0, "prompt_requests": 0}
    hazards = Hazards()
    position = 0

    def gap_to(cycle):
        if previous_cycle is not None and cycle - previous_cycle > 1:
            out.append(f"G {min(cycle - previous_cycle - 1, GAP_LIMIT)}")

    while position < len(events):
        kind, cycle, fields = events[position]
        if kind == "X":
            break
        # Reset with requests in flight, for a number of cycles
        if kind == "Y":
            out.append(f"Y {fields[0] if fields else 4}")
            table = None
            stats["resets"] += 1
            previous = "M"
            previous_cycle = None
            position += 1
            continue

        # Request, split into requests of the bench's lanes
        if kind == "R":
            if table is None:
                raise StreamError(f"cycle {cycle}: request before the first epoch")
            if previous != "R":
                stats["prompt_requests"] += int(previous_cycle is not None and cycle == previous_cycle + 1)
                gap_to(cycle)
            entries = [fields[5 * lane:5 * lane + 5] for lane in range(lanes_in)]
            chunks = [entries[k:k + lanes_out] for k in range(0, lanes_in, lanes_out)]
            kept = [chunk for chunk in chunks if any(entry[0] for entry in chunk)] or chunks[:1]
            for chunk in kept:
                chunk = chunk + [[0, 0, 0, 0, 0]] * (lanes_out - len(chunk))
                words = [f"R {index} {cycle}"]
                hazards.before(table, chunk)
                results = [lane_result(table, entry) for entry in chunk]
                hazards.after(table, chunk, results)
                for entry, result in zip(chunk, results):
                    words.append(" ".join(str(value) for value in entry + result))
                out.append(" ".join(words))
                stats["requests"] += 1
                stats["unions"] += int(any(entry[0] and not entry[1] for entry in chunk))
            index += 1
            previous = "R"
            window_requests += 1
            previous_cycle = cycle
            position += 1
            continue

        # Flush with requests in flight, after a delay in cycles
        if kind == "A":
            out.append(f"A {fields[0]}")
            table = None
            stats["aborted"] += 1
            previous = "M"
            previous_cycle = cycle
            position += 1
            continue

        # Maintenance and settings of one cycle
        bucket = []
        while (position < len(events) and events[position][1] == cycle
               and events[position][0] in "ZEKFCSD"):
            bucket.append(events[position])
            position += 1
        if not bucket:
            raise StreamError(f"cycle {cycle}: unknown event {kind}")
        if previous == "R":
            out.append("I")
        else:
            gap_to(cycle)

        # Wait for idle where the recording saw it
        if any(IDLE_FIELD[kind](fields) for kind, _, fields in bucket if kind != "Z"):
            out.append("I")
        port = {"flush": 0, "clear": (0, 0), "scrub": (0, 0, 0), "set": [(0, 0)] * BANKS}
        for kind, _, fields in bucket:
            if kind == "E":
                out.append(f"E {fields[0]}")
                table = Table(cap)
                window_requests = 0
                hazards.history = []
                stats["windows"] += 1
            elif kind == "K":
                stats["cap_changes"] += int(window_requests > 0 and cap != fields[0])
                cap = fields[0]
                out.append(f"K {cap}")
                if table is not None:
                    table.cap = cap
            elif kind == "F":
                port["flush"] = 1
            elif kind == "C":
                port["clear"] = (1, fields[0])
            elif kind == "S":
                port["scrub"] = (1, fields[0], fields[1])
            elif kind == "D":
                port["set"] = [(fields[1 + 2 * bank], fields[2 + 2 * bank]) for bank in range(BANKS)]
                for valid, node in port["set"]:
                    if valid:
                        if table is None:
                            raise StreamError(f"cycle {cycle}: defect write before the first epoch")
                        stats["late_loads"] += int(window_requests > 0)
                        table.set_defect(node)
        sets = " ".join(f"{valid} {node}" for valid, node in port["set"])
        out.append(f"P {port['flush']} {port['clear'][0]} {port['clear'][1]} "
                   f"{port['scrub'][0]} {port['scrub'][1]} {port['scrub'][2]} {sets}")
        previous = "M"
        previous_cycle = cycle
    out.append("I")
    out.append("X")
    stats.update(hazards.counts)
    return out, stats


class Hazards:
    """Counts of the cases that the reference reaches, request by request."""

    def __init__(self):
        self.history = []
        self.counts = {"tree": 0, "stale_same_node": 0, "same_winner": 0,
                       "same_winner_one_bank": 0, "query_after_union": 0, "capped_odd": 0,
                       "joined_active": 0, "joined_inactive": 0, "lane_merge": 0}
        self.roots = {}

    def before(self, table, chunk):
        if table is None:
            return
        ends = set()
        for valid, query, u, v, _ in chunk:
            if valid:
                ends.update([u] if query else [u, v])
        ends.discard(BOUNDARY)
        self.roots = {x: table.find(x) for x in ends}

        # An end of one of the last two requests whose root a union has moved since
        for _, earlier_roots, _, _, _ in self.history[-2:]:
            if any(x in earlier_roots and earlier_roots[x] != root for x, root in self.roots.items()):
                self.counts["stale_same_node"] += 1
                break

    def after(self, table, chunk, results):
        winners = set()
        banks = set()
        unions = False
        for entry, result in zip(chunk, results):
            valid, query, u, v, _ = entry
            if not valid:
                continue
            if query:
                self.counts["capped_odd"] += result[2]
                continue
            unions = True
            banks.update(n % BANKS for n in (u, v) if n != BOUNDARY)
            if result[0]:
                self.counts["tree"] += 1
                if result[3] in winners:
                    self.counts["lane_merge"] += 1
                winners.add(result[3])
            self.counts["joined_active"] += result[4]
            self.counts["joined_inactive"] += result[5]
        queries = any(entry[0] for entry in chunk) and not unions
        if self.history:
            _, _, last_winners, last_banks, last_unions = self.history[-1]
            if winners & last_winners - {BOUNDARY}:
                self.counts["same_winner"] += 1
                if len(banks | last_banks) == 1:
                    self.counts["same_winner_one_bank"] += 1
            if queries and last_unions:
                self.counts["query_after_union"] += 1
        self.history.append((set(self.roots), dict(self.roots), winners, banks, unions))
        self.history = self.history[-3:]


# Random streams


class Builder:
    def __init__(self, rng, lanes):
        self.rng = rng
        self.lanes = lanes
        self.events = []
        self.cycle = 0
        self.epoch = 0
        self.scrub_pointer = 0
        self.requests = 0

    def add(self, kind, *fields, step=1):
        self.events.append((kind, self.cycle, list(fields)))
        self.cycle += step

    def start(self):
        self.epoch = 0
        self.events.append(("Z", self.cycle, []))
        self.events.append(("E", self.cycle, [0, 1]))
        self.events.append(("K", self.cycle, [NODE_COUNT, 1]))
        self.cycle += 1
        for word in range(BANK_WORDS // 2):
            self.events.append(("F", self.cycle, [1]))
            self.add("C", word, 1)
        self.add("F", 1)

    def window(self, cap, defects, abrupt_before, gap):
        if not abrupt_before:
            self.add("F", 1)
        # The epoch changes in the cycle after a flush in flight, without waiting for idle
        idle = 0 if abrupt_before else 1
        self.epoch = (self.epoch + 1) % EPOCHS
        self.events.append(("E", self.cycle, [self.epoch, idle]))
        self.add("K", cap, idle)
        for _ in range(SCRUB_QUOTA):
            self.add("S", self.scrub_pointer, self.epoch, 0)
            self.scrub_pointer = (self.scrub_pointer + 1) % BANK_WORDS
        by_bank = [sorted(n for n in defects if n % BANKS == bank) for bank in range(BANKS)]
        while any(by_bank):
            fields = [1]
            for bank in range(BANKS):
                if by_bank[bank]:
                    fields += [1, by_bank[bank].pop(0)]
                else:
                    fields += [0, 0]
            self.add("D", *fields)
        self.cycle += gap

    def cap(self, cap):
        self.add("K", cap, 1)

    def load(self, nodes):
        by_bank = [[n for n in nodes if n % BANKS == bank] for bank in range(BANKS)]
        while any(by_bank):
            fields = [1]
            for bank in range(BANKS):
                fields += [1, by_bank[bank].pop()] if by_bank[bank] else [0, 0]
            self.add("D", *fields)

    def request(self, group):
        fields = []
        for entry in group:
            if entry is None:
                fields += [0, 0, self.rng.randrange(NODE_COUNT), 0, 0]
            else:
                query, u, v, slot = entry
                fields += [1, query, u, v, slot]
        self.add("R", *fields)
        self.requests += 1

    def abort(self, delay):
        self.add("A", delay)

    def reset(self, length):
        self.add("Y", length)
        self.start()

    def finish(self):
        self.add("X", self.requests)


def pick_pair(rng, pool, near):
    near = [n for n in near if n != BOUNDARY]
    u = rng.choice(near) if near and rng.random() < 0.7 else rng.choice(pool)
    v = rng.choice(near) if near and rng.random() < 0.4 else rng.choice(pool)
    if rng.random() < 0.06:
        v = BOUNDARY
    while v == u:
        v = rng.choice(pool)
    return u, v


def random_requests(rng, lanes, pool, count, query_rate=0.2):
    groups = []
    for _ in range(count):
        group = []
        for _ in range(lanes):
            if rng.random() < 0.12:
                group.append(None)
                continue
            u, v = pick_pair(rng, pool, [])
            if rng.random() < query_rate:
                group.append((1, u, 0, 0))
            else:
                group.append((0, u, v, rng.randrange(7)))
        groups.append(group)
    return groups


def same_node_requests(rng, lanes, pool, count):
    """Ends of each request taken from the last two, while their roots lose unions."""
    groups = []
    recent = []
    while len(groups) < count:
        if rng.random() < 0.25 and len(pool) >= 10:
            # The root of x loses to a larger cluster, then unrelated requests, then two walks of x
            x, x2, r, w1, w2, w3, y1, y2, z1, z2 = rng.sample(pool, 10)
            steps = [[(0, x, r, 0)], [(0, x2, x, 1)], [(0, w1, w2, 2)], [(0, w3, w1, 3)],
                     [(0, rng.choice([w1, w2, w3]), w3, 4)], [(0, z1, w1, 6)],
                     [(0, w2, rng.choice([r, x, x2]), 5)]]
            steps += [[(0, z1, z2, 6)]] * rng.randrange(0, 3)
            end = rng.choice([x, x2])
            steps += [[(0, end, y1, 1)], [(0, end, y2, 2)], [(1, end, 0, 0)]]
            for step in steps:
                groups.append(step + [None] * (lanes - 1))
            recent = [x, x2, r, w1, y1, y2]
            continue
        if rng.random() < 0.3 and len(pool) >= 6:
            # A root loses to a larger cluster, then two requests walk one end of it
            x, r, w1, w2, y1, y2 = rng.sample(pool, 6)
            steps = [[(0, w1, w2, 1)], [(0, r, w1, 2)], [(0, x, r, 3)], [(0, x, y1, 4)],
                     [(0, x, y2, 5)], [(1, x, 0, 0)]]
            for step in steps:
                step = step + [None] * (lanes - 1)
                if lanes > 1 and rng.random() < 0.5:
                    u, v = pick_pair(rng, pool, [x, r, w1])
                    step[rng.randrange(1, lanes)] = (0, u, v, 6)
                groups.append(step)
            recent = [x, r, w1, y1, y2]
            continue
        group = []
        ends = []
        for _ in range(lanes):
            if rng.random() < 0.1:
                group.append(None)
                continue
            u, v = pick_pair(rng, pool, recent)
            if rng.random() < 0.1:
                group.append((1, u, 0, 0))
            else:
                group.append((0, u, v, rng.randrange(7)))
            ends += [u, v]
        groups.append(group)
        recent = (ends + recent)[:2 * lanes + 2]
    return groups[:count]


def bank_requests(rng, lanes, nodes, count):
    """One large cluster wins back to back, every end in one bank."""
    bank = rng.randrange(BANKS)
    members = [n for n in nodes if n % BANKS == bank]
    rng.shuffle(members)
    core = members[:20]
    fresh = members[20:]
    groups = []

    # Build the large cluster first
    for k in range(1, len(core), lanes):
        group = []
        for lane in range(lanes):
            if k + lane < len(core):
                group.append((0, core[k + lane], core[rng.randrange(k + lane)], lane))
            else:
                group.append(None)
        groups.append(group)

    # Pairs that join it two at a time
    pairs = []
    while len(fresh) >= 2 and len(pairs) < 8:
        a, b = fresh.pop(), fresh.pop()
        pairs.append(a)
        groups.append([(0, a, b, 1)] + [None] * (lanes - 1))

    # Back to back joins into the large cluster
    while len(groups) < count:
        group = []
        for _ in range(lanes):
            roll = rng.random()
            if roll < 0.1:
                group.append(None)
            elif roll < 0.2:
                group.append((1, rng.choice(core), 0, 0))
            elif roll < 0.4 and pairs:
                group.append((0, pairs.pop(), rng.choice(core), 2))
            elif fresh:
                group.append((0, rng.choice(core[:3]), fresh.pop(), 3))
            else:
                group.append((0, rng.choice(core), rng.choice(members), 4))
        groups.append(group)
    return groups[:count]


def query_requests(rng, lanes, pool, count):
    """Activity queries of every end right after the unions that joined them."""
    groups = []
    while len(groups) < count:
        ends = []
        for _ in range(rng.randrange(1, 4)):
            group = []
            for _ in range(lanes):
                u, v = pick_pair(rng, pool, ends)
                group.append((0, u, v, rng.randrange(7)))
                ends += [u, v]
            groups.append(group)
        ends = [n for n in dict.fromkeys(ends) if n != BOUNDARY]
        for k in range(0, len(ends), lanes):
            chunk = ends[k:k + lanes]
            groups.append([(1, n, 0, 0) for n in chunk] + [None] * (lanes - len(chunk)))
    return groups[:count]


def load_requests(rng, lanes, pool, count, builder):
    """Queries of lone nodes, defect writes to some of them while idle, and the same queries again."""
    groups = []
    lone = list(pool)
    rng.shuffle(lone)
    while len(groups) < count and len(lone) >= 2 * lanes + 2:
        nodes = [lone.pop() for _ in range(lanes)]
        queries = [(1, n, 0, 0) for n in nodes]
        loaded = [n for n in nodes if rng.random() < 0.5] or nodes[:1]
        groups += [queries, ("load", loaded), queries]
        u, v = lone.pop(), lone.pop()
        groups += [[(0, u, v, 1)] + [None] * (lanes - 1), [(1, u, 0, 0)] + [None] * (lanes - 1)]
        groups.append(("load", [rng.choice(lone)]))
        groups.append([(1, u, 0, 0)] + [None] * (lanes - 1))
    return groups


def random_stream(options, rng):
    builder = Builder(rng, options.lanes)
    builder.start()
    cases = options.cases
    pool = None
    abrupt_before = False
    for window in range(options.windows):
        case = cases[window % len(cases)]
        if not abrupt_before:
            size = rng.choice([12, 24, 48, 120])
            pool = rng.sample(range(NODE_COUNT), size)
        cap = rng.choice(CAPS)
        defects = set(n for n in pool if rng.random() < 0.4)
        count = options.requests
        if case == "same_node":
            groups = same_node_requests(rng, options.lanes, pool, count)
        elif case == "bank":
            nodes = rng.sample(range(NODE_COUNT), 400)
            defects = set(n for n in nodes if rng.random() < 0.3)
            groups = bank_requests(rng, options.lanes, nodes, count)
        elif case == "queries":
            groups = query_requests(rng, options.lanes, pool, count)
        elif case == "load":
            defects = set()
            groups = load_requests(rng, options.lanes, pool, count, builder)
        else:
            groups = random_requests(rng, options.lanes, pool, count)
        # Only the prompt case sends a request in the first cycle after the maintenance
        if case == "prompt":
            if window == 0 or rng.random() < 0.5:
                defects = set()
            first = pool[:options.lanes]
            if window == 0 or rng.random() < 0.5:
                groups[0] = [(1, n, 0, 0) for n in first]
            gap = 0
        else:
            gap = rng.randrange(1, 4)
        builder.window(cap, defects, abrupt_before, gap)
        for group in groups:
            # Change the cap between requests, once the table is idle
            if case == "cap" and rng.random() < 0.08:
                builder.cap(rng.choice(CAPS[:3]))
            if group[0] == "load":
                builder.load(group[1])
            else:
                builder.request(group)
        abrupt_before = case == "abrupt"
        if abrupt_before:
            builder.abort(rng.randrange(0, 7))
        elif case == "reset":
            builder.reset(rng.randrange(1, 5))
    builder.finish()
    return builder.events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--stream", help="a recorded stream file to replay")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=20)
    parser.add_argument("--requests", type=int, default=80)
    parser.add_argument("--cases", nargs="+", choices=CASES, default=CASES)
    parser.add_argument("--stream-out", help="also write the random stream")
    parser.add_argument("--out", default="vectors.txt")
    options = parser.parse_args()

    try:
        if options.stream:
            print(f"gen_root_stream: reading {options.stream}", flush=True)
            events, lanes_in = read_stream(options.stream)
        else:
            rng = random.Random(options.seed)
            events = random_stream(options, rng)
            lanes_in = options.lanes
            if options.stream_out:
                write_stream(options.stream_out, events, lanes_in,
                             f"Random root table stream, seed {options.seed}")
        if options.lanes < lanes_in and lanes_in % options.lanes:
            raise StreamError(f"{lanes_in} lanes do not split into {options.lanes}")
        lines, stats = convert(events, lanes_in, options.lanes)
    except StreamError as error:
        print(f"gen_root_stream: FAIL: {error}")
        return 1
    with open(options.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen_root_stream: {stats['windows']} epochs, {stats['requests']} requests "
          f"({stats['unions']} with unions, {stats['prompt_requests']} in the first cycle after "
          f"maintenance), {stats['aborted']} flushes and "
          f"{stats['resets']} resets in flight, {stats['cap_changes']} cap changes, "
          f"{options.lanes} lanes, written to {options.out}", flush=True)
    print("gen_root_stream: cases reached: "
          + ", ".join(f"{name} {stats[name]}" for name in Hazards().counts), flush=True)

    # Fail a random stream that misses a case it was asked for
    if not options.stream:
        wanted = {"same_node": "stale_same_node", "bank": "same_winner_one_bank",
                  "queries": "query_after_union", "abrupt": "aborted", "random": "tree",
                  "reset": "resets", "cap": "cap_changes", "load": "late_loads",
                  "prompt": "prompt_requests"}
        missed = [case for case in options.cases if case in wanted and stats[wanted[case]] == 0]
        if missed:
            print(f"gen_root_stream: FAIL: no {', '.join(wanted[case] for case in missed)} "
                  "in the stream")
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
