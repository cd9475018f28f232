"""Table set contents: preamble sequences, v words, pilot PN and pilot pattern.

Every table is indexed by the natural FFT bin index n (0 to N-1, DC at 0), or
by the grid index m = n/4 for the short preamble. A QPSK code b1 b0 stands
for ((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2), and a v code c for j^c, so
v = x1 * conj(x2) is exact in quarter turns.
"""
from dataclasses import dataclass

import numpy as np

from . import defs

GRID_ENTRIES = defs.MCH_NMAX // 4
G_STEPS = np.arange(defs.MCH_G_MIN, defs.MCH_G_MAX + 1)


QUARTER_TURNS = np.array([0, 1, 3, 2])


def qpsk_point(code):
    code = np.asarray(code)
    return ((1 - 2 * (code & 1)) + 1j * (1 - 2 * ((code >> 1) & 1))) / np.sqrt(2)


def rotation(code):
    return np.exp(1j * np.pi * np.asarray(code) / 2)


@dataclass
class TableSet:
    x1: np.ndarray       # GRID_ENTRIES QPSK codes, short preamble at grid index m
    x2: np.ndarray       # MCH_NMAX QPSK codes, full-band preamble at bin n
    pilot_pn: np.ndarray  # MCH_NMAX bits, pilot sign at bin n (1 means -1)
    pattern: np.ndarray  # 16 pilot lattice offsets, one per data symbol modulo P

    def v_code(self, grid_index, nlog2):
        """v[m] = x1[m] * conj(x2[4m]) as a quarter-turn count, m taken modulo N/4."""
        grid_index = np.asarray(grid_index) % ((1 << nlog2) // 4)
        return (QUARTER_TURNS[self.x1[grid_index]] - QUARTER_TURNS[self.x2[4 * grid_index]]) % 4

    def v_word(self, received_index, nlog2):
        """Word of received grid index p: field g holds v[(p - g) mod N/4], g = -9 in bits [1:0]."""
        word = 0
        for position, step in enumerate(G_STEPS):
            word |= int(self.v_code(received_index - step, nlog2)) << (2 * position)
        return word

    def pilot_value(self, bins):
        return 1.0 - 2.0 * self.pilot_pn[np.asarray(bins)]


def random_tables(seed, pattern_max=32):
    rng = np.random.default_rng(seed)
    return TableSet(
        x1=rng.integers(0, 4, GRID_ENTRIES),
        x2=rng.integers(0, 4, defs.MCH_NMAX),
        pilot_pn=rng.integers(0, 2, defs.MCH_NMAX),
        pattern=rng.integers(0, pattern_max, 16),
    )
