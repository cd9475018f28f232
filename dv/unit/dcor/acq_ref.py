"""Bit-true reference of the coarse detector, double correlator and fractional estimator.

A plain NumPy transcription of the three unit documents, used for the expected values of
the double correlator's own testbench.
"""
import math

import numpy as np

RECIP = [int(math.floor(2 ** 26 / (513 + 2 * i) + 0.5)) for i in range(256)]
ATAN = [int(math.floor(math.atan(2.0 ** -i) * 2 ** 32 / (2 * math.pi) + 0.5)) for i in range(20)]
MET_MAX = (1 << 18) - 1
COMP = [int(math.floor(16384 * 10 ** (j / 40) + 0.5)) for j in range(12)]
COMP_LIMIT = 96
OFFSET_MOD = 1024
# early allowance of the binding region on top of the lead, and the largest bit-length
# difference of the first and last passes' own terms at the peak
REACH_EARLY = 80
PASS_SPREAD = 3


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


# coarse detector

def window_sum(terms, length):
    """Sum of terms[d-length+1 .. d], with terms before index 0 taken as zero."""
    cumulative = np.cumsum(terms, axis=0)
    shifted = np.zeros_like(cumulative)
    shifted[length:] = cumulative[:-length]
    return cumulative - shifted


def compensate(samples, offset, relatch=0):
    """Gain compensation: each sample rescaled to the loop offset of its chain's reference sample,
    the first sample before index relatch and the sample at relatch from there on."""
    samples = np.array(samples, dtype=np.int64)
    out = np.zeros_like(samples)
    for chain in range(samples.shape[0]):
        for index in range(samples.shape[1]):
            reference = int(offset[chain][relatch if index >= relatch else 0])
            code = (reference - int(offset[chain][index])) % OFFSET_MOD
            if code >= OFFSET_MOD // 2:
                code -= OFFSET_MOD
            code = max(-COMP_LIMIT, min(COMP_LIMIT, code))
            shift, rest = divmod(code, 12)
            factor = COMP[rest] << (shift + 8)
            for part in range(2):
                value = (int(samples[chain, index, part]) * factor + (1 << 21)) >> 22
                out[chain, index, part] = max(-2048, min(2047, value))
    return out


def cdet(samples, nlog2, mask, offset=None, relatch=0, floor=0):
    """samples: int (4, T, 2) of (I, Q) from the first sample after the arming; offset: int (4, T)
    loop offsets of the same samples, or None for none; relatch: index of the relatch sample.

    floor: the energy floor f in LSB^2 per chain and sample (DET_FLOOR[15:0]).
    Returns M (T,) and lags (T, 3, 2) as the unit sends them.
    """
    n = 1 << nlog2
    floor_den = (floor & 0xFFFF) * bin(mask & 0xF).count("1") * n
    samples = np.array(samples, dtype=np.int64)
    if offset is not None:
        samples = compensate(samples, offset, relatch)
    chains, length = samples.shape[0], samples.shape[1]
    for chain in range(chains):
        if not (mask >> chain) & 1:
            samples[chain] = 0
    re = samples[..., 0]
    im = samples[..., 1]

    def delayed(values, lag):
        out = np.zeros_like(values)
        out[:, lag:] = values[:, :length - lag]
        return out

    lags = []
    for k in (1, 2, 3):
        lag = k * n // 4
        dre = delayed(re, lag)
        dim = delayed(im, lag)
        prod_re = (re * dre + im * dim).sum(axis=0)
        prod_im = (im * dre - re * dim).sum(axis=0)
        lags.append((window_sum(prod_re, n - lag), window_sum(prod_im, n - lag)))
    power = (re * re + im * im).sum(axis=0)
    full = window_sum(power, n)
    half = window_sum(power, n // 2)

    metric = np.zeros(length, dtype=np.int64)
    norm = np.zeros((length, 3, 2), dtype=np.int64)
    for d in range(length):
        mags = []
        for k in range(3):
            a = abs(int(lags[k][0][d]))
            b = abs(int(lags[k][1][d]))
            h, l = max(a, b), min(a, b)
            mags.append(max(h, h - (h >> 3) + (l >> 1)))
        q = sum(mags)
        eh = int(half[d])
        den = 2 * eh
        if den == 0 or den < floor_den or int(full[d]) > den + (eh >> 1) + (eh >> 2):
            continue
        k = den.bit_length() - 1
        m = den >> (k - 17) if k >= 17 else den << (17 - k)
        y0 = RECIP[(m >> 9) & 255]
        t = (m * y0) >> 17
        e = (1 << 18) - t
        y = (y0 * e) >> 17
        qs = q >> (k - 15) if k >= 15 else q << (15 - k)
        qs = min(qs, MET_MAX)
        metric[d] = min(MET_MAX, (qs * y + (1 << 15)) >> 16)
        for lag in range(3):
            for part in range(2):
                v = int(lags[lag][part][d])
                vs = v >> (k - 15) if k >= 15 else v << (15 - k)
                vs = max(-(1 << 17), min((1 << 17) - 1, vs))
                out = (vs * y + (1 << 17)) >> 18
                norm[d, lag, part] = max(-(1 << 15), min((1 << 15) - 1, out))
    return metric, norm


# double correlator

def second_correlation(metric, cp):
    half = cp // 2
    metric = np.asarray(metric, dtype=np.int64)
    delayed = np.zeros_like(metric)
    delayed[half:] = metric[:-half]
    prod = (metric * delayed) >> 16
    return window_sum(prod, half)


def frac_of(fraction, value):
    return fraction * (value >> 16) + ((fraction * (value & 0xFFFF)) >> 16)


def signed16(value):
    value &= 0xFFFF
    return value - ((value & 0x8000) << 1)


def backoff_samples(word, n, cp):
    """Back-off z of a BACKOFF word: cN in [15:0] (Q0.16), cCP in [31:16] (Q2.14)."""
    size_coef, cp_coef = signed16(word), signed16(word >> 16)
    return (size_coef * n + 4 * cp_coef * cp + (1 << 15)) >> 16


def searched_length(cfg):
    """A late window searches its opening to start + W - 1 only."""
    if cfg.get("late") and cfg["open"] > cfg["start"]:
        return cfg["start"] + cfg["win"] - cfg["open"]
    return cfg["win"]


def dcor(first_time, metric, lags, cfg):
    """Decision of one window.

    first_time: sample time of the beat marked first; metric and lags run on from it.
    cfg: dict with n, cp, win, pairs, spacing, open, edge_x, edge_y, backoff, span, thresh, late, lead.
    """
    n, cp, win = cfg["n"], cfg["cp"], searched_length(cfg)
    pairs = min(max(cfg["pairs"], 1), 5)
    span_default = n // 2 + cp
    span = cfg["span"]
    if span == 0 or span > span_default:
        span = span_default
    delta = cfg["spacing"] * (n + cp)
    base = cfg["open"] - span
    length = win + 2 * span + (win & 1)
    s_values = second_correlation(metric, cp)
    stop = first_time + len(metric)

    def s_at(position):
        if first_time <= position < stop:
            return int(s_values[position - first_time])
        return 0

    def lag_at(position):
        if first_time <= position < stop:
            return [int(v) for v in np.asarray(lags[position - first_time]).reshape(-1)]
        return [0] * 6

    curve = [0] * length
    for k in range(pairs):
        for i in range(length):
            curve[i] += s_at(base + k * delta + i)
    # own terms: bit length of pass 0's term (zero where pass 0 was never delivered) and of the last pass's
    first_bits = [s_at(base + i).bit_length() for i in range(length)]
    # the lag record covers lag indices -g .. W'-1, the peak region's left allowance included
    allowance = min(cp, span - 1)
    lag_acc = {j: [0] * 6 for j in range(-allowance, win)}
    for k in range(pairs):
        for j in lag_acc:
            values = lag_at(base + k * delta + span + j)
            for part in range(6):
                lag_acc[j][part] += values[part]

    kcp = pairs * (cp // 2)
    thr_det = cfg["thresh"] * kcp
    last_base = base + (pairs - 1) * delta
    delivered = [first_time <= last_base + i < stop for i in range(length)]
    early = min(cp // 2, cfg["lead"] + REACH_EARLY)
    region = range(span - allowance, span + win + allowance)
    region_delivered = [i for i in region if delivered[i]]
    result = dict(span=span, base=base, delta=delta, length=length, curve=curve, allowance=allowance,
                  early=early, region=(region.start, region.stop - 1))
    hold_index = next((i for i in range(length) if delivered[i] and curve[i] >= thr_det), None)
    hold = hold_index is not None
    if region_delivered:
        peak_index = max(region_delivered, key=lambda i: (curve[i], -i))
        peak = curve[peak_index]
    else:
        peak_index, peak = None, 0
    above = bool(region_delivered) and peak >= thr_det
    result.update(hold=hold, hold_position=None if hold_index is None else last_base + hold_index,
                  above=above, peak=peak, peak_index=peak_index,
                  peak_report=min(0xFFFF, peak // (8 * pairs * cp)))
    flags = 1 if cfg.get("late") else 0
    if not above:
        result.update(found=False, timing=0, lags=[0] * 6, flags=flags, left=None, right=None)
        return result

    # right edge while the last pass streams, left edge by the backward scan clamped at index 0
    right_limit = frac_of(cfg["edge_y"], peak)
    right, right_found = peak_index + span, False
    searched_to = peak_index
    for i in range(peak_index + 1, min(peak_index + span, length - 1) + 1):
        if not delivered[i]:
            break
        searched_to = i
        if curve[i] < right_limit:
            right, right_found = i, True
            break
    left_limit = frac_of(cfg["edge_x"], peak)
    floor = max(peak_index - span, 0)
    left, left_found = floor, False
    for i in range(peak_index - 1, floor - 1, -1):
        if curve[i] < left_limit:
            left, left_found = i, True
            break

    mid = (left + right) >> 1
    z = backoff_samples(cfg["backoff"], n, cp)
    decided = mid - z
    lag_index = decided - span
    first_term = first_bits[peak_index]
    last_term = s_at(last_base + peak_index).bit_length()
    in_region = -(early + cp // 2) <= lag_index <= win - 1
    own_terms = pairs == 1 or abs(first_term - last_term) <= PASS_SPREAD
    # A search without an edge stands at its span limit, unless the left scan was clamped at index 0 or the
    # right search ran out of delivered positions before ip + span; then the window is refused.
    left_clamped = not left_found and peak_index - span < 0
    right_cut = not right_found and searched_to < peak_index + span
    edges = not (left_clamped or right_cut)
    result.update(left=left, right=right, left_found=left_found, right_found=right_found, decided=decided,
                  lag_index=lag_index, backoff=z, first_term=first_term, last_term=last_term,
                  in_region=in_region, own_terms=own_terms, edges=edges, left_clamped=left_clamped,
                  right_cut=right_cut)
    if not (edges and in_region and own_terms):
        result.update(found=False, timing=0, lags=[0] * 6, flags=flags)
        return result
    # read at max(j, -g); window_clamp only below the record
    lag_read = max(lag_index, -allowance)
    if lag_index < -allowance:
        flags |= 1 << 9
    result.update(found=True, timing=last_base + decided - (n - 1), lags=lag_acc[lag_read], flags=flags,
                  lag_read=lag_read, lags_at_open=lag_acc[0] if win > 0 else None)
    return result


# fractional estimator

def cordic_angle(x, y):
    if x < 0:
        x, y, z = -x, -y, 1 << 31
    else:
        z = 0
    for i in range(20):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return wrap32(z)


def frac(found, timing, lags, cfg):
    """Fractional offset word (16-bit pattern) for one decision."""
    if not found:
        return 0
    n, cp = cfg["n"], cfg["cp"]
    pairs = min(max(cfg["pairs"], 1), 5)
    tm = timing + n - 1 - (((pairs - 1) * cfg["spacing"] * (n + cp)) >> 1)
    dt = wrap32(tm - cfg["start"])
    ramp = wrap32(cfg.get("ramp", 0))
    freq = wrap32(cfg["dopp"] + ((ramp * dt) >> 24))
    angles = []
    for k in (1, 2, 3):
        angle = cordic_angle(lags[2 * (k - 1)], lags[2 * (k - 1) + 1])
        angles.append(wrap32(angle - freq * k * (n // 4)))
    a1, a2, a3 = angles
    r2 = wrap32(2 * a1 - a2)
    r3 = wrap32(3 * a1 - a3)
    e1 = a1 >> 14
    d2 = -(r2 >> 15)
    d3 = -(((r3 >> 14) * 21845) >> 16)
    w = cfg["weights"]
    w1, w2, w3 = w & 0xFF, (w >> 8) & 0xFF, (w >> 16) & 0xFF
    acc = (w1 + w2 + w3) * e1 + w2 * d2 + w3 * d3
    e16 = acc >> 8
    v = (e16 + 4) >> 3
    return v & 0x7FFF | (0x8000 if v & 0x4000 else 0)
