"""FFT unit, bit-true to the FFT document (Arithmetic section)."""
import numpy as np

from .arith import bit_reverse, saturate

STAGES = 12
WORD = 18
OUTPUT = 16


def _octant_table():
    index = np.arange(513)
    cosine = np.floor(65536 * np.cos(2 * np.pi * index / 4096) + 0.5).astype(np.int64)
    sine = np.floor(65536 * np.sin(2 * np.pi * index / 4096) + 0.5).astype(np.int64)
    return cosine, sine


_COS, _SIN = _octant_table()


def twiddle(exponent):
    """W(e) = exp(-j*2*pi*e/4096) as (wr, wi) from the octant table."""
    exponent = np.asarray(exponent, dtype=np.int64)
    quadrant = exponent >> 10
    rest = exponent & 1023
    low = rest <= 512
    c = np.where(low, _COS[np.minimum(rest, 512)], _SIN[np.clip(1024 - rest, 0, 512)])
    s = np.where(low, _SIN[np.minimum(rest, 512)], _COS[np.clip(1024 - rest, 0, 512)])
    wr = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    wi = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-s, -c, s], c)
    return wr, wi


def _bit(values, index):
    return (values >> index) & 1


def fft(samples, nlog2):
    """One symbol through the pipeline's arithmetic.

    samples: int (N, 2) {I, Q} of 16 bits in arrival order, or (chains, N, 2).
    Returns int64 of the same shape in output order (bit-reversed bins).
    """
    data = np.array(samples, dtype=np.int64)
    if data.ndim == 3:
        return np.stack([fft(chain, nlog2) for chain in data])
    n = 1 << nlog2
    assert data.shape == (n, 2)
    positions = np.arange(n, dtype=np.int64)
    for stage in range(STAGES - nlog2, STAGES):
        half = 1 << (11 - stage)
        top = positions[_bit(positions, 11 - stage) == 0]
        u = data[top]
        v = data[top + half].copy()
        odd = stage % 2 == 1
        if odd:
            rotate = _bit(top, 12 - stage) == 1
            real = v[rotate, 0].copy()
            v[rotate, 0] = v[rotate, 1]
            v[rotate, 1] = -real
            data[top] = saturate((u + v + 1) >> 1, WORD)
            data[top + half] = saturate((u - v + 1) >> 1, WORD)
            k = (stage - 1) // 2
            if k <= 4:
                b1 = _bit(positions, 11 - 2 * k)
                b2 = _bit(positions, 10 - 2 * k)
                n3 = positions & ((1 << (10 - 2 * k)) - 1)
                wr, wi = twiddle(n3 * (b1 + 2 * b2) * (4 ** k))
                real = data[:, 0] * wr - data[:, 1] * wi
                imag = data[:, 0] * wi + data[:, 1] * wr
                data = np.stack([saturate((real + (1 << 15)) >> 16, WORD),
                                 saturate((imag + (1 << 15)) >> 16, WORD)], axis=-1)
        else:
            data[top] = saturate(u + v, WORD)
            data[top + half] = saturate(u - v, WORD)
    return saturate(data, OUTPUT)


def output_bins(nlog2):
    """Natural bin index of each output position (fft_out_bin)."""
    return bit_reverse(np.arange(1 << nlog2), nlog2)


def fft_natural(samples, nlog2):
    """The same output placed at natural bin indices."""
    out = fft(samples, nlog2)
    result = np.empty_like(out)
    result[..., output_bins(nlog2), :] = out
    return result
