"""Burst generator: the proprietary preamble pairs, data with scattered pilots and ground truth."""
from dataclasses import dataclass, field

import numpy as np

from . import constellation
from .tables import qpsk_point


@dataclass
class Numerology:
    nlog2: int = 8
    cp: int = 32
    used: int = 200
    pairs: int = 1
    space: int = 2
    ndata: int = 4
    mod: int = 0
    pspace: int = 8
    pper: int = 1
    pilot_boost: float = np.sqrt(2.0)

    @property
    def n(self):
        return 1 << self.nlog2

    @property
    def symbol_length(self):
        return self.n + self.cp

    def signed_bins(self):
        n = self.n
        return np.where(np.arange(n) < n // 2, np.arange(n), np.arange(n) - n)

    def used_mask(self):
        k = self.signed_bins()
        return (k != 0) & (np.abs(k) <= self.used // 2)

    def grid_mask(self):
        return self.used_mask() & (np.arange(self.n) % 4 == 0)

    def pilot_mask(self, tables, data_index):
        offset = int(tables.pattern[data_index % self.pper]) % self.pspace
        return self.used_mask() & (np.arange(self.n) % self.pspace == offset)

    def data_mask(self, tables, data_index):
        return self.used_mask() & ~self.pilot_mask(tables, data_index)

    def preamble_symbols(self):
        """Symbol index (from the burst start) of every pair's short preamble."""
        return [pair * self.space for pair in range(self.pairs)]

    def first_data_symbol(self):
        return self.preamble_symbols()[-1] + 2

    def total_symbols(self):
        return self.first_data_symbol() + self.ndata


@dataclass
class Burst:
    numerology: Numerology
    spectra: np.ndarray            # (symbols, N) transmitted bins, natural index
    kinds: list                    # "short", "full", "filler", "data" per symbol
    data_bits: list = field(default_factory=list)   # per data symbol, (bins, m) bits in bin order
    data_bins: list = field(default_factory=list)   # per data symbol, natural indices of data bins

    @property
    def length(self):
        return self.spectra.shape[0] * self.numerology.symbol_length

    def window_position(self):
        """Offset of pair 0's short-preamble last sample from the burst start (the position d)."""
        return self.numerology.cp + self.numerology.n - 1

    def last_short_window(self):
        """Offset of the first sample of the last pair's short-preamble FFT window."""
        numerology = self.numerology
        return numerology.preamble_symbols()[-1] * numerology.symbol_length + numerology.cp

    def data_window(self, data_index):
        numerology = self.numerology
        return (numerology.first_data_symbol() + data_index) * numerology.symbol_length + numerology.cp

    def waveform(self, clock_ppm=0.0):
        """Transmitted samples, unit mean power per used bin.

        With a sample-clock offset every receive sample n is the band-limited
        symbol evaluated at transmit time n*(1 + ppm*1e-6), so no resampling
        filter enters the reference.
        """
        numerology = self.numerology
        n = numerology.n
        scale = n / np.sqrt(numerology.used)
        if clock_ppm == 0.0:
            body = np.fft.ifft(self.spectra, axis=1) * scale
            with_cp = np.concatenate([body[:, n - numerology.cp:], body], axis=1)
            return with_cp.reshape(-1)
        length = int(np.floor(self.length / (1 + clock_ppm * 1e-6)))
        times = np.arange(length) * (1 + clock_ppm * 1e-6)
        symbol = np.minimum((times // numerology.symbol_length).astype(np.int64), self.spectra.shape[0] - 1)
        position = times - symbol * numerology.symbol_length - numerology.cp
        k = numerology.signed_bins()
        used = np.flatnonzero(self.spectra.any(axis=0))
        out = np.zeros(length, dtype=complex)
        for index in range(self.spectra.shape[0]):
            select = symbol == index
            phases = np.exp(2j * np.pi * np.outer(position[select], k[used]) / n)
            out[select] = phases @ self.spectra[index, used] / np.sqrt(numerology.used)
        return out


def generate(numerology, tables, rng):
    """Draw one burst. Data bits and filler come from rng; sequences come from the tables."""
    n = numerology.n
    bins = np.arange(n)
    used = numerology.used_mask()
    grid = numerology.grid_mask()
    short = np.where(grid, 2.0 * qpsk_point(tables.x1[(bins // 4) % len(tables.x1)]), 0)
    full = np.where(used, qpsk_point(tables.x2[bins]), 0)
    spectra = []
    kinds = []
    bits_per_symbol = constellation.BITS_PER_SYMBOL[numerology.mod]
    data_bits = []
    data_bins = []
    preambles = set(numerology.preamble_symbols())
    for index in range(numerology.total_symbols()):
        if index in preambles:
            spectra.append(short)
            kinds.append("short")
        elif index - 1 in preambles:
            spectra.append(full)
            kinds.append("full")
        elif index < numerology.first_data_symbol():
            filler = qpsk_point(rng.integers(0, 4, n))
            spectra.append(np.where(used, filler, 0))
            kinds.append("filler")
        else:
            data_index = index - numerology.first_data_symbol()
            data_mask = numerology.data_mask(tables, data_index)
            pilot_mask = numerology.pilot_mask(tables, data_index)
            positions = np.flatnonzero(data_mask)
            bits = rng.integers(0, 2, (len(positions), bits_per_symbol))
            symbol = np.zeros(n, dtype=complex)
            symbol[positions] = constellation.map_bits(bits, numerology.mod)
            symbol[pilot_mask] = numerology.pilot_boost * tables.pilot_value(bins[pilot_mask])
            spectra.append(symbol)
            kinds.append("data")
            data_bits.append(bits)
            data_bins.append(positions)
    return Burst(numerology, np.array(spectra), kinds, data_bits, data_bins)
