#!/usr/bin/env python3
# Syndrome queue test vectors

import argparse
import os
import random
from collections import deque

CAPACITY = 256
MAX_ANC = 60
MAX_DATA = 121
WEIGHT_W = 2
STATUS_NORMAL = 0
STATUS_ERASED = 1
STATUS_FINAL = 2
SETTLE = 8
MAX_RELEASE = 22


class QueueReference:
    """Queue rules of the interface specification: release first, then the arrival."""

    def __init__(self):
        self.held = deque()
        self.overflows = 0

    def cycle(self, release=0, record=None):
        for _ in range(release):
            self.held.popleft()
        if record is not None:
            if len(self.held) >= CAPACITY:
                self.overflows += 1
            else:
                self.held.append(record)


class Scenario:
    def __init__(self, seed):
        self.random = random.Random(seed)
        self.ref = QueueReference()
        self.lines = []
        self.reads = []
        self.serial = 0

    def record(self, status=None):
        if status is None:
            status = self.random.choice((STATUS_NORMAL, STATUS_NORMAL, STATUS_ERASED))
        self.serial += 1
        bits = self.random.getrandbits
        record = {
            "status": status,
            "basis": bits(1) if status == STATUS_FINAL else 0,
            "raw_x": 0,
            "raw_z": 0,
            "events_x": bits(MAX_ANC),
            "events_z": bits(MAX_ANC),
            "weight_x": bits(MAX_ANC * WEIGHT_W),
            "weight_z": bits(MAX_ANC * WEIGHT_W),
            "leak": bits(MAX_DATA),
            "erase": bits(MAX_DATA),
        }
        if status == STATUS_FINAL:
            record["raw_x" if record["basis"] else "raw_z"] = bits(1)
        return record

    @staticmethod
    def fields(record):
        return "{status} {basis} {raw_x} {raw_z} {events_x:x} {events_z:x} {weight_x:x} " \
               "{weight_z:x} {leak:x} {erase:x}".format(**record)

    def cycle(self, write=None, read=None, release=0):
        """One cycle of queue traffic, the read seeing the records held at its start."""
        if read is not None:
            self.reads.append(self.ref.held[read])
        self.ref.cycle(release, write)
        line = f"c {read if read is not None else '-'} {release}"
        if write is not None:
            line += " " + self.fields(write)
        self.lines.append(line)

    def idle(self, cycles=SETTLE):
        self.lines.append(f"idle {cycles}")

    def check(self):
        """Let buffered writes reach the RAM, then check the depth and the newest flag."""
        self.idle()
        newest = int(bool(self.ref.held) and self.ref.held[-1]["status"] == STATUS_FINAL)
        self.lines.append(f"depth {len(self.ref.held)} {newest}")

    def start(self):
        self.lines.append("start")
        self.ref.held.clear()

    def stop(self):
        self.lines.append("stop")
        self.ref.held.clear()

    def read_all(self):
        for offset in range(len(self.ref.held)):
            self.cycle(read=offset)

    def write(self, folder):
        self.idle()
        self.lines.append(f"overflows {self.ref.overflows}")
        self.lines.append("end")
        with open(os.path.join(folder, "stim.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(folder, "expect.txt"), "w", encoding="utf-8") as handle:
            for record in self.reads:
                handle.write(self.fields(record) + "\n")
        print(f"gen: {len(self.lines)} commands, {len(self.reads)} reads, "
              f"{self.ref.overflows} overflows")


# Scenarios


def scenario_fill(seed):
    s = Scenario(seed)
    s.start()

    # Fill to the capacity, checking the depth after each write
    for _ in range(CAPACITY):
        s.cycle(write=s.record())
        s.idle(3)
        s.lines.append(f"depth {len(s.ref.held)} -")
    s.check()
    s.read_all()

    # One more is an overflow, unless a release comes in the same cycle
    s.cycle(write=s.record())
    s.check()
    s.cycle(write=s.record(), release=3)
    s.check()
    s.cycle(write=s.record())
    s.cycle(write=s.record())
    s.check()

    # Wrap the pointers with releases and writes
    for _ in range(120):
        release = s.random.randint(0, min(MAX_RELEASE, len(s.ref.held)))
        s.cycle(release=release)
        for _ in range(s.random.randint(0, MAX_RELEASE)):
            s.cycle(write=s.record())
            s.idle(s.random.randint(0, 6))
        s.check()
        for _ in range(4):
            if s.ref.held:
                s.cycle(read=s.random.randrange(len(s.ref.held)))
    s.read_all()

    # Empty it
    while s.ref.held:
        s.cycle(release=min(MAX_RELEASE, len(s.ref.held)))
    s.check()
    return s


def scenario_burst(seed):
    s = Scenario(seed)
    s.start()
    for _ in range(60):
        s.cycle(write=s.record())
    s.check()

    # Reads every cycle for a window of 2d rounds, while detection writes every fifth cycle
    for burst in range(12):
        base = len(s.ref.held)
        length = 2 * 11 + burst % 3
        for k in range(length):
            write = s.record() if k % 5 == 2 else None
            s.cycle(write=write, read=s.random.randrange(base))
        s.idle(s.random.randint(1, 4))
        s.check()
        s.cycle(release=s.random.randint(0, 11))
    s.read_all()
    s.check()
    return s


def scenario_flush(seed):
    s = Scenario(seed)
    s.start()
    for _ in range(30):
        s.cycle(write=s.record())
    s.check()
    s.stop()
    s.check()
    s.start()
    for _ in range(5):
        s.cycle(write=s.record())
    s.check()
    s.read_all()

    # The newest flag follows the newest record held
    s.cycle(write=s.record(STATUS_FINAL))
    s.check()
    s.cycle(release=5)
    s.check()
    s.cycle(write=s.record(STATUS_NORMAL))
    s.check()
    s.cycle(release=1)
    s.check()
    s.cycle(write=s.record(STATUS_FINAL))
    s.check()
    s.read_all()
    s.cycle(release=2)
    s.check()

    # Writes in flight when the queue is stopped are dropped
    for _ in range(3):
        s.cycle(write=s.record())
    s.stop()
    s.check()

    # A core reset in the middle of reads and writes empties the queue and drops the two reads in
    # flight, and the first cycle after it can write
    s.start()
    for _ in range(20):
        s.cycle(write=s.record())
    s.check()
    for k in range(6):
        s.cycle(write=s.record() if k % 2 else None, read=k)
    s.reads = s.reads[:-2]
    s.lines.append("reset")
    s.ref.held.clear()
    s.start()
    s.cycle(write=s.record())
    s.cycle(write=s.record())
    s.check()
    s.read_all()
    s.check()
    return s


SCENARIOS = {
    "fill": scenario_fill,
    "burst": scenario_burst,
    "flush": scenario_flush,
}


def main():
    parser = argparse.ArgumentParser(description="Write queue stimulus and expected reads.")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    options = parser.parse_args()
    print(f"gen: queue {options.scenario}, seed {options.seed}")
    scenario = SCENARIOS[options.scenario](options.seed)
    scenario.write(options.out)


if __name__ == "__main__":
    main()
