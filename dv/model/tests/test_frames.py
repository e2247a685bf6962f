"""Frame format checks."""

import zlib

import numpy as np
import pytest

from ambmodel import frames

LENGTHS = {3: (1, 1, 6), 5: (1, 2, 8), 7: (2, 4, 13), 9: (3, 6, 18), 11: (4, 8, 23)}


@pytest.mark.parametrize("d", sorted(LENGTHS))
def test_length_table(d):
    synd, flag, total = LENGTHS[d]
    assert frames.syndrome_words(d) == synd
    assert frames.flag_words(d) == flag
    assert frames.frame_words(d) == total
    n = (d * d - 1) // 2
    zero_anc = np.zeros(n, dtype=np.uint8)
    assert len(frames.encode_round(d, 0, zero_anc, zero_anc)) == total
    assert len(frames.encode_final(d, 0, 1, np.zeros(d * d, dtype=np.uint8))) == total


def test_crc_matches_zlib():
    rng = np.random.default_rng(1)
    for length in (0, 1, 5, 22):
        words = [int(w) for w in rng.integers(0, 2**32, size=length, dtype=np.uint64)]
        data = b"".join(w.to_bytes(4, "little") for w in words)
        assert frames.crc32_words(words) == zlib.crc32(data)

    # Known value of the CRC-32 check string
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert frames.crc32_words([0x34333231, 0x38373635]) == zlib.crc32(b"12345678")


def test_header_fields():
    assert frames.header(11, frames.FRAME_ROUND) == 0xA5000B01
    assert frames.header(3, frames.FRAME_FINAL, 1) == 0xA5001302
    assert frames.header_ok(0xA5000B01, 11)
    assert not frames.header_ok(0xA5000B01, 9)
    assert not frames.header_ok(0xA4000B01, 11)
    assert not frames.header_ok(0xA5000B03, 11)
    assert not frames.header_ok(0xA5001B01, 11)
    assert not frames.header_ok(0xA5000B81, 11)
    assert frames.header_ok(0xA5001B02, 11)


@pytest.mark.parametrize("d", sorted(LENGTHS))
def test_round_trip(d):
    rng = np.random.default_rng(d)
    n = (d * d - 1) // 2
    nq = 2 * d * d - 1
    sx = rng.integers(0, 2, n, dtype=np.uint8)
    sz = rng.integers(0, 2, n, dtype=np.uint8)
    leak = rng.integers(0, 2, nq, dtype=np.uint8)
    erase = rng.integers(0, 2, nq, dtype=np.uint8)
    words = frames.encode_round(d, 0x12345678, sx, sz, leak, erase)

    # Place bits by hand: X then Z syndrome from word 2
    field_words = words[2:2 + frames.syndrome_words(d)]
    field = sum(int(w) << (32 * k) for k, w in enumerate(field_words))
    for a in range(n):
        assert (field >> a) & 1 == sx[a]
        assert (field >> (n + a)) & 1 == sz[a]
    assert field >> (2 * n) == 0
    assert words[1] == 0x12345678
    assert words[-1] == zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words[:-1]))

    error, parsed = frames.check_frame(words, d)
    assert error is None
    assert np.array_equal(parsed.synd_x, sx) and np.array_equal(parsed.synd_z, sz)
    assert np.array_equal(parsed.leak, leak) and np.array_equal(parsed.erase, erase)

    data = rng.integers(0, 2, d * d, dtype=np.uint8)
    error, parsed = frames.check_frame(frames.encode_final(d, 7, 1, data), d)
    assert error is None and parsed.basis == 1 and parsed.round == 7
    assert np.array_equal(parsed.data_bits, data)


def test_bad_frames():
    d = 5
    n = 12
    words = frames.encode_round(d, 3, np.zeros(n, np.uint8), np.ones(n, np.uint8))
    assert frames.check_frame(words[:-1], d)[0] == "length"
    assert frames.check_frame(words + [0], d)[0] == "length"
    bad = list(words)
    bad[-1] ^= 1
    assert frames.check_frame(bad, d)[0] == "crc"
    bad = list(words)
    bad[0] ^= 1 << 20
    bad[-1] = frames.crc32_words(bad[:-1])
    assert frames.check_frame(bad, d)[0] == "header"
