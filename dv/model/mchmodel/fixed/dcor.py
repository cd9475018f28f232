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


def outside_reach(curve, ip, left, right, span, win, cp, lead, delivered=None):
    """The first tested curve index outside the reach with a curve above T(ip), or None.

    left and right are the edges, or None where the search found none. The
    reach runs from span - min(CP, lead + 16, span - 1) to
    span + W' - 1 + min(CP, span - 1). Tested are the indices between the
    edges, and the span limit itself on a side without an edge. On the right
    only the indices that the last pass delivered (a bool mask) are seen.
    """
    low = span - min(cp, lead + defs.MCH_REACH_EARLY, span - 1)
    high = span + win - 1 + min(cp, span - 1)
    first = ip - span if left is None else left + 1
    last = ip + span if right is None else right - 1
    tested = np.arange(first, last + 1)
    if delivered is not None:
        tested = tested[(tested < ip) | delivered[tested]]
    tested = tested[(tested < low) | (tested > high)]
    above = tested[curve[tested] > curve[ip]]
    return int(above[0]) if len(above) else None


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
    right, hold index and outside, the index that failed the reach or None.
    """
    n = 1 << nlog2
    shape = geometry(open_time, nlog2, cp, win, pairs, space, span)
    base, delta, length, pairs = shape["base"], shape["delta"], shape["length"], shape["pairs"]
    second = second_correlation(metric, cp)
    lags = np.asarray(lags, dtype=np.int64)
    curve = np.zeros(length, dtype=np.int64)
    lag_sum = np.zeros((win, 3, 2), dtype=np.int64)
    index = np.arange(length)
    for k in range(pairs):
        positions = base + k * delta + index - first_time
        delivered = (positions >= 0) & (positions < len(second))
        values = np.zeros(length, dtype=np.int64)
        values[delivered] = second[positions[delivered]]
        curve = wrap(curve + values, 32)
        lag_positions = positions[span:span + win]
        lag_delivered = delivered[span:span + win]
        lag_values = np.zeros((win, 3, 2), dtype=np.int64)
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
    window = curve[span:span + win]
    ip = span + int(np.argmax(window))
    peak_value = int(curve[ip])
    peak_word = min((1 << 16) - 1, peak_value // (8 * pairs * cp))
    result = dict(found=False, timing=0, peak=peak_word, lags=np.zeros((3, 2), dtype=np.int64), flags=flags,
                  curve=curve, ip=ip, left=None, right=None, hold_index=hold_index, base=base, delta=delta,
                  outside=None)
    if peak_value < thr_det:
        return result

    right_limit = frac(y, peak_value)
    right_edge = None
    for i in range(ip + 1, min(ip + span, length - 1) + 1):
        if curve[i] < right_limit:
            right_edge = i
            break
    left_limit = frac(x, peak_value)
    left_edge = None
    for i in range(ip - 1, ip - span - 1, -1):
        if i >= 0 and curve[i] < left_limit:
            left_edge = i
            break
    right = ip + span if right_edge is None else right_edge
    left = ip - span if left_edge is None else left_edge

    # a higher curve outside the reach means the burst lies outside the window
    outside = outside_reach(curve, ip, left_edge, right_edge, span, win, cp, lead, delivered)
    if outside is not None:
        result.update(left=left, right=right, outside=outside)
        return result

    middle = (left + right) >> 1
    decided = middle - z
    timing = base + (pairs - 1) * delta + decided - (n - 1)
    lag_index = decided - span
    clamped = min(max(lag_index, 0), win - 1)
    if clamped != lag_index:
        flags |= 1 << 9
    result.update(found=True, timing=timing, lags=lag_sum[clamped], flags=flags, left=left, right=right,
                  decided=decided)
    return result
