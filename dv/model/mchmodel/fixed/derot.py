"""Derotator NCO, bit-true to the derotator document."""
import numpy as np

from .arith import wrap

MASK32 = 0xFFFFFFFF
SINE = np.floor(32767 * np.sin(2 * np.pi * np.arange(1025) / 4096) + 0.5).astype(np.int64)


def base_frequency(dopp, frac_word, nlog2):
    """fb = fd + frac * 2^(19 - nlog2), modulo 2^32."""
    return (int(dopp) + int(wrap(frac_word, 16)) * (1 << (19 - nlog2))) & MASK32


def phase(rel, frequency, ramp, offset=0):
    """NCO phase (unsigned 32 bits) for beats with index rel; frequency = fb + fc, offset = C."""
    rel = np.asarray(rel, dtype=np.int64)
    linear = (frequency * (rel & MASK32)) & MASK32
    signed = wrap(rel, 26)
    magnitude = np.minimum(np.abs(signed), (1 << 25) - 1)
    q = ((magnitude * magnitude) >> 18) & MASK32
    ramp_term = (int(wrap(ramp, 32)) * q) >> 7
    return (linear - offset + ramp_term) & MASK32


def sin_cos(index):
    index = np.asarray(index, dtype=np.int64)
    k = index & 1023
    quadrant = (index >> 10) & 3
    low = SINE[k]
    high = SINE[1024 - k]
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [low, high, -low], -high)
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [high, -low, -high], low)
    return sine, cosine


def rotate(samples, phases):
    """samples: int (..., T, 2) 12-bit {I, Q}; phases (T,). Returns 16-bit {I, Q} at 8 times the scale."""
    samples = np.asarray(samples, dtype=np.int64)
    index = ((np.asarray(phases, dtype=np.int64) + (1 << 19)) & MASK32) >> 20
    sine, cosine = sin_cos(index)
    x = samples[..., 0]
    y = samples[..., 1]
    real = (x * cosine + y * sine + 2048) >> 12
    imag = (y * cosine - x * sine + 2048) >> 12
    return np.stack([real, imag], axis=-1)


class Derotator:
    """Burst state of the NCO: residual frequency fc, phase offset C and epoch."""

    def __init__(self, dopp, ramp, frac_word, nlog2):
        self.base = base_frequency(dopp, frac_word, nlog2)
        self.ramp = ramp
        self.residual = 0
        self.offset = 0
        self.epoch = 0
        self.pending = 0
        self.count = 0
        self.has_pending = False

    def correct(self, step):
        self.pending = (self.pending + int(step)) & MASK32
        self.count = (self.count + 1) & 15
        self.has_pending = True

    def window(self, samples, rel0):
        """Derotate one window whose first beat has index rel0; returns (samples, epoch)."""
        if self.has_pending:
            self.offset = (self.offset + self.pending * (rel0 & MASK32)) & MASK32
            self.residual = (self.residual + self.pending) & MASK32
            self.epoch = (self.epoch + self.count) & 15
            self.pending = 0
            self.count = 0
            self.has_pending = False
        samples = np.asarray(samples)
        rel = rel0 + np.arange(samples.shape[-2])
        frequency = (self.base + self.residual) & MASK32
        return rotate(samples, phase(rel, frequency, self.ramp, self.offset)), self.epoch
