"""Integer helpers shared by the bit-true units.

A complex fixed-point array is an int64 array whose last axis holds (I, Q),
the same order as the {Q, I} words of the RTL with I in the low half.
"""
import numpy as np


def to_pair(values):
    values = np.asarray(values)
    return np.stack([np.real(values), np.imag(values)], axis=-1).astype(np.int64)


def to_complex(pair):
    pair = np.asarray(pair)
    return pair[..., 0].astype(np.float64) + 1j * pair[..., 1].astype(np.float64)


def saturate(values, bits):
    high = (1 << (bits - 1)) - 1
    return np.clip(np.asarray(values, dtype=np.int64), -high - 1, high)


def wrap(values, bits):
    mask = (1 << bits) - 1
    values = np.asarray(values, dtype=np.int64) & mask
    return np.where(values >= (1 << (bits - 1)), values - (1 << bits), values)


def pack_word(pair, width):
    """Pack (I, Q) into the unsigned {Q, I} word of 2*width bits."""
    pair = np.asarray(pair, dtype=np.int64)
    mask = (1 << width) - 1
    return ((pair[..., 1] & mask) << width) | (pair[..., 0] & mask)


def unpack_word(word, width):
    word = np.asarray(word, dtype=np.int64)
    return np.stack([wrap(word, width), wrap(word >> width, width)], axis=-1)


def bit_reverse(index, bits):
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result
