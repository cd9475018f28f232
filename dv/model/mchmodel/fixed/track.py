"""Tracking, bit-true to the tracking document."""
from dataclasses import dataclass

import numpy as np

from .. import defs
from .arith import saturate, wrap

TABLE = np.floor(32767 * np.sin(2 * np.pi * np.arange(257) / 1024) + 0.5).astype(np.int64)
ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)


def sin_cos(index):
    index = np.asarray(index, dtype=np.int64) & 1023
    quadrant = index >> 8
    r = index & 255
    low = TABLE[r]
    high = TABLE[256 - r]
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [low, high, -low], -high)
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [high, -low, -high], low)
    return sine, cosine


def table_index(phase24):
    return ((np.asarray(phase24, dtype=np.int64) + (1 << 13)) >> 14) & 1023


def rot(values, index):
    """values int (..., 2) times exp(-j*2*pi*i/1024), with the unit's rounding and saturation."""
    values = np.asarray(values, dtype=np.int64)
    sine, cosine = sin_cos(index)
    real = saturate((values[..., 0] * cosine + values[..., 1] * sine + (1 << 14)) >> 15, 16)
    imag = saturate((values[..., 1] * cosine - values[..., 0] * sine + (1 << 14)) >> 15, 16)
    return np.stack([real, imag], axis=-1)


def signed_bins(nlog2):
    n = 1 << nlog2
    bins = np.arange(n)
    return np.where(bins < n // 2, bins, bins - n)


def lattice_offset(pattern, pper, pspace, symbol):
    return int(pattern[symbol % pper]) % pspace


def lattice(nlog2, used, pspace, pattern, pper, symbol):
    """Class of every transmitted bin n (0 NULL, 1 DATA, 2 PILOT) for data symbol j."""
    k = signed_bins(nlog2)
    n = np.arange(1 << nlog2)
    is_used = (k != 0) & (np.abs(k) <= used // 2)
    offset = lattice_offset(pattern, pper, pspace, symbol)
    pilot = is_used & (n % pspace == offset)
    return np.where(pilot, 2, np.where(is_used, 1, 0))


def vector_angle(real, imag):
    """Angle of a 40-bit vector in 2^-16 cycles (0..65535) after normalisation to 16 bits."""
    real = int(real)
    imag = int(imag)
    magnitude = max(abs(real), abs(imag))
    shift = max(0, magnitude.bit_length() - 16)
    x = real >> shift
    y = imag >> shift
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << 15
    for i in range(14):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + ATAN[i]
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - ATAN[i]
    return angle & 0xFFFF


def _signed16(value):
    return int(wrap(value, 16))


def pilot_geometry(nlog2, used, pspace, offset):
    """(S2, C2): twice the distance between the half-band pilot centroids, and twice the lower one."""
    n = 1 << nlog2
    half = used // 2
    low_first_bin = n - half
    last_bin = n - 1

    def gap(x, y):
        return (x - y) % pspace

    first_hi = offset if offset else pspace
    last_hi = half - gap(half % pspace, offset)
    first_lo = low_first_bin + gap(offset, low_first_bin % pspace)
    last_lo = last_bin - gap(last_bin % pspace, offset)
    lower = first_lo + last_lo - 2 * n
    return (first_hi + last_hi) - lower, lower


def pilot_estimate(received, snapshot, classes, pilot_pn, nlog2, used, chain_mask, predicted_slope, pspace,
                   offset):
    """th (2^-16 cycles) and slope r (2^-24 cycles per bin) of one data symbol.

    received: int (chains, N, 2) at transmitted bins n (the FFT output moved
    by 4g); snapshot: int (chains, N, 2) H at the pilot bins of this symbol;
    offset: the symbol's lattice offset o. Returns (th, r, r_m).
    """
    k = signed_bins(nlog2)
    pilots = np.flatnonzero(np.asarray(classes) == 2)
    index = table_index((k[pilots] * predicted_slope) & 0xFFFFFF)
    sums = np.zeros((len(pilots), 2), dtype=np.int64)
    for chain in range(received.shape[0]):
        if not (chain_mask >> chain) & 1:
            continue
        z = rot(received[chain, pilots], index)
        h = np.asarray(snapshot[chain, pilots], dtype=np.int64)
        sums[:, 0] += (z[:, 0] * h[:, 0] + z[:, 1] * h[:, 1]) >> 4
        sums[:, 1] += (z[:, 1] * h[:, 0] - z[:, 0] * h[:, 1]) >> 4
    sums *= (1 - 2 * np.asarray(pilot_pn, dtype=np.int64)[pilots])[:, None]
    a_lo = wrap(sums[k[pilots] < 0].sum(axis=0), 40)
    a_hi = wrap(sums[k[pilots] > 0].sum(axis=0), 40)
    th_lo = vector_angle(a_lo[0], a_lo[1])
    th_hi = vector_angle(a_hi[0], a_hi[1])
    span, lower = pilot_geometry(nlog2, used, pspace, offset)
    r_d = (1 << 21) // max(span, 17)
    d = _signed16(th_hi - th_lo)
    r_m = (d * r_d) >> 12
    slope = (predicted_slope + r_m) & 0xFFFFFF
    th = (th_lo - (((r_m * lower) % (1 << 25)) >> 9)) & 0xFFFF
    return th, slope, r_m


def correct(values, th, slope, nlog2):
    """Rotate every bin k by exp(-j*2*pi*psi(k)), psi = (256 th + k r) mod 2^24."""
    k = signed_bins(nlog2)
    index = table_index((256 * th + k * slope) & 0xFFFFFF)
    return rot(values, index[None, :])


@dataclass
class LoopState:
    drift: int = 0
    drift_old: int = 0
    rate: int = 0
    predicted: int = 0
    th_previous: int = 0
    epoch_previous: int = 0
    shift_previous: int = 0
    has_previous: bool = False
    freq_pending: bool = False
    freq_epoch: int = 0
    slip_pending: bool = False
    slip_shift: int = 0
    fine: int = 0
    slips: int = 0
    stuffs: int = 0


def predicted_slope(drift_used, shift, nlog2):
    return ((256 * shift - drift_used) * (1 << (16 - nlog2))) & 0xFFFFFF


def correction_delay(nlog2):
    """Windows from the one a correction is derived from to the one it acts on (D of the burst buffer).

    The include's MCH_FB_DELAY_<N> where it exists, else the burst buffer document's 2 + ceil(4,424 / N).
    """
    n = 1 << nlog2
    return defs.DEFS.get("MCH_FB_DELAY_%d" % n, 2 + -(-4424 // n))


def loop_update(state, th, r_m, drift_used, epoch, shift, nlog2, cp, step, loop_word, hyst_word, symbol=None):
    """One good symbol's loop update. Returns (frequency step or None, slip request +1/-1 or None).

    shift is the symbol's window shift relative to the FULL window (s of the
    document), used for the pair comparisons. Given the data symbol index j,
    the fine-timing shift is taken out of the window error: s of symbol D - 1
    is the fine shift f, and the window error and the slip hold use u = s - f.
    Without j the whole of s counts as window error.
    """
    kf = loop_word & 0xF
    kt = (loop_word >> 8) & 0xF
    kv = (loop_word >> 12) & 0xF
    hysteresis = hyst_word & 0xFF
    n = 1 << nlog2

    # second-order drift loop: the rate V (2^-16 samples per symbol) is off when kv = 0
    measured = drift_used - ((r_m * n) >> 16)
    state.drift_old = state.drift
    ahead = _signed16(state.drift + (state.rate >> 8))
    error = measured - ahead
    state.drift = _signed16(ahead + (error >> kt))
    if kv:
        state.rate = int(wrap(state.rate + ((error << 8) >> kv), 18))
    state.predicted = _signed16(state.drift + (state.rate >> 7))

    frequency = None
    if state.freq_pending and epoch != state.freq_epoch:
        state.freq_pending = False
    if state.has_previous and epoch == state.epoch_previous and shift == state.shift_previous:
        phi_g = (4 * step * cp * (1 << (16 - nlog2))) & 0xFFFF
        error = _signed16(th - state.th_previous - phi_g)
        r_s = (1 << 25) // (n + cp)
        value = (error * r_s) >> (9 + kf)
        if value != 0 and not state.freq_pending:
            frequency = value
            state.freq_pending = True
            state.freq_epoch = epoch
    state.th_previous = th
    state.epoch_previous = epoch
    state.shift_previous = shift
    state.has_previous = True

    if symbol is not None and symbol == correction_delay(nlog2) - 1:
        state.fine = shift & 0xFFF
    tracking_shift = (shift - state.fine) & 0xFFF

    request = None
    if state.slip_pending and tracking_shift != state.slip_shift:
        state.slip_pending = False
    window_error = state.drift - 256 * _signed16(wrap(tracking_shift, 12))
    if not state.slip_pending:
        if window_error > 128 + hysteresis:
            request = 1
        elif window_error < -(128 + hysteresis):
            request = -1
        if request is not None:
            state.slip_pending = True
            state.slip_shift = tracking_shift
            if request > 0:
                state.slips = min(255, state.slips + 1)
            else:
                state.stuffs = min(255, state.stuffs + 1)
    return frequency, request
