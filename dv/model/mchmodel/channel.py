"""Channel and front end: multipath, carrier offset with Doppler ramp, AWGN, AGC steps, 12-bit ADC."""
from dataclasses import dataclass, field

import numpy as np

from . import defs

ADC_MAX = (1 << (defs.MCH_ADC_W - 1)) - 1


@dataclass
class Path:
    """One burst as seen by every chain; the noise floor belongs to the Scene."""
    offset_spacings: float = 0.0      # residual carrier offset after the descriptor's pre-compensation
    dopp: int = 0                     # descriptor Doppler word, 2^-32 cycles per sample
    ramp: int = 0                     # descriptor ramp word, 2^-56 cycles per sample per sample
    ramp_error: float = 0.0           # uncompensated ramp, spacings per symbol
    clock_ppm: float = 0.0
    taps: list = field(default_factory=lambda: [(0, 1.0)])   # (delay in samples, gain) for chain 0
    chain_taps: dict = field(default_factory=dict)           # chain -> taps, overrides taps
    level: float = 256.0              # RMS of the received burst in ADC LSBs


def three_tap(rng, delays=(0, 3, 7), powers_db=(0.0, -3.0, -6.0)):
    """A random 3-tap channel with unit total power."""
    powers = 10 ** (np.asarray(powers_db) / 10)
    powers /= powers.sum()
    gains = np.sqrt(powers / 2) * (rng.standard_normal(3) + 1j * rng.standard_normal(3))
    gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
    return list(zip(delays, gains))


def carrier_phase(times, start, n, path):
    """Carrier phase in cycles at absolute sample indices, relative to the window start."""
    elapsed = np.asarray(times, dtype=np.float64) - start
    frequency = path.offset_spacings / n + path.dopp * 2.0 ** -32
    ramp = path.ramp * 2.0 ** -56 + path.ramp_error / (n * n)
    return frequency * elapsed + 0.5 * ramp * elapsed * elapsed


class Scene:
    """Accumulates bursts on four chains, then adds noise, AGC steps and the ADC."""

    def __init__(self, length, start_time=0, chains=defs.MCH_CHAINS, noise_rms=0.0, seed=1):
        self.length = length
        self.start_time = start_time
        self.chains = chains
        self.noise_rms = noise_rms
        self.rng = np.random.default_rng(seed)
        self.analog = np.zeros((chains, length), dtype=complex)
        self.gain_steps = []   # (time, dB) applied from that time on
        self.dc_offset = np.zeros(chains, dtype=complex)     # LSB, added after the IQ imbalance
        self.iq_gain = np.ones(chains)                       # Q branch gain against I
        self.iq_phase = np.zeros(chains)                     # Q branch phase error in radians

    def times(self):
        return self.start_time + np.arange(self.length)

    def add_burst(self, burst, arrival, path, window_start, chain_mask=1):
        """Place a burst whose first sample (first tap) arrives at absolute index arrival."""
        n = burst.numerology.n
        waveform = burst.waveform(path.clock_ppm) * path.level
        for chain in range(self.chains):
            if not (chain_mask >> chain) & 1:
                continue
            taps = path.chain_taps.get(chain, path.taps)
            received = np.zeros(len(waveform) + max(delay for delay, _ in taps), dtype=complex)
            for delay, gain in taps:
                received[delay:delay + len(waveform)] += gain * waveform
            first = arrival - self.start_time
            last = min(first + len(received), self.length)
            if last <= first:
                continue
            times = np.arange(arrival, arrival + last - first)
            rotation = np.exp(2j * np.pi * carrier_phase(times, window_start, n, path))
            self.analog[chain, first:last] += received[:last - first] * rotation

    def add_gain_step(self, time, gain_db):
        self.gain_steps.append((time, gain_db))

    def set_impairments(self, chain, dc_offset=0j, iq_gain_db=0.0, iq_phase_deg=0.0):
        """DC offset and IQ imbalance of one chain's demodulator."""
        self.dc_offset[chain] = dc_offset
        self.iq_gain[chain] = 10 ** (iq_gain_db / 20)
        self.iq_phase[chain] = np.deg2rad(iq_phase_deg)

    def digitize(self):
        """Return (chains, length) int64 I and Q arrays of the 12-bit ADC samples."""
        signal = self.analog.copy()
        # one noise RMS for every chain, or one per chain
        rms = np.broadcast_to(np.asarray(self.noise_rms, dtype=float), (self.chains,))
        if np.any(rms > 0):
            noise = self.rng.standard_normal((2, self.chains, self.length))
            signal += rms[:, None] / np.sqrt(2) * (noise[0] + 1j * noise[1])
        times = self.times()
        for time, gain_db in self.gain_steps:
            signal[:, times >= time] *= 10 ** (gain_db / 20)
        signal = imbalance(signal, self.iq_gain[:, None], self.iq_phase[:, None]) + self.dc_offset[:, None]
        real = np.clip(np.floor(signal.real + 0.5), -ADC_MAX - 1, ADC_MAX).astype(np.int64)
        imag = np.clip(np.floor(signal.imag + 0.5), -ADC_MAX - 1, ADC_MAX).astype(np.int64)
        return real, imag


def imbalance(signal, gain, phase):
    """The Q branch sees g (Q cos(phi) - I sin(phi)); I passes unchanged."""
    return signal.real + 1j * gain * (signal.imag * np.cos(phase) - signal.real * np.sin(phase))


def iq_correction(gain_db, phase_deg):
    """IQ_A and IQ_B words (Q2.14) that undo imbalance(): i = i', q = (q' + g sin(phi) i') / (g cos(phi))."""
    gain = 10 ** (gain_db / 20)
    phase = np.deg2rad(phase_deg)
    a21 = int(np.floor(16384 * np.tan(phase) + 0.5))
    a22 = int(np.floor(16384 / (gain * np.cos(phase)) + 0.5))
    return 0x4000, ((a22 & 0xFFFF) << 16) | (a21 & 0xFFFF)
