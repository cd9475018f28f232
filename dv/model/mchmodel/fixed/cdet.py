"""Coarse detector, bit-true to the coarse detector document (Per-sample arithmetic)."""
import numpy as np

from .. import defs

RECIP = np.floor(2.0 ** 26 / (513 + 2 * np.arange(256)) + 0.5).astype(np.int64)
METRIC_MAX = (1 << 18) - 1
# gain compensation: 0.5 dB codes, twelve to a factor of two, limited to +-96 codes
COMP = np.floor(16384 * 10 ** (np.arange(12) / 40.0) + 0.5).astype(np.int64)
COMP_LIMIT = 96
OFFSET_MODULO = 1 << 10


def relatch_index(first_time, open_time, nlog2, cp):
    """Index of the relatch sample: the first sample at or after R = O - (3N + 3CP)/2, at least index 0."""
    return max(0, open_time - (3 * (1 << nlog2) + 3 * cp) // 2 - first_time)


def references(offsets, relatch, relatched=None):
    """o_ref of every sample (chains, T): the offset of index 0 before the relatch sample, and from it on
    the offset of the relatch sample (or ``relatched`` per chain where the caller knows it)."""
    offsets = np.asarray(offsets, dtype=np.int64)
    count = offsets.shape[1]
    later = offsets[:, min(relatch, count - 1)] if relatched is None else np.asarray(relatched, dtype=np.int64)
    return np.where(np.arange(count) < relatch, offsets[:, :1], later[:, None])


def compensation(offsets, reference=None):
    """(e, j) of every sample against the reference offsets: k = o_ref - o, limited, = 12 e + j.

    offsets: int (chains, T) loop offsets 0 to 1,023 (cond_out_offset); reference: o_ref per chain or
    per chain and sample, by default the offsets of the first sample.
    """
    offsets = np.asarray(offsets, dtype=np.int64)
    if reference is None:
        reference = offsets[:, :1]
    else:
        reference = np.asarray(reference, dtype=np.int64)
        reference = reference.reshape(-1, 1) if reference.ndim == 1 else reference
    k = (reference - offsets) % OFFSET_MODULO
    k = np.where(k >= OFFSET_MODULO // 2, k - OFFSET_MODULO, k)
    k = np.clip(k, -COMP_LIMIT, COMP_LIMIT)
    e = k // 12
    return e, k - 12 * e


def compensate(samples, offsets, reference=None):
    """Samples rescaled to the reference offsets (by default those of the first sample):
    sat12((v f + 2^21) >>> 22), f = COMP[j] 2^(e + 8)."""
    samples = np.asarray(samples, dtype=np.int64)
    e, j = compensation(offsets, reference)
    factor = (COMP[j] << (e + 8))[..., None]
    return np.clip((samples * factor + (1 << 21)) >> 22, -2048, 2047)


def _lag_sum(real, imag, lag, length):
    """Windowed sum over n = 0..length-1 of r(d-n) conj(r(d-n-lag)), samples before index 0 zero."""
    count = real.shape[-1]
    product_re = np.zeros_like(real)
    product_im = np.zeros_like(real)
    if lag < count:
        product_re[..., lag:] = real[..., lag:] * real[..., :-lag] + imag[..., lag:] * imag[..., :-lag]
        product_im[..., lag:] = imag[..., lag:] * real[..., :-lag] - real[..., lag:] * imag[..., :-lag]
    result = []
    for product in (product_re, product_im):
        total = np.cumsum(product.sum(axis=0))
        windowed = total.copy()
        windowed[length:] -= total[:-length]
        result.append(windowed)
    return result


def _energy(real, imag, length):
    total = np.cumsum((real * real + imag * imag).sum(axis=0))
    windowed = total.copy()
    windowed[length:] -= total[:-length]
    return windowed


def _shift(values, amount):
    """values >> amount for amount >= 0, else values << -amount (floor shifts)."""
    amount = np.asarray(amount)
    left = np.maximum(-amount, 0)
    right = np.maximum(amount, 0)
    return (values << left) >> right


def sums(samples, nlog2, chain_mask, blank=None):
    """Exact sums from the first sample of the configuration (index 0).

    samples: int (chains, T, 2) 12-bit {I, Q}; blank: bool (chains, T) or None.
    Returns dict of int64 arrays: p1, p2, p3 (T, 2), ef, eh (T,).
    """
    samples = np.asarray(samples, dtype=np.int64)
    chains = samples.shape[0]
    enabled = np.array([(chain_mask >> chain) & 1 for chain in range(chains)], dtype=bool)
    keep = np.repeat(enabled[:, None], samples.shape[1], axis=1)
    if blank is not None:
        keep &= ~np.asarray(blank, dtype=bool)
    real = np.where(keep, samples[..., 0], 0)
    imag = np.where(keep, samples[..., 1], 0)
    n = 1 << nlog2
    quarter = n // 4
    result = {}
    for name, lag, length in (("p1", quarter, 3 * quarter), ("p2", 2 * quarter, 2 * quarter),
                              ("p3", 3 * quarter, quarter)):
        re, im = _lag_sum(real, imag, lag, length)
        result[name] = np.stack([re, im], axis=-1)
    result["ef"] = _energy(real, imag, n)
    result["eh"] = _energy(real, imag, n // 2)
    return result


def magnitude(pair):
    a = np.abs(pair[..., 0])
    b = np.abs(pair[..., 1])
    high = np.maximum(a, b)
    low = np.minimum(a, b)
    return np.maximum(high, high - (high >> 3) + (low >> 1))


def floor_log2(values):
    values = np.asarray(values, dtype=np.int64)
    result = np.zeros_like(values)
    for bit in range(62, -1, -1):
        result = np.where((result == 0) & ((values >> bit) != 0), bit, result)
    return result


def floor_denominator(floor_word, nlog2, chain_mask):
    """f C N of the energy floor: f = DET_FLOOR[15:0], C the chains set in the mask."""
    chains = bin(chain_mask & ((1 << defs.MCH_CHAINS) - 1)).count("1")
    return (floor_word & 0xFFFF) * chains << nlog2


def normalise(p1, p2, p3, ef, eh, floor_den=0):
    """Metric M (18 bits, 16 fraction) and the normalised lags (T, 3, 2) of 16 bits, 14 fraction.

    A beat whose denominator is zero or below floor_den, or whose full-window energy has outgrown its
    half-window energy (a fading signal), carries a zero metric and zero lags.
    """
    den = 2 * eh
    fade = ef > 2 * eh + (eh >> 1) + (eh >> 2)
    zero = (den == 0) | (den < floor_den) | fade
    k = floor_log2(np.where(zero, 1, den))
    m = _shift(np.where(zero, 1 << 17, den), k - 17)
    y0 = RECIP[(m >> 9) & 255]
    t = (m * y0) >> 17
    e = (1 << 18) - t
    y = (y0 * e) >> 17
    q = magnitude(p1) + magnitude(p2) + magnitude(p3)
    q_scaled = np.minimum(_shift(q, k - 15), METRIC_MAX)
    metric = np.minimum(METRIC_MAX, (q_scaled * y + (1 << 15)) >> 16)
    metric = np.where(zero, 0, metric)
    lags = []
    for p in (p1, p2, p3):
        parts = []
        for part in (p[..., 0], p[..., 1]):
            scaled = np.clip(_shift(part, k - 15), -(1 << 17), (1 << 17) - 1)
            value = np.clip((scaled * y + (1 << 17)) >> 18, -(1 << 15), (1 << 15) - 1)
            parts.append(np.where(zero, 0, value))
        lags.append(np.stack(parts, axis=-1))
    return metric, np.stack(lags, axis=-2)


def correlations(samples, nlog2, chain_mask, blank=None, floor_word=0, offsets=None, reference=None,
                 relatch=None):
    """Per-sample beats of one configuration: (metric (T,), lags (T, 3, 2), sums dict).

    floor_word is the window's DET_FLOOR; zero leaves every beat as it is. With the loop offsets
    (chains, T) of the samples, the unit's input (cond_out_raw) is first compensated to the reference
    offsets: ``reference`` per chain or per chain and sample, or else those of index 0 before the
    relatch index and of the relatch sample from there on (``relatch``, index 0 by default); without
    offsets the samples are taken as they are.
    """
    if offsets is not None:
        if reference is None and relatch is not None:
            reference = references(offsets, relatch)
        samples = compensate(samples, offsets, reference)
    result = sums(samples, nlog2, chain_mask, blank)
    metric, lags = normalise(result["p1"], result["p2"], result["p3"], result["ef"], result["eh"],
                             floor_denominator(floor_word, nlog2, chain_mask))
    return metric, lags, result
