"""Equalizer and demapper: bit-true model against the floating max-log twin and the bit mapping."""
import numpy as np

from mchmodel import constellation
from mchmodel.fixed import eqdm as fixed_eqdm
from mchmodel.floating import eqdm as float_eqdm


def _case(rng, mod, chains, snr_db, bins=2000):
    bits = rng.integers(0, 2, (bins, constellation.BITS_PER_SYMBOL[mod]))
    points = constellation.map_bits(bits, mod)
    amplitude = 700.0
    h = amplitude * (rng.standard_normal((chains, 1)) + 1j * rng.standard_normal((chains, 1))) / np.sqrt(2)
    h = np.repeat(h, bins, axis=1)
    sigma2 = amplitude ** 2 / 10 ** (snr_db / 10)
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((chains, bins)) + 1j * rng.standard_normal((chains, bins)))
    y = h * points + noise
    nv = np.full(chains, int(round(sigma2 / 256)))
    to_pair = lambda v: np.stack([np.round(v.real), np.round(v.imag)], axis=-1).astype(np.int64)
    return bits, to_pair(y), to_pair(h), nv


def check_mapping_example_64qam():
    bits = np.array([[0, 0, 0, 0, 0, 0], [0, 0, 1, 0, 0, 0], [0, 1, 1, 0, 0, 0], [0, 1, 0, 0, 0, 0],
                     [1, 0, 1, 0, 0, 0]])
    levels = np.round(constellation.map_bits(bits, 2).real * np.sqrt(42)).astype(int)
    assert list(levels) == [1, 3, 5, 7, -3], levels


def check_documented_qpsk_example():
    y = np.array([[[4096, 0]]])
    h = np.array([[[8192, 0]]])
    points, gs, lmax = fixed_eqdm.equalize(y, h, [4], 1)
    assert abs(points[0, 0] - 4096) <= 2 and points[0, 1] == 0
    assert abs(gs[0] / 2 ** (23 - lmax) - 65536) < 16, gs[0] / 2 ** (23 - lmax)
    assert list(fixed_eqdm.demap(points, gs, 0, 0x100, lmax)[0]) == [31, 0, 0, 0, 0, 0, 0, 0]


def check_recip_accuracy():
    d = np.arange(1 << 15, 1 << 16)
    error = fixed_eqdm.recip(d) - 2.0 ** 31 / d
    assert np.max(np.abs(error)) < 8, np.max(np.abs(error))


def check_fixed_llrs_follow_floating():
    rng = np.random.default_rng(21)
    for mod in range(4):
        for chains, snr in ((1, 3.0 + 6 * mod), (4, 6 * mod)):
            bits, y, h, nv = _case(rng, mod, chains, snr)
            fixed = fixed_eqdm.llrs(y, h, nv, (1 << chains) - 1, mod, 0x100)
            points, gain = float_eqdm.equalize(y[..., 0] + 1j * y[..., 1], h[..., 0] + 1j * h[..., 1], 256.0 * nv)
            floating = np.clip(float_eqdm.llrs_linear(points, gain, mod), -31, 31)
            width = constellation.BITS_PER_SYMBOL[mod]
            difference = np.abs(fixed[:, :width] - floating)
            inside = np.abs(floating) < 30
            assert np.mean(difference[inside]) < 0.6, (mod, chains, np.mean(difference[inside]))
            assert np.percentile(difference[inside], 99) <= 2.5, (mod, chains)
            assert not np.any(fixed[:, width:])
            if mod == 0:
                exact = np.clip(float_eqdm.llrs(points, gain, mod), -31, 31)
                assert np.allclose(exact, floating)


def check_llr_signs_at_high_snr():
    rng = np.random.default_rng(22)
    for mod in range(4):
        bits, y, h, nv = _case(rng, mod, 2, 40.0)
        fixed = fixed_eqdm.llrs(y, h, nv, 3, mod, 0x100)
        width = constellation.BITS_PER_SYMBOL[mod]
        assert np.all((fixed[:, :width] > 0) == (bits == 0)), mod


def check_framing():
    rows = [np.zeros((3, 8), dtype=np.int64), np.ones((2, 8), dtype=np.int64)]
    beats = fixed_eqdm.frame(rows)
    assert [beat[0] for beat in beats] == [3, 0, 0, 2, 0] and [beat[1] for beat in beats] == [0, 0, 0, 0, 1]
    cut = fixed_eqdm.frame(rows, cut_short=True)
    assert cut[-1] == (4, 1, 0) and cut[-2][1] == 0
    assert fixed_eqdm.frame([], cut_short=True) == []
