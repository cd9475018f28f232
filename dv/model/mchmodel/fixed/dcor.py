"""Double correlator, bit-true to the double correlator document."""
import numpy as np

from .. import defs
from .arith import wrap

S_WIDTH = 30
LAG_WIDTH = 20


def second_correlation(metric, cp):
    """S(d) over the beats from the first one (index 0), with M = 0 before it."""
    metric = np.asarray(metric, dtype=np.int64)
    half = cp // 2
    delayed = np.zeros_like(metric)
    delayed[half:] = metric[:-half]
    product = (metric * delayed) >> 16
    total = np.cumsum(product)
    result = total.copy()
    result[half:] -= total[:-half]
    return wrap(result, S_WIDTH)


def frac(fraction, value):
    """floor(f v / 2^16) formed as the unit does, with two 16 x 16 products."""
    return fraction * (value >> 16) + ((fraction * (value & 0xFFFF)) >> 16)


def backoff_samples(word, nlog2, cp):
    """Back-off z of one burst from the BACKOFF word: round(cN N + cCP CP), half up."""
    bo_n = int(wrap(word & 0xFFFF, 16))
    bo_cp = int(wrap((word >> 16) & 0xFFFF, 16))
    return ((bo_n << nlog2) + 4 * bo_cp * cp + (1 << 15)) >> 16


def geometry(open_time, nlog2, cp, win, pairs, space, span):
    pairs = min(max(pairs, 1), 5)
    delta = space * ((1 << nlog2) + cp)
    base = open_time - span
    length = win + 2 * span
    length += length & 1
    return dict(base=base, delta=delta, length=length, pairs=pairs)


def allowances(cp, span, lead):
    """(g, a): the peak allowance min(CP, span - 1) and the early allowance min(CP/2, lead + MCH_REACH_EARLY)."""
    return min(cp, span - 1), min(cp // 2, lead + defs.MCH_REACH_EARLY)


def own_bits(value):
    """bitlen of a 30-bit own term S, 0 for 0."""
    return (int(value) & ((1 << S_WIDTH) - 1)).bit_length()


def peak_index(curve, low, high, delivered):
    """The first maximum of curve over low .. high among the delivered positions, or None."""
    region = np.arange(low, high + 1)
    region = region[delivered[region]]
    if not len(region):
        return None
    return int(region[int(np.argmax(curve[region]))])


def edge_search(curve, ip, span, x_limit, y_limit, delivered, compare=None):
    """(Lf, R, left usable, right usable) around the peak at ip.

    R is the first delivered i in ip+1 .. ip+span below y_limit, or ip + span; Lf the largest i in
    max(ip - span, 0) .. ip-1 below x_limit, or max(ip - span, 0). A search without an edge that reached its
    span limit is still usable (the cut span). It is not usable when the left scan was clamped at index 0
    (ip - span < 0) or the right search stopped before ip + span at the last delivered position.
    compare(value, limit) is value < limit unless given.
    """
    below = compare or (lambda value, limit: value < limit)
    right = None
    reached = ip
    for i in range(ip + 1, min(ip + span, len(curve) - 1) + 1):
        if not delivered[i]:
            break
        reached = i
        if below(curve[i], y_limit):
            right = i
            break
    low = max(ip - span, 0)
    left = None
    for i in range(ip - 1, low - 1, -1):
        if below(curve[i], x_limit):
            left = i
            break
    left_usable = left is not None or ip - span >= 0
    right_usable = right is not None or reached == ip + span
    return (low if left is None else left, ip + span if right is None else right, left_usable,
            right_usable)


def refusal(peak_value, threshold, lag_index, win, cp, early, pairs, own_first, own_last, edges=(True, True)):
    """None for a found window, else why not: 'threshold', 'edge' (a search without an edge clamped at
    index 0 or cut at the last delivered position), 'region' (j outside -(a + CP/2) .. W'-1) or 'passes'
    (the first and last passes' own terms more than MCH_PASS_SPREAD bits apart)."""
    if peak_value < threshold:
        return "threshold"
    if not all(edges):
        return "edge"
    if not -(early + cp // 2) <= lag_index <= win - 1:
        return "region"
    if pairs > 1 and abs(own_first - own_last) > defs.MCH_PASS_SPREAD:
        return "passes"
    return None


def lag_read(lag_index, peak_allowance):
    """(record entry, window_clamp) of a found window: the lags are read at max(j, -g), entry j + g."""
    return max(lag_index, -peak_allowance) + peak_allowance, lag_index < -peak_allowance


def decide(metric, lags, first_time, open_time, nlog2, cp, win, pairs, space, span, edge_x, edge_y, backoff,
           threshold, late=False, *, lead):
    """The decision of one armed window.

    metric: int (T,) beats from the first beat of the configuration, whose
    position is first_time; lags: int (T, 3, 2) normalised lags of the same
    beats. Register words are raw (EDGE_X, EDGE_Y, BACKOFF, THRESH), and the back-off
    comes from the BACKOFF word, N and CP; span is
    the effective span. lead is the controller's positions from the earliest
    opening to the opening (zero when late). Returns a dict with found,
    timing, peak, lags (3, 2), flags and, for checking, the curve, ip, left,
    right, hold index, the own-term bit lengths e0 and eL at ip, decided (pd) and
    lag_index (j) where the edges were searched, lag_entry (j + g of the record
    read) when found, and refused: None when found or below the threshold,
    'edge' when a search without an edge was clamped at index 0 or cut at the
    last delivered position, 'region' when j lies outside the binding region and
    'passes' when the own terms differ by more than MCH_PASS_SPREAD bits.
    """
    n = 1 << nlog2
    shape = geometry(open_time, nlog2, cp, win, pairs, space, span)
    base, delta, length, pairs = shape["base"], shape["delta"], shape["length"], shape["pairs"]
    second = second_correlation(metric, cp)
    lags = np.asarray(lags, dtype=np.int64)
    curve = np.zeros(length, dtype=np.int64)
    peak_allowance, early = allowances(cp, span, lead)
    # the lag record runs from the peak region's first index span - g to the window's last one
    record = win + peak_allowance
    lag_sum = np.zeros((record, 3, 2), dtype=np.int64)
    index = np.arange(length)
    own = []
    for k in range(pairs):
        positions = base + k * delta + index - first_time
        delivered = (positions >= 0) & (positions < len(second))
        values = np.zeros(length, dtype=np.int64)
        values[delivered] = second[positions[delivered]]
        own.append(values)
        curve = wrap(curve + values, 32)
        lag_positions = positions[span - peak_allowance:span + win]
        lag_delivered = delivered[span - peak_allowance:span + win]
        lag_values = np.zeros((record, 3, 2), dtype=np.int64)
        lag_values[lag_delivered] = lags[lag_positions[lag_delivered]]
        lag_sum = wrap(lag_sum + lag_values, LAG_WIDTH)

    x = edge_x & 0xFFFF
    y = edge_y & 0xFFFF
    z = backoff_samples(backoff, nlog2, cp)
    thr = threshold & 0x3FFFF
    thr_det = thr * pairs * (cp // 2)
    flags = 1 if late else 0

    crossing = np.flatnonzero(curve >= thr_det)
    hold_index = int(crossing[0]) if len(crossing) else None
    # the peak over the window proper widened by g on both sides, among the last pass's positions
    ip = peak_index(curve, span - peak_allowance, span + win - 1 + peak_allowance, delivered)
    peak_value = 0 if ip is None else int(curve[ip])
    if ip is None:
        ip = span - peak_allowance
    peak_word = min((1 << 16) - 1, peak_value // (8 * pairs * cp))
    result = dict(found=False, timing=0, peak=peak_word, lags=np.zeros((3, 2), dtype=np.int64), flags=flags,
                  curve=curve, ip=ip, left=None, right=None, hold_index=hold_index, base=base, delta=delta,
                  refused=None, e0=None, el=None, decided=None, lag_index=None)
    if peak_value < thr_det:
        return result

    left, right, left_usable, right_usable = edge_search(curve, ip, span, frac(x, peak_value),
                                                         frac(y, peak_value), delivered)
    # own terms: pass 0's bit length stored beside T, read as 0 where pass 0 never delivered the position
    own_first = own_bits(own[0][ip])
    own_last = own_bits(own[-1][ip])
    decided = ((left + right) >> 1) - z
    lag_index = decided - span
    result.update(left=left, right=right, e0=own_first, el=own_last, decided=decided, lag_index=lag_index)
    refused = refusal(peak_value, thr_det, lag_index, win, cp, early, pairs, own_first, own_last,
                      (left_usable, right_usable))
    if refused is not None:
        result.update(refused=refused)
        return result

    timing = base + (pairs - 1) * delta + decided - (n - 1)
    entry, clamp = lag_read(lag_index, peak_allowance)
    if clamp:
        flags |= 1 << 9
    result.update(found=True, timing=timing, lags=lag_sum[entry], flags=flags, lag_entry=entry)
    return result
