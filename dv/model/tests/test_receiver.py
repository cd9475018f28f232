"""Noiseless and high-SNR bursts through the floating twin and the bit-true chain."""
import numpy as np

from mchmodel import burst, channel, receiver_fixed, tables
from mchmodel.desc import Descriptor
from mchmodel.floating import chain as float_chain
from mchmodel.registers import Registers


# the edges and back-off these scenes were placed for, away from the reset words
EDGE_X = 0x4000
EDGE_Y = 0xF333
BACKOFF = 0x1900E1C0


def _scene(nlog2, cp, offset, mod, snr_db, seed, chains=1, taps=None):
    n = 1 << nlog2
    rng = np.random.default_rng(seed)
    table = tables.random_tables(seed, 8)
    table.v_nlog2 = nlog2
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=n * 25 // 32 // 2 * 2, ndata=3, mod=mod)
    signal = burst.generate(numerology, table, rng)
    noise = 0.0 if snr_db is None else 256.0 / 10 ** (snr_db / 20)
    scene = channel.Scene(10 * (n + cp) + 4000, 0, 4, noise, seed)
    arrival = 2000 + n + cp
    position = arrival + signal.window_position()
    mask = (1 << chains) - 1
    descriptor = Descriptor(nlog2=nlog2, cp=cp, used=numerology.used, ndata=3, mod=mod, win=256,
                            start=position - 100, chains=mask)
    scene.add_burst(signal, arrival, channel.Path(offset_spacings=offset, level=256.0,
                                                  taps=taps or [(0, 1.0)]), descriptor.start, mask)
    registers = Registers()
    registers.shadow["EDGE_X"] = EDGE_X
    registers.shadow["EDGE_Y"] = EDGE_Y
    registers.shadow["BACKOFF"] = BACKOFF
    for index in range(4):
        registers.cond[index]["CTRL"] = 0x4008
    real, imag = scene.digitize()
    samples = receiver_fixed.conditioned(real, imag, registers)
    return signal, arrival, descriptor, registers, table, samples


def check_noiseless_float_timing_and_offset():
    cases = [(8, 32, 0.0), (8, 32, 1.999), (8, 32, -33.2), (8, 64, 13.4), (10, 128, -7.7), (10, 64, 5.25),
             (9, 64, 21.1), (8, 16, -2.0), (10, 24, 34.0), (11, 32, -34.0), (12, 56, 2.0)]
    for seed, (nlog2, cp, offset) in enumerate(cases):
        signal, arrival, descriptor, registers, table, samples = _scene(nlog2, cp, offset, 0, None, 40 + seed)
        result = float_chain.receive(samples[..., 0] + 1j * samples[..., 1], 0, descriptor, registers, table, 0)
        truth = arrival + signal.last_short_window()
        assert result["status"] == 0, (nlog2, cp, offset)
        assert -cp < result["timing"] - truth <= 0, (nlog2, cp, offset, result["timing"] - truth)
        total = result["frac"] + 4 * result["g"]
        assert abs(total - offset) < 0.01, (nlog2, cp, offset, total)


def check_noiseless_fixed_matches_float_acquisition():
    for seed, (nlog2, cp, offset) in enumerate([(8, 32, 4.3), (8, 16, -11.6), (10, 128, 30.2)]):
        signal, arrival, descriptor, registers, table, samples = _scene(nlog2, cp, offset, 1, None, 60 + seed)
        fixed = receiver_fixed.receive(samples, 0, descriptor, registers, table, 0)
        floating = float_chain.receive(samples[..., 0] + 1j * samples[..., 1], 0, descriptor, registers, table, 0)
        assert fixed.status == 0 and floating["status"] == 0
        assert abs(fixed.timing - floating["timing"]) <= 1, (fixed.timing, floating["timing"])
        assert fixed.g == floating["g"]
        assert abs(fixed.frac / 8192.0 - floating["frac"]) < 2e-3, (fixed.frac / 8192.0, floating["frac"])
        assert abs(fixed.frac / 8192.0 + 4 * fixed.g - offset) < 0.01


def check_llr_signs_match_bits_at_high_snr():
    for seed, (mod, chains) in enumerate([(0, 1), (1, 2), (2, 4), (3, 1), (3, 4)]):
        signal, arrival, descriptor, registers, table, samples = _scene(8, 32, 2.6 - seed, mod, 45.0, 80 + seed,
                                                                        chains)
        result = receiver_fixed.receive(samples, 0, descriptor, registers, table, 0)
        assert result.status == 0
        for index, entry in enumerate(result.symbols):
            width = 2 * (mod + 1)
            llrs = entry["llrs"][:, :width]
            bits = signal.data_bits[index]
            assert np.array_equal(entry["bins"], signal.data_bins[index])
            wrong = np.sum((llrs > 0) != (bits == 0))
            assert wrong == 0, (mod, chains, index, wrong)


def check_single_chain_ignores_other_chains():
    signal, arrival, descriptor, registers, table, samples = _scene(8, 32, 1.1, 1, None, 90)
    noisy = samples.copy()
    noisy[1:] = np.random.default_rng(1).integers(-900, 900, noisy[1:].shape)
    first = receiver_fixed.receive(samples, 0, descriptor, registers, table, 0)
    second = receiver_fixed.receive(noisy, 0, descriptor, registers, table, 0)
    assert first.timing == second.timing and first.frac == second.frac and first.g == second.g
    for a, b in zip(first.symbols, second.symbols):
        assert np.array_equal(a["llrs"], b["llrs"])
