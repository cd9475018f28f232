"""Channel estimator, bit-true to the channel estimator document."""
import numpy as np

from .arith import saturate, wrap
from .fft import _COS, _SIN

FINE_ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)


def rnd(values, shift):
    return (np.asarray(values, dtype=np.int64) + (1 << (shift - 1))) >> shift


def cos_sin(exponent):
    """(cos, sin) of 2*pi*e/4096 with 16 fraction bits from the octant table."""
    exponent = np.asarray(exponent, dtype=np.int64) & 4095
    quadrant = exponent >> 10
    rest = exponent & 1023
    low = rest <= 512
    c = np.where(low, _COS[np.minimum(rest, 512)], _SIN[np.clip(1024 - rest, 0, 512)])
    t = np.where(low, _SIN[np.minimum(rest, 512)], _COS[np.clip(1024 - rest, 0, 512)])
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -t, -c], t)
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [t, c, -t], -c)
    return cosine, sine


def _conj_code(values, code):
    """The document's u: Y times ((1 - 2 b0) - j (1 - 2 b1)) for code b1 b0."""
    values = np.asarray(values, dtype=np.int64)
    sign_i = 1 - 2 * (np.asarray(code) & 1)
    sign_q = 1 - 2 * ((np.asarray(code) >> 1) & 1)
    real = sign_i * values[..., 0] + sign_q * values[..., 1]
    imag = sign_i * values[..., 1] - sign_q * values[..., 0]
    return np.stack([real, imag], axis=-1)


def used_mask(nlog2, used):
    n = 1 << nlog2
    bins = np.arange(n)
    signed = np.where(bins < n // 2, bins, bins - n)
    return (signed != 0) & (np.abs(signed) <= used // 2)


def cordic16(real, imag, prescale_bits=15):
    """Vectoring CORDIC angle (16-bit signed, 2^-16 cycles) as in the fine-timing step."""
    magnitude = max(abs(int(real)), abs(int(imag)))
    if magnitude == 0:
        return 0
    shift = max(0, magnitude.bit_length() - prescale_bits)
    x = int(real) >> shift
    y = int(imag) >> shift
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, -32768
    for i in range(14):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + FINE_ATAN[i]
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - FINE_ATAN[i]
    return int(wrap(angle, 16))


def channel_pass(short_spectra, full_spectra, tables, nlog2, cp, used, chain_mask, step, registers,
                 short_dropped=False):
    """The channel pass of one burst.

    short_spectra, full_spectra: int (chains, N, 2) FFT outputs at received
    natural bins. tables: TableSet; registers: shadow words by name.
    Returns dict: hs (chains, N, 2) smoothed estimate at transmitted bins,
    hc, f, nv (chains,), angle (the slope, 2^-16 cycles per bin), fine (16-bit),
    shift (r when applied, else 0), flag.
    """
    n = 1 << nlog2
    quarter = n // 4
    chains = full_spectra.shape[0]
    bins = np.arange(n)
    used_bins = used_mask(nlog2, used)
    received = (bins + 4 * step) % n
    full = _conj_code(np.asarray(full_spectra)[:, received], tables.x2[bins])
    f = rnd(full * 23170, 15)

    theta = (step * cp * (1 << (14 - nlog2))) % 4096
    cosine, sine = cos_sin(theta)
    kr = int(rnd(cosine * 23170, 16))
    ki = int(rnd(sine * 23170, 16))
    grid = bins[(bins % 4 == 0)]
    grid_index = grid // 4
    short_received = 4 * ((grid_index + step) % quarter)
    v = _conj_code(np.asarray(short_spectra)[:, short_received], tables.x1[grid_index])
    sh = np.stack([rnd(v[..., 0] * kr - v[..., 1] * ki, 16), rnd(v[..., 0] * ki + v[..., 1] * kr, 16)], axis=-1)

    hc = np.where(used_bins[None, :, None], f, 0)
    used_grid = used_bins[grid]
    if not short_dropped:
        hc[:, grid[used_grid]] = rnd(f[:, grid[used_grid]] + sh[:, used_grid], 1)

    enabled = np.array([(chain_mask >> chain) & 1 for chain in range(chains)], dtype=bool)
    bin_quarter = bins >> (nlog2 - 2)

    # slope sweep: the measured ramp of the full-band preamble
    previous = bins - 1
    pair_ok = used_bins & (previous >= 0) & used_bins[np.maximum(previous, 0)] & \
        (bin_quarter[np.maximum(previous, 0)] == bin_quarter)
    total_re = 0
    total_im = 0
    for chain in np.flatnonzero(enabled):
        current = f[chain, pair_ok]
        before = f[chain, previous[pair_ok]]
        total_re += int(np.sum((current[:, 0] * before[:, 0] + current[:, 1] * before[:, 1]) >> 12))
        total_im += int(np.sum((current[:, 1] * before[:, 0] - current[:, 0] * before[:, 1]) >> 12))
    total_re = int(wrap(total_re, 40))
    total_im = int(wrap(total_im, 40))
    angle = cordic16(total_re, total_im)

    # a falling phase is a window that starts early, and -angle can reach +32,768
    tau = -angle * (1 << (nlog2 - 8))
    fine = int(saturate(tau - 128 * cp, 16))
    rounded = (fine + 128) >> 8
    threshold = registers["FINE_THRESH"] & 0xFFF
    shift = rounded if abs(rounded) > threshold else 0

    # smoothing sweep with the taps turned by the measured ramp
    fir0 = registers["CE_FIR0"]
    taps = [int(wrap(fir0 & 0xFFF, 12)), int(wrap((fir0 >> 16) & 0xFFF, 12)),
            int(wrap(registers["CE_FIR1"] & 0xFFF, 12))]
    centre = 1024 - 2 * sum(taps)
    rotated = []
    for index, tap in enumerate(taps, start=1):
        c, s = cos_sin(((index * angle + 8) >> 4) % 4096)
        rotated.append((int(rnd(tap * c, 16)), int(rnd(tap * s, 16))))
    weight = np.full(n, centre, dtype=np.int64)
    interior = used_bins.copy()
    acc = np.zeros((chains, n, 2), dtype=np.int64)
    for index, (a, b) in enumerate(rotated, start=1):
        plus = bins + index
        minus = bins - index
        plus_ok = (plus < n) & used_bins[np.minimum(plus, n - 1)] & (bin_quarter[np.minimum(plus, n - 1)] == bin_quarter)
        minus_ok = (minus >= 0) & used_bins[np.maximum(minus, 0)] & (bin_quarter[np.maximum(minus, 0)] == bin_quarter)
        interior &= plus_ok & minus_ok
        weight += np.where(plus_ok, 0, taps[index - 1]) + np.where(minus_ok, 0, taps[index - 1])
        hp = np.where(plus_ok[None, :, None], hc[:, np.minimum(plus, n - 1)], 0)
        hm = np.where(minus_ok[None, :, None], hc[:, np.maximum(minus, 0)], 0)
        total = hp + hm
        difference = hp - hm
        acc[..., 0] += a * total[..., 0] + b * difference[..., 1]
        acc[..., 1] += a * total[..., 1] - b * difference[..., 0]
    acc += weight[None, :, None] * hc
    hs = np.where(used_bins[None, :, None], saturate(rnd(acc, 10), 16), 0)
    hs[~enabled] = 0

    # noise over the interior bins, scaled for the smoother's share and the grid bins
    error = saturate(hc - hs, 16)
    power = (error[..., 0] ** 2 + error[..., 1] ** 2 + 128) >> 8
    sums = np.where(interior[None, :], power, 0).sum(axis=1)
    share = 4 * sum(taps) ** 2 + 2 * sum(tap * tap for tap in taps)
    denominator = (64 if short_dropped else 53) * (share >> 8) * int(interior.sum())
    # nv is in units of 256 LSB^2, rounded from a quotient with one more bit
    if denominator == 0:
        noise = np.full(chains, 65535, dtype=np.int64)
    else:
        quotient = (sums << 19) // denominator
        noise = np.where(sums * 4 >= denominator, 65535, np.minimum(65535, np.maximum(1, (quotient + 1) >> 1)))
    noise = np.where(enabled, noise, 0)
    return dict(hs=hs, hc=hc, f=f, nv=noise, angle=angle, fine=fine, shift=shift, fine_shift=abs(rounded) > threshold)


def pilot_reciprocal(boost):
    boost &= 0xFFFF
    return min(65535, (1 << 28) // boost) if boost else 0


def pilot_spacing_reciprocal(pspace):
    """R = ceil(2^20 / Df), the same value tracking uses for n mod Df."""
    return -(-(1 << 20) // pspace)


def output_pass(estimate, corrected, classes, pilot_pn, nlog2, update_shift, boost, pspace):
    """One data symbol's output pass over bins 0..N-1 of every chain.

    estimate: int (chains, N, 2) stored H; corrected: tracking's output Y;
    classes: (N,) class codes; pspace: the pilot spacing Df. Returns the
    updated estimate Hn, which is also the H sent with each bin.
    """
    n = 1 << nlog2
    rho = pilot_reciprocal(boost)
    estimate = np.asarray(estimate, dtype=np.int64)
    corrected = np.asarray(corrected, dtype=np.int64)
    shift = update_shift & 0xF
    classes = np.asarray(classes)
    pilots = classes == 2
    signs = 1 - 2 * np.asarray(pilot_pn[:n], dtype=np.int64)
    hp = saturate(rnd(corrected * (signs * rho)[None, :, None], 14), 17)
    pilot_delta = saturate(hp - estimate, 17)

    # d0 from the pilot at or below each bin in its half, d1 from the pilot Df above it when there is one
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
    d0 = pilot_delta[:, first]
    d1 = np.where(continued[None, :, None], pilot_delta[:, np.minimum(second, n - 1)], d0)
    weight = np.where(continued, ((bins - first) * pilot_spacing_reciprocal(pspace)) >> 4, 0)
    delta = np.where(has_delta[None, :, None], d0 + rnd((d1 - d0) * weight[None, :, None], 16), 0)
    if shift == 0:
        return estimate.copy()
    update = ((classes == 1) | pilots) & has_delta
    updated = saturate(estimate + rnd(delta, shift), 16)
    return np.where(update[None, :, None], updated, estimate)
