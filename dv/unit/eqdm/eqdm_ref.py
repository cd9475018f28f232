"""Equalizer and demapper arithmetic, transcribed from the unit document with NumPy."""
import numpy as np

BITS_PER_AXIS = {0: 1, 1: 2, 2: 3, 3: 4}
CK = {0: 5793, 1: 12953, 2: 26545, 3: 53405}
INVK = {0: 32768, 1: 6554, 2: 1560, 3: 386}
LLR_MAX = 31


def bitlen(value):
    value = np.asarray(value, dtype=object)
    return np.vectorize(lambda v: int(v).bit_length(), otypes=[np.int64])(value)


def recip_seed():
    return np.array([int(np.floor(2.0**31 / (2**15 + 512 * i + 256) + 0.5)) for i in range(64)], dtype=np.int64)


SEED = recip_seed()


def recip(d):
    d = np.asarray(d, dtype=np.int64)
    assert np.all((d >> 15) == 1)
    y0 = SEED[(d >> 9) & 63]
    e = (1 << 32) - d * y0
    e1 = e >> 15
    return (y0 * e1) >> 16


def leading_zeros16(s):
    return 16 - bitlen(s)


def equalize(y, h, nv, mask):
    """y, h: int arrays (chains, bins, 2) as (I, Q); nv: (chains,).

    Returns xr, xi (the symbol with 13 fraction bits), gs and lmax.
    """
    chains, bins = y.shape[0], y.shape[1]
    enabled = [c for c in range(chains) if (mask >> c) & 1]
    lz = {c: int(leading_zeros16(max(int(nv[c]), 1))) for c in enabled}
    w = {c: int(recip(np.array([max(int(nv[c]), 1) << lz[c]]))[0]) for c in enabled}
    lmax = max(lz.values()) if enabled else 0
    nr = [0] * bins
    ni = [0] * bins
    gs = [0] * bins
    for c in enabled:
        for b in range(bins):
            yi, yq = int(y[c, b, 0]), int(y[c, b, 1])
            hi, hq = int(h[c, b, 0]), int(h[c, b, 1])
            hwi = (hi * w[c]) >> (16 + lmax - lz[c])
            hwq = (hq * w[c]) >> (16 + lmax - lz[c])
            nr[b] += hwi * yi + hwq * yq
            ni[b] += hwi * yq - hwq * yi
            gs[b] += hwi * hi + hwq * hq
    xr = np.zeros(bins, dtype=np.int64)
    xi = np.zeros(bins, dtype=np.int64)
    for b in range(bins):
        dt = gs[b] + (1 << (23 - lmax))
        q = dt.bit_length() - 1
        d2 = dt >> (q - 15) if q >= 15 else dt << (15 - q)
        y2 = int(recip(np.array([d2]))[0])
        n2r = nr[b] >> (q - 15) if q >= 15 else nr[b] << (15 - q)
        n2i = ni[b] >> (q - 15) if q >= 15 else ni[b] << (15 - q)
        n2r = max(-131072, min(131071, n2r))
        n2i = max(-131072, min(131071, n2i))
        xr[b] = (n2r * y2) >> 18
        xi[b] = (n2i * y2) >> 18
    return xr, xi, gs, lmax


def axis_metrics(x, mod):
    m = BITS_PER_AXIS[mod]
    u = (np.asarray(x, dtype=np.int64) * CK[mod]) >> 17
    t = [u]
    for i in range(1, m):
        t.append(256 * (1 << (m - i)) - np.abs(t[-1]))
    v = [t[0]] + ([t[1]] if m > 1 else []) + [-ti for ti in t[2:]]
    return v


def scale_words(gs, lmax, ls, mod):
    out = []
    for g in gs:
        g = int(g)
        eg = max(0, g.bit_length() - 17)
        g1 = g >> eg
        w1 = g1 * ls
        e1 = max(0, w1.bit_length() - 17)
        g2 = w1 >> e1
        w2 = g2 * INVK[mod]
        e2 = max(0, w2.bit_length() - 17)
        g3 = w2 >> e2
        out.append((g3, 53 - (eg + e1 + e2) - lmax))
    return out


def llr_value(v, g3, sh):
    p = int(v) * int(g3)
    if sh > 0:
        r = (p + (1 << (sh - 1))) >> sh
    else:
        r = p << (-sh)
    return max(-LLR_MAX, min(LLR_MAX, r))


def llrs(y, h, nv, mask, mod, ls):
    """Returns int array (bins, 8) of LLRs."""
    xr, xi, gs, lmax = equalize(y, h, nv, mask)
    vr = axis_metrics(xr, mod)
    vi = axis_metrics(xi, mod)
    metrics = vr + vi
    scale = scale_words(gs, lmax, ls, mod)
    result = np.zeros((len(xr), 8), dtype=np.int64)
    for b, (g3, sh) in enumerate(scale):
        for i, v in enumerate(metrics):
            result[b, i] = llr_value(v[b], g3, sh)
    return result


def pack(llr_row):
    word = 0
    for i, v in enumerate(llr_row):
        word |= (int(v) & 63) << (6 * i)
    return word
