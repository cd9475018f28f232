"""Integer offset search, bit-true to the integer offset document."""
import numpy as np

from .. import defs
from ..tables import G_STEPS
from .arith import wrap


def b_metric(short_spectra, full_spectra, v_words, nlog2, chain_mask):
    """B(g) for g = -9..9, int (19, 2), 40-bit components.

    short_spectra, full_spectra: int (chains, N, 2) FFT outputs at natural bin
    index; v_words: the 38-bit V word of every received grid index 0..N/4-1.
    """
    short_spectra = np.asarray(short_spectra, dtype=np.int64)
    full_spectra = np.asarray(full_spectra, dtype=np.int64)
    quarter = (1 << nlog2) // 4
    grid = 4 * np.arange(quarter)
    z_re = np.zeros(quarter, dtype=np.int64)
    z_im = np.zeros(quarter, dtype=np.int64)
    for chain in range(short_spectra.shape[0]):
        if not (chain_mask >> chain) & 1:
            continue
        y1 = short_spectra[chain, grid]
        y2 = full_spectra[chain, grid]
        z_re += y1[:, 0] * y2[:, 0] + y1[:, 1] * y2[:, 1]
        z_im += y1[:, 1] * y2[:, 0] - y1[:, 0] * y2[:, 1]
    z_re >>= 6
    z_im >>= 6
    words = np.asarray(v_words, dtype=np.int64)[:quarter]
    result = np.zeros((len(G_STEPS), 2), dtype=np.int64)
    for position in range(len(G_STEPS)):
        code = (words >> (2 * position)) & 3
        real = np.select([code == 0, code == 1, code == 2], [z_re, z_im, -z_re], -z_im)
        imag = np.select([code == 0, code == 1, code == 2], [z_im, -z_re, -z_im], z_re)
        result[position] = [real.sum(), imag.sum()]
    return wrap(result, 40)


def decide(b_values):
    """g with the largest max + min/2 metric, ties to the lower g."""
    a = np.abs(b_values[:, 0])
    b = np.abs(b_values[:, 1])
    metric = np.maximum(a, b) + (np.minimum(a, b) >> 1)
    best = 0
    for position in range(1, len(metric)):
        if metric[position] > metric[best]:
            best = position
    return int(G_STEPS[best])


def flags(step, frac_word):
    result = 0
    if abs(step) == defs.MCH_G_MAX:
        result |= 1 << defs.MCH_FLAG_G_EDGE
    if abs(int(wrap(frac_word, 16)) + 4 * step * (1 << 13)) > 34 * (1 << 13):
        result |= 1 << defs.MCH_FLAG_OFFSET_RANGE
    return result
