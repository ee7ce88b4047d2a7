# Modulation tables and TS 38.211 mapping
import numpy as np

QPSK, QAM16, QAM64, QAM256 = 0, 1, 2, 3
NAMES = ("QPSK", "16QAM", "64QAM", "256QAM")
PAM_SIZE = (2, 4, 8, 16)
BITS = (2, 4, 6, 8)
HALF_BITS = (1, 2, 3, 4)
SCALE_Q16 = (46341, 20724, 10112, 5026)
SCALE_SQ_Q16 = (32768, 6554, 1560, 386)
ENERGY = (2.0, 10.0, 42.0, 170.0)
SCALE = tuple(1.0 / np.sqrt(value) for value in ENERGY)


def code_of(modulation):
    if isinstance(modulation, (int, np.integer)):
        return int(modulation)
    return NAMES.index(modulation)


def part_value(bits):
    g = [1 - 2 * int(bit) for bit in bits]
    count = len(g)
    value = g[count - 1]
    for index in range(count - 2, -1, -1):
        value = g[index] * ((1 << (count - 1 - index)) - value)
    return value


def _part_tables():
    to_value = []
    to_bits = []
    for half in HALF_BITS:
        values = np.zeros(1 << half, dtype=np.int64)
        bits_of = np.zeros((1 << half, half), dtype=np.int64)
        for word in range(1 << half):
            bits = [(word >> (half - 1 - n)) & 1 for n in range(half)]
            value = part_value(bits)
            values[word] = value
            bits_of[(value + (1 << half) - 1) // 2] = bits
        to_value.append(values)
        to_bits.append(bits_of)
    return to_value, to_bits


PART_VALUE, PART_BITS = _part_tables()


def map_bits(bits, modulation):
    # bits (..., Qm) -> odd-integer symbols s (..., 2) as (re, im)
    mod = code_of(modulation)
    half = HALF_BITS[mod]
    bits = np.asarray(bits, dtype=np.int64)
    weights = 1 << np.arange(half - 1, -1, -1)
    re_word = (bits[..., 0::2] * weights).sum(axis=-1)
    im_word = (bits[..., 1::2] * weights).sum(axis=-1)
    return np.stack([PART_VALUE[mod][re_word], PART_VALUE[mod][im_word]], axis=-1)


def demap_symbols(symbols, modulation):
    # odd-integer symbols (..., 2) inside the constellation -> bits (..., Qm)
    mod = code_of(modulation)
    half = HALF_BITS[mod]
    symbols = np.asarray(symbols, dtype=np.int64)
    offset = PAM_SIZE[mod] - 1
    re_bits = PART_BITS[mod][(symbols[..., 0] + offset) // 2]
    im_bits = PART_BITS[mod][(symbols[..., 1] + offset) // 2]
    bits = np.empty(symbols.shape[:-1] + (2 * half,), dtype=np.int64)
    bits[..., 0::2] = re_bits
    bits[..., 1::2] = im_bits
    return bits


def modulate(bits, modulation):
    # normalized complex NR symbols from a flat bit vector
    mod = code_of(modulation)
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, BITS[mod])
    symbols = map_bits(bits, mod)
    return (symbols[:, 0] + 1j * symbols[:, 1]) * SCALE[mod]
