"""Target metric functions and the channel's conventions."""
import numpy as np

from mchmodel import burst, channel, metrics, tables


def check_timing_window_edges():
    assert metrics.timing_inside_cp(1000, 1000, 32)
    assert metrics.timing_inside_cp(969, 1000, 32)
    assert not metrics.timing_inside_cp(968, 1000, 32)
    assert not metrics.timing_inside_cp(1001, 1000, 32)
    assert not metrics.timing_inside_cp(975, 1000, 32, delay_spread=7)
    assert metrics.timing_rate([1000, 968, 990], [1000, 1000, 1000], 32) == 2 / 3


def check_fractional_error_wraps():
    assert abs(metrics.fractional_rms_error([1.99], [-1.99]) - 0.02) < 1e-9
    assert abs(metrics.fractional_rms_error([0.1, -0.1], [0.0, 0.0]) - 0.1) < 1e-9
    assert metrics.integer_offset_correct(2, 9.1, 1.05)
    assert not metrics.integer_offset_correct(1, 9.1, 1.05)


def check_evm_of_scaled_noise():
    rng = np.random.default_rng(3)
    reference = np.exp(2j * np.pi * rng.random(20000))
    noisy = reference + 0.1 * (rng.standard_normal(20000) + 1j * rng.standard_normal(20000)) / np.sqrt(2)
    assert abs(metrics.evm_db([noisy], [reference]) + 20.0) < 0.2


def check_carrier_offset_moves_bins_up():
    table = tables.random_tables(5, 8)
    numerology = burst.Numerology(nlog2=8, cp=32, used=200, ndata=1)
    signal = burst.generate(numerology, table, np.random.default_rng(5))
    scene = channel.Scene(signal.length + 100, 0, 1, 0.0, 1)
    scene.analog = np.zeros((1, scene.length), dtype=complex)
    scene.add_burst(signal, 0, channel.Path(offset_spacings=8.0, level=256.0), 0, 1)
    window = scene.analog[0, 32 + 288:32 + 288 + 256]
    spectrum = np.fft.fft(window)
    expected = np.roll(signal.spectra[1], 8)
    correlation = np.abs(np.vdot(expected, spectrum)) / np.linalg.norm(expected) / np.linalg.norm(spectrum)
    assert correlation > 0.99, correlation


def check_adc_saturates_at_12_bits():
    scene = channel.Scene(10, 0, 1, 0.0, 1)
    scene.analog[0] = np.linspace(-5000, 5000, 10) * (1 + 1j)
    real, imag = scene.digitize()
    assert real.min() == -2048 and real.max() == 2047 and imag.min() == -2048 and imag.max() == 2047
