"""FFT checks: the floating FFT against numpy.fft, the bit-true FFT against the exact transform."""
import numpy as np

from mchmodel.fixed import fft as fixed_fft
from mchmodel.floating import fft as float_fft


def check_float_radix2_matches_numpy():
    rng = np.random.default_rng(11)
    for nlog2 in range(8, 13):
        x = rng.standard_normal(1 << nlog2) + 1j * rng.standard_normal(1 << nlog2)
        reference = np.fft.fft(x)
        ours = float_fft.radix22_sdf(x, nlog2)
        assert np.allclose(ours, reference[float_fft.bit_reverse_order(nlog2)], atol=1e-9), nlog2
        assert np.allclose(float_fft.fft(x, nlog2, bit_reversed=True), ours, atol=1e-9)


def check_fixed_constant_example():
    x = np.zeros((256, 2), dtype=np.int64)
    x[:, 0] = 1000
    y = fixed_fft.fft_natural(x, 8)
    assert tuple(y[0]) == (16000, 0)
    assert not np.any(y[1:])


def check_fixed_error_small_every_size():
    rng = np.random.default_rng(12)
    for nlog2 in range(8, 13):
        n = 1 << nlog2
        x = rng.integers(-4096, 4096, (n, 2))
        y = fixed_fft.fft_natural(x, nlog2)
        reference = np.fft.fft(x[:, 0] + 1j * x[:, 1]) / 2 ** int(np.ceil(nlog2 / 2))
        error = (y[:, 0] + 1j * y[:, 1]) - reference
        rms = np.sqrt(np.mean(np.abs(error) ** 2))
        assert rms < 2.0, (nlog2, rms)


def check_fixed_output_order_is_bit_reversed():
    x = np.zeros((512, 2), dtype=np.int64)
    x[:, 0] = (1000 * np.cos(2 * np.pi * 5 * np.arange(512) / 512)).astype(np.int64)
    out = fixed_fft.fft(x, 9)
    bins = fixed_fft.output_bins(9)
    peaks = set(bins[np.argsort(np.abs(out[:, 0]))[-2:]])
    assert peaks == {5, 507}, peaks


def check_twiddle_octants():
    exponent = np.arange(4096)
    wr, wi = fixed_fft.twiddle(exponent)
    ideal = np.exp(-2j * np.pi * exponent / 4096) * 65536
    assert np.max(np.abs(wr - ideal.real)) <= 0.5 and np.max(np.abs(wi - ideal.imag)) <= 0.5
