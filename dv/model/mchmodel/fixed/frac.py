"""Fractional offset estimator, bit-true to its document."""
import numpy as np

from .arith import wrap

ATAN = [int(np.floor(np.arctan(2.0 ** -i) * 2 ** 32 / (2 * np.pi) + 0.5)) for i in range(20)]


def cordic_angle(real, imag):
    """Angle of (real, imag) in 2^-32 cycles, unsigned 32-bit, as the 26-bit CORDIC forms it."""
    x = int(real)
    y = int(imag)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 31
    for i in range(20):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        x = int(wrap(x, 26))
        y = int(wrap(y, 26))
    return z & 0xFFFFFFFF


def _signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def estimate(lags, timing, nlog2, cp, pairs, space, start, dopp, ramp, weights_word):
    """Fractional offset word: 16-bit signed, 13 fraction bits, in [-2, 2).

    lags: int (3, 2) accumulated lags at the decided position; dopp and ramp
    signed descriptor words; weights_word the FRAC_WEIGHTS register.
    """
    n = 1 << nlog2
    pairs = min(max(pairs, 1), 5)
    tm = timing + n - 1 - (((pairs - 1) * space * (n + cp)) >> 1)
    elapsed = _signed32(tm - start)
    frequency = (dopp + ((ramp * elapsed) >> 24)) & 0xFFFFFFFF
    angles = []
    for k in range(3):
        phase = (frequency * (k + 1) * (n // 4)) & 0xFFFFFFFF
        angle = cordic_angle(lags[k][0], lags[k][1])
        angles.append(_signed32(angle - phase))
    a1, a2, a3 = angles
    d2 = 2 * a1 - a2
    n2 = (d2 + (1 << 31)) >> 32
    r2 = d2 - (n2 << 32)
    d3 = 3 * a1 - a3
    n3 = (d3 + (1 << 31)) >> 32
    r3 = d3 - (n3 << 32)
    e1 = a1 >> 14
    delta2 = -(r2 >> 15)
    delta3 = -(((r3 >> 14) * 21845) >> 16)
    w1 = weights_word & 0xFF
    w2 = (weights_word >> 8) & 0xFF
    w3 = (weights_word >> 16) & 0xFF
    acc = (w1 + w2 + w3) * e1 + w2 * delta2 + w3 * delta3
    e16 = acc >> 8
    value = (e16 + 4) >> 3
    return int(wrap(value, 15))
