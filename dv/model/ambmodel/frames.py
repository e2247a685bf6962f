"""Syndrome frame format."""

import zlib

import numpy as np

FRAME_ROUND = 1
FRAME_FINAL = 2
FRAME_MAGIC = 0xA5
WORD_MASK = 0xFFFFFFFF


def words_for(bits):
    return (bits + 31) // 32


def syndrome_words(d):
    return words_for(d * d)


def flag_words(d):
    return words_for(2 * d * d - 1)


def frame_words(d):
    return 2 + syndrome_words(d) + 2 * flag_words(d) + 1


def crc32_words(words):
    data = b"".join(int(w & WORD_MASK).to_bytes(4, "little") for w in words)
    return zlib.crc32(data) & WORD_MASK


def header(d, kind, basis=0):
    return (FRAME_MAGIC << 24) | ((basis & 1) << 12) | ((d & 0xF) << 8) | (kind & 0xF)


def pack_bits(bits, nwords):
    """Pack a 0/1 vector into words, bit k at word k // 32, bit k % 32."""
    words = [0] * nwords
    if bits is None:
        return words
    for k in np.flatnonzero(np.asarray(bits, dtype=np.uint8)):
        k = int(k)
        if k >= 32 * nwords:
            raise ValueError("field overflow")
        words[k // 32] |= 1 << (k % 32)
    return words


def unpack_bits(words, nbits):
    bits = np.zeros(nbits, dtype=np.uint8)
    for k in range(nbits):
        bits[k] = (words[k // 32] >> (k % 32)) & 1
    return bits


def _flags(d, flags):
    if flags is None:
        return np.zeros(2 * d * d - 1, dtype=np.uint8)
    flags = np.asarray(flags, dtype=np.uint8)
    if flags.shape != (2 * d * d - 1,):
        raise ValueError("flag vector must cover every qubit")
    return flags


def _assemble(d, head, rnd, field, leak, erase):
    words = [head, rnd & WORD_MASK]
    words += pack_bits(field, syndrome_words(d))
    words += pack_bits(_flags(d, leak), flag_words(d))
    words += pack_bits(_flags(d, erase), flag_words(d))
    words.append(crc32_words(words))
    return words


def encode_round(d, rnd, synd_x, synd_z, leak=None, erase=None):
    n = (d * d - 1) // 2
    field = np.concatenate([np.asarray(synd_x, dtype=np.uint8), np.asarray(synd_z, dtype=np.uint8)])
    if field.shape != (2 * n,):
        raise ValueError("syndrome vector length")
    return _assemble(d, header(d, FRAME_ROUND, 0), rnd, field, leak, erase)


def encode_final(d, rnd, basis, data_bits, leak=None, erase=None):
    field = np.asarray(data_bits, dtype=np.uint8)
    if field.shape != (d * d,):
        raise ValueError("data vector length")
    return _assemble(d, header(d, FRAME_FINAL, basis), rnd, field, leak, erase)


class ParsedFrame:
    def __init__(self, kind, basis, rnd, synd_x=None, synd_z=None, data_bits=None, leak=None, erase=None):
        self.kind = kind
        self.basis = basis
        self.round = rnd
        self.synd_x = synd_x
        self.synd_z = synd_z
        self.data_bits = data_bits
        self.leak = leak
        self.erase = erase


def header_ok(head, d):
    kind = head & 0xF
    if (head >> 24) & 0xFF != FRAME_MAGIC:
        return False
    if kind not in (FRAME_ROUND, FRAME_FINAL):
        return False
    if (head >> 8) & 0xF != d:
        return False
    reserved = head & ~((0xFF << 24) | (0xF << 8) | 0xF | (1 << 12)) & WORD_MASK
    if reserved:
        return False
    if kind == FRAME_ROUND and head & (1 << 12):
        return False
    return True


def check_frame(words, d):
    """Return (error, parsed). error is None, 'length', 'crc' or 'header'.

    A frame that fails more than one check counts once, taking length, then
    CRC, then header.
    """
    if len(words) != frame_words(d):
        return "length", None
    if crc32_words(words[:-1]) != (words[-1] & WORD_MASK):
        return "crc", None
    head = words[0]
    if not header_ok(head, d):
        return "header", None

    # Unpack fields
    n = (d * d - 1) // 2
    sw = syndrome_words(d)
    fw = flag_words(d)
    field = words[2:2 + sw]
    leak = unpack_bits(words[2 + sw:2 + sw + fw], 2 * d * d - 1)
    erase = unpack_bits(words[2 + sw + fw:2 + sw + 2 * fw], 2 * d * d - 1)
    kind = head & 0xF
    rnd = words[1] & WORD_MASK
    if kind == FRAME_ROUND:
        bits = unpack_bits(field, 2 * n)
        return None, ParsedFrame(kind, 0, rnd, synd_x=bits[:n], synd_z=bits[n:], leak=leak, erase=erase)
    bits = unpack_bits(field, d * d)
    return None, ParsedFrame(kind, (head >> 12) & 1, rnd, data_bits=bits, leak=leak, erase=erase)
