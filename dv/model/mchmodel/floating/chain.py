"""The floating twin of the bit-true chain: the same steps and rules, without quantization.

Each function mirrors the unit document's arithmetic with real numbers, so
that a target run can set the fixed chain's results against these on the
same bursts.
"""
import numpy as np

from .. import defs
from ..fixed import cdet as fixed_cdet, ctrl, dcor as fixed_dcor, track as fixed_track
from ..tables import G_STEPS, qpsk_point, rotation


def metric_and_lags(samples, nlog2, chain_mask, floor_word=0):
    """M = sum of |P| over 2 EH and the lags P/den, per sample from index 0 (zero before).

    Beats whose den lies below the energy floor f C N, or whose EF exceeds 2.75 EH, are zero, as in the
    bit-true detector.
    """
    n = 1 << nlog2
    enabled = [chain for chain in range(samples.shape[0]) if (chain_mask >> chain) & 1]
    selected = np.asarray(samples[enabled], dtype=complex)
    quarter = n // 4

    def windowed(values, length):
        total = np.cumsum(values, axis=-1)
        result = total.copy()
        result[..., length:] -= total[..., :-length]
        return result

    lags = []
    for lag, length in ((quarter, 3 * quarter), (2 * quarter, 2 * quarter), (3 * quarter, quarter)):
        product = np.zeros_like(selected)
        product[:, lag:] = selected[:, lag:] * np.conj(selected[:, :-lag])
        lags.append(windowed(product, length).sum(axis=0))
    power = np.abs(selected) ** 2
    ef = windowed(power, n).sum(axis=0)
    eh = windowed(power, n // 2).sum(axis=0)
    den = 2 * eh
    live = (den > 0) & (den >= (floor_word & 0xFFFF) * len(enabled) * n) & ~(ef > 2.75 * eh)
    safe = np.where(live, den, 1.0)
    metric = np.where(live, sum(np.abs(p) for p in lags) / safe, 0.0)
    normalised = np.stack([np.where(live, p / safe, 0) for p in lags], axis=-1)
    return metric, normalised


def own_bits(value):
    """The bit length that the bit-true unit gives an own term S of 16 fraction bits, 0 below one LSB."""
    scaled = float(value) * 65536.0
    return int(np.floor(np.log2(scaled))) + 1 if scaled >= 1.0 else 0


def decide(metric, lags, first_time, open_time, nlog2, cp, win, pairs, space, span, x, y, backoff, threshold, *,
           lead):
    """The double correlator's rules on real values; threshold and fractions as real numbers."""
    n = 1 << nlog2
    shape = fixed_dcor.geometry(open_time, nlog2, cp, win, pairs, space, span)
    base, delta, length, pairs = shape["base"], shape["delta"], shape["length"], shape["pairs"]
    half = cp // 2
    delayed = np.zeros_like(metric)
    delayed[half:] = metric[:-half]
    total = np.cumsum(metric * delayed)
    second = total.copy()
    second[half:] -= total[:-half]
    curve = np.zeros(length)
    peak_allowance, early = fixed_dcor.allowances(cp, span, lead)
    # lags recorded from the peak region's first index span - g to the window's last one
    lag_sum = np.zeros((win + peak_allowance, 3), dtype=complex)
    index = np.arange(length)
    own = []
    for k in range(pairs):
        positions = base + k * delta + index - first_time
        delivered = (positions >= 0) & (positions < len(second))
        values = np.zeros(length)
        values[delivered] = second[positions[delivered]]
        own.append(values)
        curve += values
        window_positions = positions[span - peak_allowance:span + win]
        window_delivered = delivered[span - peak_allowance:span + win]
        lag_sum[window_delivered] += lags[window_positions[window_delivered]]
    ip = fixed_dcor.peak_index(curve, span - peak_allowance, span + win - 1 + peak_allowance, delivered)
    peak = 0.0 if ip is None else curve[ip]
    ip = span - peak_allowance if ip is None else ip
    thr_det = threshold * pairs * half
    result = dict(found=False, peak=peak / (pairs * half), curve=curve, ip=ip, refused=None)
    if peak < thr_det:
        return result
    left, right, left_usable, right_usable = fixed_dcor.edge_search(curve, ip, span, x * peak, y * peak, delivered)
    own_first, own_last = own_bits(own[0][ip]), own_bits(own[-1][ip])
    decided = ((left + right) >> 1) - backoff
    lag_index = decided - span
    result.update(left=left, right=right, decided=decided, lag_index=lag_index, e0=own_first, el=own_last)
    refused = fixed_dcor.refusal(peak, thr_det, lag_index, win, cp, early, pairs, own_first, own_last,
                                 (left_usable, right_usable))
    if refused is not None:
        result.update(refused=refused)
        return result
    entry, clamp = fixed_dcor.lag_read(lag_index, peak_allowance)
    result.update(found=True, timing=base + (pairs - 1) * delta + decided - (n - 1), lags=lag_sum[entry],
                  lag_entry=entry, window_clamp=clamp)
    return result


def fractional(lags, timing, nlog2, cp, pairs, space, start, dopp, ramp, weights):
    """Fractional offset in spacings, [-2, 2), with the same unwrapping rule."""
    n = 1 << nlog2
    tm = timing + n - 1 - (((pairs - 1) * space * (n + cp)) >> 1)
    frequency = dopp * 2.0 ** -32 + ramp * 2.0 ** -56 * (tm - start)
    angles = [np.angle(lags[k] * np.exp(-2j * np.pi * frequency * (k + 1) * n / 4)) / (2 * np.pi)
              for k in range(3)]
    a1, a2, a3 = angles
    r2 = (2 * a1 - a2) - np.round(2 * a1 - a2)
    r3 = (3 * a1 - a3) - np.round(3 * a1 - a3)
    e1 = 4 * a1
    estimate = (sum(weights) * e1 + weights[1] * (-2 * r2) + weights[2] * (-4 * r3 / 3)) / 256.0
    return ((estimate + 2.0) % 4.0) - 2.0


def derotate(samples, rel, dopp, ramp, frac, nlog2):
    n = 1 << nlog2
    rel = np.asarray(rel, dtype=np.float64)
    phase = (dopp * 2.0 ** -32 + frac / n) * rel + ramp * 2.0 ** -57 * rel * rel
    return samples * np.exp(-2j * np.pi * phase)


def spectrum(samples, nlog2):
    return np.fft.fft(samples, axis=-1) / 2 ** int(np.ceil(nlog2 / 2))


def integer_offset(short, full, v_codes, nlog2, chain_mask):
    n = 1 << nlog2
    grid = 4 * np.arange(n // 4)
    enabled = [chain for chain in range(short.shape[0]) if (chain_mask >> chain) & 1]
    z = (short[enabled][:, grid] * np.conj(full[enabled][:, grid])).sum(axis=0)
    values = np.array([np.sum(z * np.conj(rotation(v_codes[:, position]))) for position in range(len(G_STEPS))])
    metric = np.abs(values)
    return int(G_STEPS[int(np.argmax(metric))]), values


def used_mask(nlog2, used):
    n = 1 << nlog2
    signed = np.where(np.arange(n) < n // 2, np.arange(n), np.arange(n) - n)
    return (signed != 0) & (np.abs(signed) <= used // 2)


def channel_pass(short, full, tables, nlog2, cp, used, chain_mask, step, taps):
    """LS, combination, smoothing with the measured ramp removed, noise and fine timing in real numbers."""
    n = 1 << nlog2
    quarter = n // 4
    bins = np.arange(n)
    is_used = used_mask(nlog2, used)
    enabled = np.array([(chain_mask >> chain) & 1 for chain in range(full.shape[0])], dtype=bool)
    f = full[:, (bins + 4 * step) % n] * np.conj(qpsk_point(tables.x2[bins]))
    grid = bins[bins % 4 == 0]
    theta = 2 * np.pi * 4 * step * cp / n
    received = 4 * ((grid // 4 + step) % quarter)
    sh = short[:, received] * np.conj(qpsk_point(tables.x1[grid // 4])) * np.exp(1j * theta) / 2
    hc = np.where(is_used[None, :], f, 0)
    used_grid = is_used[grid]
    hc[:, grid[used_grid]] = (f[:, grid[used_grid]] + sh[:, used_grid]) / 2

    quarter_of = bins >> (nlog2 - 2)
    previous = bins - 1
    pairs_ok = is_used & (previous >= 0) & is_used[np.maximum(previous, 0)] & \
        (quarter_of[np.maximum(previous, 0)] == quarter_of)
    total_product = np.sum(f[enabled][:, pairs_ok] * np.conj(f[enabled][:, previous[pairs_ok]]))
    tau = -np.angle(total_product) / (2 * np.pi) * n

    centre = 1024 - 2 * sum(taps)
    signed = np.where(bins < n // 2, bins, bins - n)
    ramp = np.exp(-2j * np.pi * signed * tau / n)
    flat = hc * np.conj(ramp)
    weight = np.full(n, float(centre))
    interior = is_used.copy()
    total = np.zeros_like(hc)
    for index, tap in enumerate(taps, start=1):
        for other in (bins + index, bins - index):
            inside = (other >= 0) & (other < n)
            clipped = np.clip(other, 0, n - 1)
            counts = inside & is_used[clipped] & (quarter_of[clipped] == quarter_of)
            interior &= counts
            total += np.where(counts[None, :], tap * flat[:, clipped], 0)
            weight += np.where(counts, 0, tap)
    total += weight[None, :] * flat
    hs = np.where(is_used[None, :], total / 1024.0 * ramp, 0)
    hs[~enabled] = 0

    # the residual keeps the LS noise less its smoothed share; 53/64 is the mean LS noise with the grid bins
    share = (4 * sum(taps) ** 2 + 2 * sum(tap * tap for tap in taps)) / 2.0 ** 20
    residual = np.sum(np.abs(hc - hs) ** 2 * interior[None, :], axis=1)
    noise = np.where(enabled, residual / (interior.sum() * share * 53 / 64.0) / 256.0, 0)
    return dict(hs=hs, nv=noise, fine=tau - cp / 2.0, tau=tau)


def pilot_estimate(received, snapshot, classes, pilot_pn, nlog2, used, chain_mask, predicted_slope, pspace, offset):
    """th (cycles) and slope (cycles per bin) from the two half-band pilot sums."""
    n = 1 << nlog2
    signed = np.where(np.arange(n) < n // 2, np.arange(n), np.arange(n) - n)
    pilots = np.flatnonzero(np.asarray(classes) == 2)
    enabled = [chain for chain in range(received.shape[0]) if (chain_mask >> chain) & 1]
    z = received[enabled][:, pilots] * np.exp(-2j * np.pi * signed[pilots] * predicted_slope)
    products = (z * np.conj(snapshot[enabled][:, pilots])).sum(axis=0) * (1 - 2 * pilot_pn[pilots])
    low = products[signed[pilots] < 0].sum()
    high = products[signed[pilots] > 0].sum()
    span, lower = fixed_track.pilot_geometry(nlog2, used, pspace, offset)
    difference = (np.angle(high * np.conj(low))) / (2 * np.pi)
    slope_measured = difference / (max(span, 17) / 2.0)
    th = np.angle(low) / (2 * np.pi) - slope_measured * lower / 2.0
    return th, predicted_slope + slope_measured


def correct(values, th, slope, nlog2):
    n = 1 << nlog2
    signed = np.where(np.arange(n) < n // 2, np.arange(n), np.arange(n) - n)
    return values * np.exp(-2j * np.pi * (th + signed * slope))[None, :]


def output_pass(estimate, corrected, classes, pilot_pn, nlog2, update_shift, boost, pspace):
    """The pilot update with the deltas interpolated linearly between adjacent pilots of a half."""
    n = 1 << nlog2
    classes = np.asarray(classes)
    pilots = classes == 2
    if update_shift == 0 or boost == 0:
        return estimate.copy()
    hp = corrected * (1 - 2 * pilot_pn[:n])[None, :] / boost
    bins = np.arange(n)
    below = np.where(pilots, bins, -1)
    for half in (slice(0, n // 2), slice(n // 2, n)):
        segment = below[half]
        below[half] = np.maximum.accumulate(np.where(segment >= 0, segment, -1))
    has_delta = below >= 0
    first = np.maximum(below, 0)
    second = first + pspace
    half_end = np.where(bins < n // 2, n // 2, n)
    continued = has_delta & (second < half_end) & pilots[np.minimum(second, n - 1)]
    pilot_delta = hp - estimate
    d0 = pilot_delta[:, first]
    d1 = np.where(continued[None, :], pilot_delta[:, np.minimum(second, n - 1)], d0)
    weight = np.where(continued, (bins - first) / pspace, 0.0)
    delta = np.where(has_delta[None, :], d0 + (d1 - d0) * weight[None, :], 0)
    update = ((classes == 1) | pilots) & has_delta
    return np.where(update[None, :], estimate + delta / 2 ** update_shift, estimate)


def limit_words(values, low=-32768.0, high=32767.0):
    """Each part held to the range of its output word, without rounding to the grid."""
    values = np.asarray(values)
    if np.iscomplexobj(values):
        return np.clip(values.real, low, high) + 1j * np.clip(values.imag, low, high)
    return np.clip(values, low, high)


def limit_points(points, gain):
    """Each axis of x held to the range that the equalizer's numerator clamp leaves.

    The clamp holds the numerator, scaled with the denominator D = gain + 1 to
    a mantissa between 2^15 and 2^16, within 2^17, so an axis can reach 4 / a
    for D = a 2^e with 1 <= a < 2, which is 2 to 4.
    """
    denominator = np.asarray(gain) + 1.0
    bound = 4.0 * 2.0 ** np.floor(np.log2(denominator)) / denominator
    return np.clip(points.real, -bound, bound) + 1j * np.clip(points.imag, -bound, bound)


def equalize(spectra, estimates, noise, chain_mask):
    enabled = [chain for chain in range(spectra.shape[0]) if (chain_mask >> chain) & 1]
    sigma = 256.0 * np.maximum(np.asarray(noise, dtype=float)[enabled], 1e-9)[:, None]
    numerator = np.sum(np.conj(estimates[enabled]) * spectra[enabled] / sigma, axis=0)
    gain = np.sum(np.abs(estimates[enabled]) ** 2 / sigma, axis=0)
    return numerator / (gain + 1), gain


def receive(samples, first_time, descriptor, registers, tables, arm_time, detector=None):
    """One window through the floating chain. samples: (chains, T) complex conditioned samples.

    detector: (raw, offsets) as for the bit-true receiver; the metric then reads the unblanked samples
    scaled by the compensation factor in real numbers, without rounding or the 12-bit limit.
    """
    shadow = registers.shadow
    n = descriptor.n
    nlog2 = descriptor.nlog2
    cp = descriptor.cp
    pairs = min(max(descriptor.pairs, 1), 5)
    span = ctrl.span_of(descriptor, shadow["SPAN"])
    _late, open_time, _nothing = ctrl.opening(arm_time, descriptor)
    begin = arm_time - first_time
    detector_samples = samples[:, begin:]
    if detector is not None:
        raw, offsets = detector[:2]
        relatch = fixed_cdet.relatch_index(arm_time, open_time, nlog2, cp)
        reference = fixed_cdet.references(offsets[:, begin:], relatch, detector[2] if len(detector) > 2 else None)
        e, j = fixed_cdet.compensation(offsets[:, begin:], reference)
        factor = fixed_cdet.COMP[j] * 2.0 ** e / 16384.0
        detector_samples = (raw[:, begin:, 0] + 1j * raw[:, begin:, 1]) * factor
    metric, lags = metric_and_lags(detector_samples, nlog2, descriptor.chains, shadow["DET_FLOOR"])
    backoff = fixed_dcor.backoff_samples(shadow["BACKOFF"], nlog2, cp)
    searched = ctrl.searched(descriptor, open_time)
    decision = decide(metric, lags, arm_time, open_time, nlog2, cp, searched, pairs, descriptor.space, span,
                      (shadow["EDGE_X"] & 0xFFFF) / 65536.0, (shadow["EDGE_Y"] & 0xFFFF) / 65536.0, backoff,
                      (shadow["THRESH"] & 0x3FFFF) / 65536.0, lead=ctrl.lead(arm_time, descriptor))
    result = dict(status=defs.MCH_STATUS_TIMEOUT, peak=decision["peak"], decision=decision)
    if not decision["found"]:
        return result
    weights = [(shadow["FRAC_WEIGHTS"] >> shift) & 0xFF for shift in (0, 8, 16)]
    frac = fractional(decision["lags"], decision["timing"], nlog2, cp, pairs, descriptor.space, descriptor.start,
                      int(np.int32(descriptor.dopp & 0xFFFFFFFF)), int(np.int32(descriptor.ramp & 0xFFFFFFFF)),
                      weights)
    timing = decision["timing"]
    symbol = n + cp

    def window(start):
        column = start - first_time
        rel = start - descriptor.start + np.arange(n)
        rotated = derotate(samples[:, column:column + n], rel, descriptor.dopp, descriptor.ramp, frac, nlog2)
        return spectrum(8 * rotated, nlog2)

    short = window(timing)
    full = window(timing + symbol)
    written = getattr(tables, "v_nlog2", nlog2)
    codes = np.array([[tables.v_code(p - g, written) for g in G_STEPS] for p in range(n // 4)])
    step, _values = integer_offset(short, full, codes, nlog2, descriptor.chains)
    fir0 = shadow["CE_FIR0"]
    taps = [int(np.int16(((fir0 & 0xFFF) << 4) & 0xFFFF)) >> 4, int(np.int16((((fir0 >> 16) & 0xFFF) << 4) & 0xFFFF)) >> 4,
            int(np.int16(((shadow["CE_FIR1"] & 0xFFF) << 4) & 0xFFFF)) >> 4]
    estimate = channel_pass(short, full, tables, nlog2, cp, descriptor.used, descriptor.chains, step, taps)
    result.update(status=defs.MCH_STATUS_OK, timing=timing, frac=frac, g=step, fine=estimate["fine"],
                  nv=estimate["nv"], symbols=[])
    channel = estimate["hs"]
    snapshots = [channel, channel]
    bins = np.arange(n)
    # the equalizer sees the words that leave the channel estimator, whatever the build
    noise_word = limit_words(estimate["nv"], 0.0, 65535.0)
    boost = (shadow["PILOT_BOOST"] & 0xFFFF) / 16384.0
    loops = Loops(nlog2, cp, step, shadow)
    rounded = int(np.floor(estimate["fine"] + 0.5))
    records = {loops.delay + 1: (rounded if abs(rounded) > (shadow["FINE_THRESH"] & 0xFFF) else 0, 0.0)}
    start = timing + symbol
    shift_total = 0
    residual = 0.0
    offset_phase = 0.0
    epoch = 0
    for index in range(descriptor.ndata):
        shift, frequency = records.pop(2 + index, (0, 0.0))
        shift = max(shift, -cp)
        start += symbol + shift
        shift_total += shift
        rel = start - descriptor.start + np.arange(n)
        if frequency:
            offset_phase += frequency * rel[0]
            residual += frequency
            epoch += 1
        column = start - first_time
        rotated = derotate(samples[:, column:column + n], rel, descriptor.dopp, descriptor.ramp, frac, nlog2)
        rotated = rotated * np.exp(-2j * np.pi * (residual * rel - offset_phase))
        received = spectrum(8 * rotated, nlog2)[:, (bins + 4 * step) % n]
        classes = fixed_track.lattice(nlog2, descriptor.used, descriptor.pspace, tables.pattern, descriptor.pper,
                                      index)
        offset = fixed_track.lattice_offset(tables.pattern, descriptor.pper, descriptor.pspace, index)
        predicted = (shift_total - loops.drift_used(index)) / n
        th, slope = pilot_estimate(received, snapshots[index], classes, tables.pilot_pn, nlog2, descriptor.used,
                                   descriptor.chains, predicted, descriptor.pspace, offset)
        corrected = correct(received, th, slope, nlog2)
        request, step_value = loops.update(index, th, slope - predicted, epoch, shift_total)
        records[2 + index + loops.delay] = (request, step_value)
        snapshots.append(channel)
        updated = output_pass(channel, corrected, classes, tables.pilot_pn, nlog2, shadow["CE_UPDATE"] & 0xF, boost,
                              descriptor.pspace)
        data = np.flatnonzero(classes == 1)
        y = limit_words(corrected[:, data])
        h = limit_words(updated[:, data])
        points, gain = equalize(y, h, noise_word, descriptor.chains)
        result["symbols"].append(dict(bins=data, points=limit_points(points, gain), gain=gain, y=y, h=h))
        channel = updated
    result["slips"] = loops.slips
    result["stuffs"] = loops.stuffs
    return result


class Loops:
    """The tracking loops of the tracking document in real numbers, with corrections at window k + D."""

    def __init__(self, nlog2, cp, step, shadow):
        self.n = 1 << nlog2
        self.cp = cp
        self.step = step
        self.delay = fixed_track.correction_delay(nlog2)
        self.kf = shadow["TRK_LOOP"] & 0xF
        self.kt = (shadow["TRK_LOOP"] >> 8) & 0xF
        self.threshold = 0.5 + (shadow["TRK_HYST"] & 0xFF) / 256.0
        self.kv = (shadow["TRK_LOOP"] >> 12) & 0xF
        self.drift = 0.0
        self.rate = 0.0
        self.history = []
        self.previous = None
        self.freq_epoch = None
        self.slip_shift = None
        self.fine = 0
        self.slips = 0
        self.stuffs = 0

    def drift_used(self, index):
        return self.history[index - 2] if index >= 2 else 0.0

    def update(self, index, th, slope_measured, epoch, shift):
        """One symbol's loop update; returns the (slip, frequency step) record it sends."""
        measured = self.drift_used(index) - slope_measured * self.n
        ahead = self.drift + self.rate
        error = measured - ahead
        self.drift = ahead + error / 2 ** self.kt
        if self.kv:
            self.rate += error / 2 ** self.kv
        # the prediction for the symbol two ahead
        self.history.append(self.drift + 2 * self.rate)

        frequency = 0.0
        if self.freq_epoch is not None and epoch != self.freq_epoch:
            self.freq_epoch = None
        if self.previous is not None and self.previous[1:] == (epoch, shift):
            error = th - self.previous[0] - 4 * self.step * self.cp / self.n
            error -= np.floor(error + 0.5)
            value = error / (self.n + self.cp) / 2 ** self.kf
            if self.freq_epoch is None and abs(value) * 2 ** 32 >= 1:
                frequency = value
                self.freq_epoch = epoch
        self.previous = (th, epoch, shift)

        if index == self.delay - 1:
            self.fine = shift
        tracking = shift - self.fine
        if self.slip_shift is not None and tracking != self.slip_shift:
            self.slip_shift = None
        request = 0
        if self.slip_shift is None:
            error = self.drift - tracking
            if error > self.threshold:
                request = 1
                self.slips += 1
            elif error < -self.threshold:
                request = -1
                self.stuffs += 1
            if request:
                self.slip_shift = tracking
        return request, frequency

