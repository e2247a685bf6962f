#!/usr/bin/env python3
"""Random union and activity streams for the root table, with expected results."""

import argparse
import random

BOUNDARY = 0x580
NODE_COUNT = 1408
EPOCHS = 8


class UnionFind:
    def __init__(self, defects, cap):
        self.parent = {}
        self.size = {}
        self.parity = {}
        self.capped = {}
        self.defects = defects
        self.cap = cap

    def find(self, n):
        if n not in self.parent:
            self.parent[n] = n
            self.size[n] = 1
            self.parity[n] = 1 if n in self.defects else 0
            self.capped[n] = False
        while self.parent[n] != n:
            n = self.parent[n]
        return n

    def classes(self, r):
        """Whether a cluster is active, and whether it is inactive but not B or a lone node."""
        if r == BOUNDARY:
            return False, False
        active = self.parity[r] == 1 and not self.capped[r]
        lone = self.size[r] == 1 and self.parity[r] == 0 and not self.capped[r]
        return active, not active and not lone

    def union(self, u, v):
        """Join the clusters of u and v; return whether they differed and the classes joined."""
        ru, rv = self.find(u), self.find(v)
        if ru == rv:
            return False, False, False
        active_u, inactive_u = self.classes(ru)
        active_v, inactive_v = self.classes(rv)
        if rv == BOUNDARY:
            ru, rv = rv, ru
        elif ru != BOUNDARY:
            if self.size[rv] > self.size[ru] or (self.size[rv] == self.size[ru] and rv < ru):
                ru, rv = rv, ru
        self.parent[rv] = ru
        self.size[ru] += self.size[rv]
        self.parity[ru] ^= self.parity[rv]
        self.capped[ru] = ru != BOUNDARY and self.size[ru] > self.cap
        return True, active_u or active_v, inactive_u or inactive_v

    def query(self, n):
        r = self.find(n)
        odd = self.parity[r] == 1 and r != BOUNDARY
        return int(odd and not self.capped[r]), int(odd and self.capped[r]), r


def random_group(rng, lanes, pool, query_rate):
    group = []
    for _ in range(lanes):
        if rng.random() < 0.15:
            group.append(None)
            continue
        u = rng.choice(pool)
        if rng.random() < query_rate:
            group.append((1, u, 0, 0))
            continue
        v = BOUNDARY if rng.random() < 0.08 else rng.choice(pool)
        while v == u:
            v = rng.choice(pool)
        group.append((0, u, v, rng.randrange(7)))
    return group


def directed_groups(lanes, pool):
    """Several lanes that meet on one root in the same group."""
    a, b, c, d, e = pool[:5]
    groups = []
    for shift in range(2):
        base = [(0, a, b, 0), (0, c, b, 1), (0, d, a, 2), (0, e, c, 3)]
        groups.append(base[shift:] + base[:shift])
    groups.append([(0, a, c, 4), (0, b, d, 5), (1, e, 0, 0), (0, e, BOUNDARY, 6)])
    groups.append([(1, a, 0, 0), (0, a, e, 0), (1, b, 0, 0), (1, e, 0, 0)])
    return [group[:lanes] + [None] * (lanes - len(group[:lanes])) for group in groups]


def chained_groups(lanes, pool):
    """Groups back to back, each joining roots that the unions of the group before changed."""
    a, b, c, d, e, f, g, h = pool[:8]
    groups = [
        [(0, a, b, 0), (0, c, d, 1), (0, e, f, 2), (0, g, h, 3)],
        # the last lanes of the group before made e and g roots or losers
        [(0, f, g, 0), (0, h, b, 1), (1, e, 0, 0), (0, d, a, 2)],
        # every lane meets the cluster that the group before grew
        [(1, a, 0, 0), (0, c, e, 3), (0, g, BOUNDARY, 4), (1, h, 0, 0)],
        [(0, b, c, 5), (1, d, 0, 0), (0, f, a, 6), (1, g, 0, 0)],
    ]
    # a cluster that wins in one group and loses in the next, then a tie on size
    groups.append([(0, pool[8 % len(pool)], a, 0), (0, a, b, 1), None, None])
    groups.append([(0, b, pool[9 % len(pool)], 2), (0, pool[10 % len(pool)], b, 3), None, None])
    return [group[:lanes] + [None] * (lanes - len(group[:lanes])) for group in groups]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--windows", type=int, default=12)
    parser.add_argument("--groups", type=int, default=300)
    parser.add_argument("--out", default="vectors.txt")
    options = parser.parse_args()
    rng = random.Random(options.seed)

    lines = []
    total = 0
    for window in range(options.windows):
        epoch = (window + 1) % EPOCHS
        pool_size = rng.choice([6, 12, 40, 200])
        pool = rng.sample(range(NODE_COUNT), pool_size)
        cap = rng.choice([3, 8, 1408])
        defects = set(n for n in pool if rng.random() < 0.4)
        lines.append(f"W {epoch} {cap} {len(defects)}")
        for n in sorted(defects):
            lines.append(f"S {n}")
        uf = UnionFind(defects, cap)
        groups = directed_groups(options.lanes, pool) if pool_size >= 5 else []
        groups += chained_groups(options.lanes, pool) if pool_size >= 8 else []
        groups += [random_group(rng, options.lanes, pool, 0.25) for _ in range(options.groups)]
        for group in groups:
            fields = []
            expected = []
            for lane in group:
                if lane is None:
                    fields.append("0 0 0 0 0")
                    expected.append("0 0 0 0 0 0 0")
                    continue
                query, u, v, slot = lane
                fields.append(f"1 {query} {u} {v} {slot}")
                if query:
                    active, capped_odd, root = uf.query(u)
                    expected.append(f"1 0 {active} {capped_odd} {root} 0 0")
                else:
                    tree, joined_active, joined_inactive = uf.union(u, v)
                    expected.append(f"1 {int(tree)} 0 0 {uf.find(u)} {int(joined_active)} "
                                    f"{int(joined_inactive)}")
            lines.append("R " + " ".join(fields))
            lines.append("E " + " ".join(expected))
            total += 1
    lines.append("X")
    with open(options.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen_root: {options.windows} windows, {total} groups on {options.lanes} lanes")


if __name__ == "__main__":
    main()
