#!/usr/bin/env python3
# Front-end chain test vectors

import argparse
import os

import numpy as np

from ambmodel import TYPE_X, TYPE_Z
from ambmodel.frames import encode_final
from ambmodel.generator import generate
from ambmodel.instance import InstanceModel

ROUND_CYCLES = 80
FAULTS = {
    "clean": (),
    "final_flags": (),
    "faults": (("drop", 7), ("crc", 12), ("duplicate", 20), ("late", 30, 100), ("drop", 41),
               ("truncate", 50), ("no_tlast", 55), ("header", 63)),
}


def to_hex(bits, width=1):
    value = 0
    for k, bit in enumerate(bits):
        value |= int(bit) << (k * width)
    return f"{value:x}"


def main():
    parser = argparse.ArgumentParser(description="Write front-end chain stimulus and records.")
    parser.add_argument("scenario", choices=sorted(FAULTS))
    parser.add_argument("--distance", type=int, default=11)
    parser.add_argument("--rounds", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    options = parser.parse_args()
    d = options.distance
    print(f"gen: front {options.scenario} at d = {d}, {options.rounds} rounds")

    init_basis = options.seed % 2
    final_basis = (options.seed // 2) % 2
    exp = generate(d, options.rounds, options.seed, init_basis=init_basis,
                   final_basis=final_basis, density=0.05, leak_rate=0.02, erase_rate=0.02)
    frames = exp.frames(link_faults=FAULTS[options.scenario])

    # Set flags in the FINAL frame, which the CRC covers and detection must ignore
    if options.scenario == "final_flags":
        rng = np.random.default_rng(options.seed + 7)
        final = frames[-1]
        qubits = 2 * d * d - 1
        final.words = encode_final(d, final.round, final_basis, exp.data_final,
                                   leak=(rng.random(qubits) < 0.3).astype(np.uint8),
                                   erase=(rng.random(qubits) < 0.3).astype(np.uint8))

    # The model judges each frame when its last word arrives
    model = InstanceModel(d, init_basis)
    model.feed_frames(frames)
    result = model.results()
    run = result.experiments[0]

    with open(os.path.join(options.out, "stim.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"cfg {d} {init_basis}\n")
        for frame in frames:
            handle.write(f"frame {frame.send_cycle} {len(frame.words)}\n")
            last = set(frame.last)
            for k, word in enumerate(frame.words):
                handle.write(f"{word & 0xFFFFFFFF:08x} {1 if k in last else 0}\n")
        handle.write("end\n")

    # Whole queue records: status, basis, raw parity, events, time weights, data flags
    with open(os.path.join(options.out, "expect.txt"), "w", encoding="utf-8") as handle:
        for record in run.queued:
            handle.write(f"rec {record.round:x} {record.status} {record.basis} {record.raw} "
                         f"{to_hex(record.events[TYPE_X])} {to_hex(record.events[TYPE_Z])} "
                         f"{to_hex(record.time_weight[TYPE_X], 2)} "
                         f"{to_hex(record.time_weight[TYPE_Z], 2)} "
                         f"{to_hex(record.data_leak)} {to_hex(record.data_erase)}\n")
        counters = result.counters
        handle.write("cnt {} {} {} {} {} {} {} {}\n".format(
            counters["FRAMES_OK"], counters["CRC_ERRORS"], counters["LENGTH_ERRORS"],
            counters["HEADER_ERRORS"], counters["DUPLICATES"], counters["LATE_FRAMES"],
            counters["GAP_ROUNDS"], counters["TIMEOUT_ROUNDS"]))
    print(f"gen: {len(frames)} frames, {len(run.records)} records, counters {result.counters}")


if __name__ == "__main__":
    main()
