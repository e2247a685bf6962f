#!/usr/bin/env python3
# Ingest test vectors

import argparse
import os
import random

from ambmodel import frames

STATUS_NORMAL = 0
STATUS_ERASED = 1
STATUS_FINAL = 2
HISTORY = 256
BUSY_CYCLES = 6

COUNTERS = (
    "ok",
    "crc",
    "length",
    "header",
    "duplicate",
    "late",
    "timeout",
    "gap",
    "lost_link",
    "lost_start",
    "first_round",
)


def to_hex(bits):
    value = 0
    for k, bit in enumerate(bits):
        if bit:
            value |= 1 << k
    return f"{value:x}"


class IngestReference:
    """Frame-level ingest rules of the interface specification."""

    def __init__(self, d, link_limit):
        self.d = d
        self.link_limit = link_limit
        self.records = []
        self.counts = dict.fromkeys(COUNTERS, 0)
        self.running = False
        self.stop()

    def stop(self):
        self.running = False
        self.expected = 0
        self.final_done = False
        self.erased = {}
        self.erased_run = 0
        self.halted = False

    def start(self):
        self.stop()
        self.running = True

    def live(self):
        return self.running and not self.halted

    def emit(self, rnd, status, parsed=None):
        n = (self.d * self.d - 1) // 2
        record = {
            "round": rnd,
            "status": status,
            "basis": 0,
            "synd_x": [0] * n,
            "synd_z": [0] * n,
            "data": [0] * (self.d * self.d),
            "leak": [0] * (2 * self.d * self.d - 1),
            "erase": [0] * (2 * self.d * self.d - 1),
        }
        if parsed is not None and status == STATUS_NORMAL:
            record["synd_x"] = list(parsed.synd_x)
            record["synd_z"] = list(parsed.synd_z)
            record["leak"] = list(parsed.leak)
            record["erase"] = list(parsed.erase)
        if parsed is not None and status == STATUS_FINAL:
            record["basis"] = parsed.basis
            record["data"] = list(parsed.data_bits)
        if rnd == 0:
            self.counts["first_round"] += 1
        self.records.append(record)

    def insert_erased(self, counter):
        self.counts[counter] += 1
        self.erased_run += 1
        if self.erased_run > self.link_limit:
            self.counts["lost_link"] += 1
            self.halted = True
            return
        self.erased[self.expected] = True
        self.emit(self.expected, STATUS_ERASED)
        self.expected += 1

    def accept(self, parsed):
        final = parsed.kind == frames.FRAME_FINAL
        self.erased[self.expected] = False
        self.emit(self.expected, STATUS_FINAL if final else STATUS_NORMAL, parsed)
        self.expected += 1
        if final:
            self.final_done = True
        else:
            self.erased_run = 0

    def timeout(self):
        if self.live() and self.expected > 0 and not self.final_done:
            self.insert_erased("timeout")

    def start_timeout(self):
        if self.live() and self.expected == 0:
            self.counts["lost_start"] += 1
            self.halted = True

    def frame(self, words):
        if not self.live():
            return
        if self.final_done:
            self.counts["late"] += 1
            return
        error, parsed = frames.check_frame(words, self.d)
        if error:
            self.counts[error] += 1
            return
        n = parsed.round
        if n == self.expected:
            self.counts["ok"] += 1
            self.accept(parsed)
        elif n > self.expected:
            if n - self.expected > self.link_limit:
                self.counts["lost_link"] += 1
                self.halted = True
                return
            while self.expected < n and not self.halted:
                self.insert_erased("gap")
            if not self.halted:
                self.counts["ok"] += 1
                self.accept(parsed)
        elif self.expected - n > HISTORY:
            self.counts["late"] += 1
        elif self.erased.get(n, False):
            self.counts["late"] += 1
            if parsed.kind == frames.FRAME_FINAL:
                self.counts["ok"] += 1
                self.accept(parsed)
        else:
            self.counts["duplicate"] += 1


class Scenario:
    def __init__(self, d, seed, round_timeout=240, start_timeout=80000, link_limit=8):
        self.d = d
        self.random = random.Random(seed)
        self.round_timeout = round_timeout
        self.start_timeout = start_timeout
        self.lines = [f"cfg {d} {round_timeout} {start_timeout} {link_limit}", f"busy {BUSY_CYCLES}"]
        self.ref = IngestReference(d, link_limit)
        self.n = (d * d - 1) // 2
        self.qubits = 2 * d * d - 1

    # Stimulus

    def bits(self, count, density=0.5):
        return [1 if self.random.random() < density else 0 for _ in range(count)]

    def round_words(self, rnd):
        return frames.encode_round(
            self.d,
            rnd,
            self.bits(self.n),
            self.bits(self.n),
            self.bits(self.qubits, 0.1),
            self.bits(self.qubits, 0.1),
        )

    def final_words(self, rnd, basis):
        return frames.encode_final(
            self.d, rnd, basis, self.bits(self.d * self.d), self.bits(self.qubits, 0.1),
            self.bits(self.qubits, 0.1)
        )

    def send(self, words, judged=None, tlast=True):
        """Send words, with tlast on the last one if asked."""
        last = len(words) - 1 if tlast else -1
        for k, word in enumerate(words):
            self.lines.append(f"word {word & 0xFFFFFFFF:08x} {1 if k == last else 0}")
        if judged is not None:
            self.ref.frame(judged)

    def frame(self, words):
        self.send(words, judged=words)

    def aligned(self, offset, words, timeouts, periods=1):
        """Offer the last word offset cycles after the given timer period ends."""
        self.lines.append(f"aligned {offset} {len(words)} {periods}")
        for _ in range(timeouts):
            self.ref.timeout()
        self.send(words, judged=words)

    def busy(self, cycles):
        self.lines.append(f"busy {cycles}")

    def idle(self, cycles):
        self.lines.append(f"idle {cycles}")

    def jitter(self, percent):
        self.lines.append(f"jitter {percent}")

    def start(self):
        self.lines.append("start")
        self.ref.start()

    def stop(self):
        self.lines.append("stop")
        self.ref.stop()

    def reset(self):
        self.lines.append("reset")
        self.ref.stop()

    def timeouts(self, count, next_words):
        """Stay silent for count timeouts, ending half a period before the next frame."""
        self.idle(count * self.round_timeout + self.round_timeout // 2 - next_words)
        for _ in range(count):
            self.ref.timeout()

    def silence_to_lost_start(self):
        self.idle(self.start_timeout + 200)
        self.ref.start_timeout()

    def clean_run(self, rounds, basis=0, first=0):
        for rnd in range(first, first + rounds):
            self.frame(self.round_words(rnd))
        self.frame(self.final_words(first + rounds, basis))

    # Output

    def write(self, folder):
        self.lines.append("idle 100")
        self.lines.append("end")
        with open(os.path.join(folder, "stim.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(folder, "expect.txt"), "w", encoding="utf-8") as handle:
            for record in self.ref.records:
                handle.write(
                    "rec {round:x} {status} {basis} {sx} {sz} {data} {leak} {erase}\n".format(
                        round=record["round"],
                        status=record["status"],
                        basis=record["basis"],
                        sx=to_hex(record["synd_x"]),
                        sz=to_hex(record["synd_z"]),
                        data=to_hex(record["data"]),
                        leak=to_hex(record["leak"]),
                        erase=to_hex(record["erase"]),
                    )
                )
            counts = " ".join(str(self.ref.counts[name]) for name in COUNTERS)
            handle.write(f"cnt {counts}\n")
        print(f"gen: {len(self.ref.records)} records, counters "
              + ", ".join(f"{name} {self.ref.counts[name]}" for name in COUNTERS))


# Scenarios


def scenario_clean(d, seed):
    s = Scenario(d, seed)
    s.jitter(20)
    s.start()
    s.clean_run(40, basis=seed % 2)
    s.frame(s.round_words(41))
    s.frame(s.round_words(3))
    words = s.round_words(42)
    words[3] ^= 1
    s.frame(words)
    return s


def scenario_errors(d, seed):
    s = Scenario(d, seed)
    s.jitter(10)
    s.start()
    rnd = 0
    for _ in range(3):
        s.frame(s.round_words(rnd))
        rnd += 1

    # Flip one payload bit, so the CRC fails
    words = s.round_words(rnd)
    words[2] ^= 1 << 3
    s.frame(words)
    rnd += 1
    s.frame(s.round_words(rnd))
    rnd += 1

    # End the frame one word early
    words = s.round_words(rnd)
    s.frame(words[:-2] + [words[-1]])
    rnd += 1
    s.frame(s.round_words(rnd))
    rnd += 1

    # Leave tlast off, so the next frame belongs to the bad one
    first = s.round_words(rnd)
    second = s.round_words(rnd + 1)
    s.send(first + second, judged=first + second)
    rnd += 2
    s.frame(s.round_words(rnd))
    rnd += 1

    # Tlast on the header word alone
    words = s.round_words(rnd)
    s.frame(words[:1])
    s.frame(words)
    rnd += 1

    # Break the header in each way, with a CRC that matches
    for change in (
        lambda head: head ^ (1 << 24),
        lambda head: (head & ~0xF) | 3,
        lambda head: (head & ~(0xF << 8)) | (((s.d + 2) & 0xF) << 8),
        lambda head: head | (1 << 16),
        lambda head: head | (1 << 12),
    ):
        words = s.round_words(rnd)
        words[0] = change(words[0])
        words[-1] = frames.crc32_words(words[:-1])
        s.frame(words)
        s.frame(s.round_words(rnd + 1))
        rnd += 2

    # A FINAL frame with its basis bit set is good
    s.frame(s.final_words(rnd, 1))
    return s


def scenario_sequence(d, seed):
    s = Scenario(d, seed, link_limit=6)
    s.jitter(15)
    s.start()
    for rnd in range(4):
        s.frame(s.round_words(rnd))

    # Duplicates of the newest and an old round
    s.frame(s.round_words(3))
    s.frame(s.round_words(1))

    # A gap of three rounds, then the late frames of two of them
    s.frame(s.round_words(7))
    s.frame(s.round_words(5))
    s.frame(s.round_words(4))
    s.frame(s.round_words(7))

    # A gap of exactly the link limit
    s.frame(s.round_words(14))
    for rnd in range(15, 20):
        s.frame(s.round_words(rnd))

    # A FINAL frame for a round filled by a gap is taken at the expected round
    s.frame(s.round_words(22))
    s.frame(s.final_words(21, 0))
    s.frame(s.round_words(23))
    s.frame(s.final_words(24, 1))
    return s


def scenario_timeout(d, seed):
    s = Scenario(d, seed, round_timeout=160, start_timeout=3000, link_limit=4)
    length = frames.frame_words(d)
    s.jitter(0)

    # No frame after enable
    s.start()
    s.silence_to_lost_start()
    s.stop()

    # Timeouts fill lost rounds, and their late frames are dropped
    s.start()
    for rnd in range(3):
        s.frame(s.round_words(rnd))
    s.timeouts(2, length)
    s.frame(s.round_words(3))
    s.frame(s.round_words(4))
    s.frame(s.round_words(5))

    # A FINAL frame after its round timed out
    s.timeouts(1, length)
    s.frame(s.final_words(6, 1))

    # No timeout after FINAL, however long the silence
    s.idle(6 * s.round_timeout)
    s.frame(s.round_words(7))
    s.stop()

    # Link loss after more than the limit of timeouts
    s.start()
    s.frame(s.round_words(0))
    s.frame(s.round_words(1))
    s.timeouts(5, length)
    s.idle(100)
    s.frame(s.round_words(2))
    s.stop()

    # Timeouts and a gap together pass the limit
    s.start()
    s.frame(s.round_words(0))
    s.timeouts(2, length)
    s.frame(s.round_words(6))
    s.stop()

    # A clean run after the losses
    s.start()
    s.clean_run(6)
    return s


def scenario_boundary(d, seed):
    s = Scenario(d, seed, round_timeout=120)
    s.jitter(0)
    s.start()
    for rnd in range(3):
        s.frame(s.round_words(rnd))

    # A frame that ends the cycle before the timer expires is taken
    s.aligned(-1, s.round_words(3), 0)

    # A frame that ends as the timer expires is late
    s.aligned(0, s.round_words(4), 1)
    s.frame(s.round_words(5))

    # Timeouts keep their period, so the third one lands three periods after the last frame
    s.aligned(-1, s.round_words(8), 2, periods=3)
    s.aligned(0, s.round_words(11), 3, periods=3)
    s.frame(s.round_words(12))
    s.aligned(-1, s.round_words(13), 0)
    s.aligned(0, s.final_words(14, 1), 1)
    return s


def scenario_busy_boundary(d, seed):
    # Detection holds round 0 for longer than a timer period, so round 1 waits in the record slot
    # and a timeout that falls due has to wait for the slot as well
    s = Scenario(d, seed, round_timeout=100)
    s.jitter(0)

    # A frame that ends as the timer expires is late, also when the timeout has to wait
    s.busy(150)
    s.start()
    s.frame(s.round_words(0))
    s.frame(s.round_words(1))
    s.busy(BUSY_CYCLES)
    s.aligned(0, s.round_words(2), 1)
    s.stop()

    # A frame that ends the cycle before the timer expires is taken ahead of the waiting timeout
    s.busy(150)
    s.start()
    s.frame(s.round_words(0))
    s.frame(s.round_words(1))
    s.busy(BUSY_CYCLES)
    s.aligned(-1, s.round_words(2), 0)
    s.stop()
    return s


def scenario_link(d, seed):
    s = Scenario(d, seed, link_limit=8)
    s.jitter(10)
    s.start()
    for rnd in range(5):
        s.frame(s.round_words(rnd))
    s.frame(s.round_words(14))
    s.idle(40)
    s.frame(s.round_words(15))
    s.stop()
    s.start()
    s.clean_run(10)
    return s


def scenario_reset(d, seed):
    s = Scenario(d, seed)
    s.jitter(10)
    s.start()
    for rnd in range(5):
        s.frame(s.round_words(rnd))

    # Reset in the middle of a frame, then send its remainder while disabled
    words = s.round_words(5)
    s.send(words[:7], tlast=False)
    s.reset()
    s.send(words[7:])
    s.frame(s.round_words(6))

    # Enable in the middle of a frame, which is judged when it ends
    words = s.round_words(0)
    s.send(words[:4], tlast=False)
    s.start()
    s.send(words[4:], judged=words)
    s.clean_run(20, first=1)
    return s


def scenario_history(d, seed):
    s = Scenario(d, seed)
    s.jitter(5)
    s.start()
    for rnd in range(300):
        if rnd not in (40, 41, 290):
            s.frame(s.round_words(rnd))

    # Rounds more than 256 below the expected round count as late
    s.frame(s.round_words(40))
    s.frame(s.round_words(44))
    s.frame(s.round_words(290))
    s.frame(s.round_words(250))
    s.frame(s.round_words(43))
    s.frame(s.final_words(41, 1))
    s.frame(s.final_words(300, 0))
    return s


SCENARIOS = {
    "boundary": scenario_boundary,
    "busy_boundary": scenario_busy_boundary,
    "history": scenario_history,
    "clean": scenario_clean,
    "errors": scenario_errors,
    "sequence": scenario_sequence,
    "timeout": scenario_timeout,
    "link": scenario_link,
    "reset": scenario_reset,
}


def main():
    parser = argparse.ArgumentParser(description="Write ingest stimulus and expected records.")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--distance", type=int, default=5)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    options = parser.parse_args()
    print(f"gen: ingest {options.scenario} at d = {options.distance}, seed {options.seed}")
    scenario = SCENARIOS[options.scenario](options.distance, options.seed)
    scenario.write(options.out)


if __name__ == "__main__":
    main()
