"""Acquisition units: exact sums against their definitions, normalisation and the fractional estimate."""
import numpy as np

from mchmodel.fixed import cdet, dcor, frac


def check_cdet_sums_match_definitions():
    rng = np.random.default_rng(31)
    samples = rng.integers(-2048, 2048, (4, 700, 2))
    nlog2 = 8
    sums = cdet.sums(samples, nlog2, 0b1011)
    x = samples[..., 0] + 1j * samples[..., 1]
    x[2] = 0
    for d in (0, 63, 64, 255, 256, 400, 699):
        def window(lag, length):
            total = 0
            for chain in range(4):
                for n in range(length):
                    if d - n - lag >= 0:
                        total += x[chain, d - n] * np.conj(x[chain, d - n - lag])
            return total
        for name, lag, length in (("p1", 64, 192), ("p2", 128, 128), ("p3", 192, 64)):
            value = window(lag, length)
            assert sums[name][d, 0] == value.real and sums[name][d, 1] == value.imag, (name, d)
        kept = samples[[0, 1, 3], max(d - 255, 0):d + 1]
        energy = int(np.sum(kept[..., 0] ** 2 + kept[..., 1] ** 2))
        assert sums["ef"][d] == energy


def check_cdet_normalisation_close_to_division():
    rng = np.random.default_rng(32)
    p = rng.integers(-(1 << 30), 1 << 30, (3, 500, 2))
    ef = rng.integers(1, 1 << 36, 500)
    eh = ef // 2 + rng.integers(0, 1 << 20, 500)
    metric, lags = cdet.normalise(p[0], p[1], p[2], ef, eh)
    den = np.maximum(2 * eh, ef)
    exact_lag = (p[0][:, 0]) / den * 2 ** 14
    inside = np.abs(exact_lag) < 2 ** 15 - 2
    assert np.max(np.abs(lags[inside, 0, 0] - exact_lag[inside])) <= 2 + 1e-3 * np.abs(exact_lag[inside]).max()
    magnitude = sum(np.abs(p[k][:, 0] + 1j * p[k][:, 1]) for k in range(3))
    ratio = metric / np.minimum(magnitude / den * 2 ** 16, 2 ** 18 - 1)
    assert np.all((ratio > 0.96) & (ratio < 1.02))


def check_noiseless_plateau_metric():
    rng = np.random.default_rng(33)
    n = 256
    quarter = (rng.integers(-400, 400, n // 4) + 1j * rng.integers(-400, 400, n // 4))
    symbol = np.tile(quarter, 4)
    stream = np.concatenate([np.zeros(300), symbol[-32:], symbol, np.zeros(300)])
    samples = np.stack([stream.real, stream.imag], axis=-1).astype(np.int64)[None]
    metric, lags, _sums = cdet.correlations(samples, 8, 1)
    end = 300 + 32 + n - 1
    assert abs(metric[end] / 65536.0 - 1.5) < 0.05, metric[end] / 65536.0
    assert abs(np.hypot(*lags[end, 0]) / 16384.0 - 0.75) < 0.01


def check_energy_floor_zeroes_weak_beats():
    # a constant of 3 LSB on two of three chains: M = 1.5 without a floor, and f = 10 lies above its energy
    n = 256
    samples = np.zeros((3, 1200, 2), dtype=np.int64)
    samples[:2, 200:, 0] = 3
    mask = 0b111
    metric, lags, sums = cdet.correlations(samples, 8, mask)
    assert metric[1100] == int(1.5 * 65536) and np.any(lags[1100] != 0)
    floored, floored_lags, _ = cdet.correlations(samples, 8, mask, None, 10)
    assert not np.any(floored) and not np.any(floored_lags)

    # floor_den = f C N with C the chains of the mask, the blanked ones included; the comparison is strict
    den = np.maximum(2 * sums["eh"], sums["ef"])
    assert cdet.floor_denominator(0x12345, 8, mask) == 0x2345 * 3 * n
    on_edge = int(den[1100]) // (3 * n)
    assert on_edge * 3 * n == den[1100] == 2 * 9 * n
    edge, _, _ = cdet.correlations(samples, 8, mask, None, on_edge)
    above, _, _ = cdet.correlations(samples, 8, mask, None, on_edge + 1)
    assert edge[1100] == metric[1100] and above[1100] == 0
    live = den >= on_edge * 3 * n
    assert np.array_equal(edge[live], metric[live]) and not np.any(edge[~live])
    blank = np.zeros((3, 1200), dtype=bool)
    blank[2] = True
    blanked, _, _ = cdet.correlations(samples, 8, mask, blank, on_edge + 1)
    assert blanked[1100] == 0

    # f = 0 never zeroes a beat, and den = 0 always does
    rng = np.random.default_rng(34)
    noise = rng.integers(-2, 3, (1, 900, 2))
    noise[0, :100] = 0
    plain, _, plain_sums = cdet.correlations(noise, 8, 1)
    zero_floor, _, _ = cdet.correlations(noise, 8, 1, None, 0)
    assert np.array_equal(plain, zero_floor)
    assert not np.any(plain[:100])


def check_second_correlation_and_frac_helper():
    metric = np.full(100, 1.5 * 65536, dtype=np.int64)
    second = dcor.second_correlation(metric, 32)
    assert second[99] == 16 * ((int(1.5 * 65536) ** 2) >> 16)
    for f in (0, 1, 0x4000, 0xFFFF):
        for v in (0, 12345, (1 << 31) - 1, 987654321):
            assert dcor.frac(f, v) == (f * v) >> 16


def check_frac_estimate_recovers_offsets():
    n = 1024
    for offset in (-1.99, -1.2, -0.3, 0.0, 0.77, 1.5, 1.99):
        lags = []
        for k in (1, 2, 3):
            angle = 2 * np.pi * offset * k / 4
            lags.append([int(round(60000 * np.cos(angle))), int(round(60000 * np.sin(angle)))])
        word = frac.estimate(np.array(lags), 5000, 10, 128, 1, 0, 5000 - 40, 0, 0, 0x00404080)
        assert abs(word / 8192.0 - offset) < 2e-3, (offset, word / 8192.0)
    dopp = int(round(2 ** 32 * 3.0 / n))
    angle = 2 * np.pi * (0.4 + 3.0) / 4
    lags = [[int(round(60000 * np.cos(angle * k))), int(round(60000 * np.sin(angle * k)))] for k in (1, 2, 3)]
    word = frac.estimate(np.array(lags), 5000, 10, 128, 1, 0, 4000, dopp, 0, 0x00404080)
    assert abs(word / 8192.0 - 0.4) < 2e-3, word / 8192.0
