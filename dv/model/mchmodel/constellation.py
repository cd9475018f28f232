"""Gray-mapped square constellations, unit average power.

Bits of one data bin are b0..b(m-1), with b0 the first LLR of the beat. The
first half of the bits selects the I level and the second half the Q level.
In each half the first bit is the sign (0 positive) and the remaining bits
are a reflected Gray code of the magnitude, 0 meaning the innermost level.
"""
import numpy as np

BITS_PER_SYMBOL = {0: 2, 1: 4, 2: 6, 3: 8}
SCALE = {0: 1 / np.sqrt(2), 1: 1 / np.sqrt(10), 2: 1 / np.sqrt(42), 3: 1 / np.sqrt(170)}


def gray_to_binary(code, bits):
    code = np.asarray(code, dtype=np.int64)
    value = code.copy()
    for shift in range(1, bits):
        value ^= code >> shift
    return value


def axis_levels(bits):
    """Level (odd integer) of every bit pattern of one axis, pattern read MSB first."""
    count = 1 << bits
    levels = np.zeros(count, dtype=np.int64)
    for pattern in range(count):
        sign = (pattern >> (bits - 1)) & 1
        gray = pattern & ((1 << (bits - 1)) - 1)
        magnitude = 2 * gray_to_binary(gray, bits - 1) + 1 if bits > 1 else 1
        levels[pattern] = -magnitude if sign else magnitude
    return levels


def map_bits(bits, mod):
    """bits: (n, m) array of 0/1. Returns n complex points of unit average power."""
    bits = np.asarray(bits, dtype=np.int64)
    per_axis = BITS_PER_SYMBOL[mod] // 2
    weights = 1 << np.arange(per_axis - 1, -1, -1)
    i_pattern = bits[:, :per_axis] @ weights
    q_pattern = bits[:, per_axis:] @ weights
    levels = axis_levels(per_axis)
    return (levels[i_pattern] + 1j * levels[q_pattern]) * SCALE[mod]


def all_points(mod):
    """Every constellation point with its bit rows, for max-log demapping."""
    count = BITS_PER_SYMBOL[mod]
    patterns = np.arange(1 << count)
    bits = (patterns[:, None] >> np.arange(count - 1, -1, -1)) & 1
    return map_bits(bits, mod), bits
