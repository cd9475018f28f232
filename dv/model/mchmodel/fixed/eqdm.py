"""Equalizer and demapper, bit-true to the equalizer and demapper document."""
import numpy as np

from .. import defs

RECIP_SEED = np.array([int(np.floor(2.0 ** 31 / (2 ** 15 + 512 * i + 256) + 0.5)) for i in range(64)],
                      dtype=np.int64)
C_K = (5793, 12953, 26545, 53405)
INV_K = (32768, 6554, 1560, 386)
LLR_LIMIT = 31


def bitlen(values):
    values = np.asarray(values, dtype=np.int64)
    result = np.zeros_like(values)
    for bit in range(63):
        result = np.where((values >> bit) != 0, bit + 1, result)
    return result


def recip(d):
    """About 2^31 / d for a 16-bit d with bit 15 set."""
    d = np.asarray(d, dtype=np.int64)
    y0 = RECIP_SEED[(d >> 9) & 63]
    e = (1 << 32) - d * y0
    return (y0 * (e >> 15)) >> 16


def _scale_shift(values, amount):
    """floor(v / 2^amount) for amount >= 0, v * 2^-amount otherwise."""
    amount = np.asarray(amount, dtype=np.int64)
    return (np.asarray(values, dtype=np.int64) << np.maximum(-amount, 0)) >> np.maximum(amount, 0)


def equalize(spectra, estimates, noise_variances, chain_mask):
    """Combined symbol (xr, xi) with 13 fraction bits, Gs and lmax, per bin.

    spectra, estimates: int (chains, bins, 2) 16-bit {I, Q}; noise_variances:
    int (chains,) 16-bit words. Returns (points (bins, 2), gs (bins,), lmax).
    """
    spectra = np.asarray(spectra, dtype=np.int64)
    estimates = np.asarray(estimates, dtype=np.int64)
    bins = spectra.shape[1]
    enabled = [chain for chain in range(spectra.shape[0]) if (chain_mask >> chain) & 1]
    leading = {}
    weight = {}
    for chain in enabled:
        s = max(int(noise_variances[chain]) & 0xFFFF, 1)
        leading[chain] = 16 - s.bit_length()
        weight[chain] = int(recip(s << leading[chain]))
    lmax = max(leading.values()) if enabled else 0
    nr = np.zeros(bins, dtype=np.int64)
    ni = np.zeros(bins, dtype=np.int64)
    gs = np.zeros(bins, dtype=np.int64)
    for chain in enabled:
        shift = 16 + lmax - leading[chain]
        hwi = (estimates[chain, :, 0] * weight[chain]) >> shift
        hwq = (estimates[chain, :, 1] * weight[chain]) >> shift
        yi, yq = spectra[chain, :, 0], spectra[chain, :, 1]
        nr += hwi * yi + hwq * yq
        ni += hwi * yq - hwq * yi
        gs += hwi * estimates[chain, :, 0] + hwq * estimates[chain, :, 1]
    dt = gs + (1 << (23 - lmax))
    q = bitlen(dt) - 1
    d2 = _scale_shift(dt, q - 15)
    y2 = recip(d2)
    nr2 = np.clip(_scale_shift(nr, q - 15), -131072, 131071)
    ni2 = np.clip(_scale_shift(ni, q - 15), -131072, 131071)
    xr = (nr2 * y2) >> 18
    xi = (ni2 * y2) >> 18
    return np.stack([xr, xi], axis=-1), gs, lmax


def bit_metrics(axis_value, mod):
    """Metrics v0 .. v(m-1) of one axis, int (bins, m)."""
    m = mod + 1
    u = (np.asarray(axis_value, dtype=np.int64) * C_K[mod]) >> 17
    metrics = [u]
    t = u
    for order in range(1, m):
        t = 256 * (1 << (m - order)) - np.abs(t)
        metrics.append(t if order == 1 else -t)
    return np.stack(metrics, axis=-1)


def demap(points, gs, mod, llr_scale, lmax):
    """LLRs int (bins, 8) in [-31, 31], zero above the modulation's bits."""
    points = np.asarray(points, dtype=np.int64)
    gs = np.asarray(gs, dtype=np.int64)
    ls = llr_scale & 0xFFFF
    eg = np.maximum(0, bitlen(gs) - 17)
    g1 = gs >> eg
    w1 = g1 * ls
    e1 = np.maximum(0, bitlen(w1) - 17)
    g2 = w1 >> e1
    w2 = g2 * INV_K[mod]
    e2 = np.maximum(0, bitlen(w2) - 17)
    g3 = w2 >> e2
    sh = 53 - (eg + e1 + e2) - lmax
    metrics = np.concatenate([bit_metrics(points[:, 0], mod), bit_metrics(points[:, 1], mod)], axis=-1)
    product = metrics * g3[:, None]
    shift = sh[:, None]
    positive = np.maximum(shift, 1)
    rounded = np.where(shift > 0, (product + (np.int64(1) << (positive - 1))) >> positive,
                       product << np.maximum(-shift, 0))
    llrs = np.clip(rounded, -LLR_LIMIT, LLR_LIMIT)
    result = np.zeros((len(points), defs.MCH_LLR_NUM), dtype=np.int64)
    result[:, :llrs.shape[1]] = llrs
    return result


def llr_word(row):
    word = 0
    for index, value in enumerate(row):
        word |= (int(value) & ((1 << defs.MCH_LLR_W) - 1)) << (defs.MCH_LLR_W * index)
    return word


def llrs(spectra, estimates, noise_variances, chain_mask, mod, llr_scale):
    points, gs, lmax = equalize(spectra, estimates, noise_variances, chain_mask)
    return demap(points, gs, mod, llr_scale, lmax)


def frame(symbol_llrs, cut_short=False):
    """Output beats (user, last, data word) of one burst.

    symbol_llrs: per delivered symbol, int (data bins, 8). cut_short: the
    burst ended at a bad beat, so a terminator follows the data beats.
    """
    beats = []
    first = True
    for rows in symbol_llrs:
        for index, row in enumerate(rows):
            user = 0
            if first:
                user |= 1 << defs.MCH_OUT_USER_BURST_FIRST
                first = False
            if index == 0:
                user |= 1 << defs.MCH_OUT_USER_SYM_FIRST
            beats.append([user, 0, llr_word(row)])
    if cut_short:
        if beats:
            beats.append([1 << defs.MCH_OUT_USER_TERMINATOR, 1, 0])
    elif beats:
        beats[-1][1] = 1
    return [tuple(beat) for beat in beats]
