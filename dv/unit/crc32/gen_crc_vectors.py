#!/usr/bin/env python3
"""CRC-32 vectors from zlib for the amb_crc32 testbench."""

import argparse
import random
import zlib

import numpy as np

from ambmodel import frames

WORD_MASK = 0xFFFFFFFF


def running_crcs(words):
    crc = 0
    values = []
    for word in words:
        crc = zlib.crc32((word & WORD_MASK).to_bytes(4, "little"), crc)
        values.append(crc & WORD_MASK)
    return values


def random_frames(rng, count):
    frames_out = []
    for _ in range(count):
        length = rng.choice([1, 2, 3, 5, 6, 8, 13, 18, 23, rng.randint(1, 40)])
        words = [rng.getrandbits(32) for _ in range(length)]
        frames_out.append(words)
    frames_out.append([0] * 8)
    frames_out.append([WORD_MASK] * 8)
    return frames_out


def syndrome_frames(rng):
    """Real round frames at every distance, without their CRC word."""
    out = []
    for d in (3, 5, 7, 9, 11):
        n = (d * d - 1) // 2
        np_rng = np.random.default_rng(rng.getrandbits(32))
        synd_x = np_rng.integers(0, 2, n)
        synd_z = np_rng.integers(0, 2, n)
        leak = (np_rng.random(2 * d * d - 1) < 0.05).astype(np.uint8)
        erase = (np_rng.random(2 * d * d - 1) < 0.05).astype(np.uint8)
        words = frames.encode_round(d, rng.getrandbits(32), synd_x, synd_z, leak, erase)
        out.append(words[:-1])
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--out", default="crc_vectors.txt")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    all_frames = random_frames(rng, args.frames) + syndrome_frames(rng)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(all_frames)}\n")
        for words in all_frames:
            handle.write(f"{len(words)}\n")
            for word, crc in zip(words, running_crcs(words)):
                handle.write(f"{word:08x} {crc:08x}\n")
    print(f"crc vectors: {len(all_frames)} frames written to {args.out}")


if __name__ == "__main__":
    main()
