"""FFT and bit reversal in floating point."""
import numpy as np


def bit_reverse_order(nlog2):
    index = np.arange(1 << nlog2)
    result = np.zeros_like(index)
    for bit in range(nlog2):
        result |= ((index >> bit) & 1) << (nlog2 - 1 - bit)
    return result


def fft(samples, nlog2, bit_reversed=False):
    """Unscaled forward DFT, optionally in the bit-reversed order the unit sends."""
    spectrum = np.fft.fft(np.asarray(samples, dtype=complex), axis=-1)
    if bit_reversed:
        return spectrum[..., bit_reverse_order(nlog2)]
    return spectrum


def radix22_sdf(samples, nlog2):
    """Decimation-in-frequency radix-2 butterflies in stage order, output bit-reversed.

    An independent structure to check numpy.fft and the bit-true model against.
    """
    data = np.asarray(samples, dtype=complex).copy()
    n = 1 << nlog2
    span = n // 2
    while span >= 1:
        twiddle = np.exp(-2j * np.pi * np.arange(span) / (2 * span))
        blocks = data.reshape(-1, 2, span)
        upper = blocks[:, 0, :] + blocks[:, 1, :]
        lower = (blocks[:, 0, :] - blocks[:, 1, :]) * twiddle
        data = np.stack([upper, lower], axis=1).reshape(-1)
        span //= 2
    return data
