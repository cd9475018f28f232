"""Channel estimate and fine timing of noiseless bursts against the channel they were sent through."""
import numpy as np

from mchmodel import burst, channel, receiver_fixed, tables
from mchmodel.desc import Descriptor
from mchmodel.fixed import chest
from mchmodel.registers import Registers
from mchmodel.tables import qpsk_point

def _receive(nlog2, cp, seed, step, backoff, gains):
    n = 1 << nlog2
    rng = np.random.default_rng(seed)
    table = tables.random_tables(seed, 8)
    table.v_nlog2 = nlog2
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=n * 25 // 32 // 2 * 2, ndata=1, mod=0)
    signal = burst.generate(numerology, table, rng)
    scene = channel.Scene(8 * (n + cp) + 4000, 0, 4, 0.0, seed)
    arrival = 2000 + n + cp
    mask = (1 << len(gains)) - 1
    descriptor = Descriptor(nlog2=nlog2, cp=cp, used=numerology.used, ndata=1, mod=0, win=256,
                            start=arrival + signal.window_position() - 128, chains=mask)
    path = channel.Path(offset_spacings=4.0 * step, level=256.0,
                        chain_taps={chain: [(0, gain)] for chain, gain in enumerate(gains)})
    scene.add_burst(signal, arrival, path, descriptor.start, mask)

    registers = Registers()
    registers.shadow["BACKOFF"] = backoff
    registers.shadow["EDGE_X"] = 0x4000
    registers.shadow["EDGE_Y"] = 0xF333
    for chain in range(4):
        registers.cond[chain]["CTRL"] = 0x4008
    real, imag = scene.digitize()
    samples = receiver_fixed.conditioned(real, imag, registers)
    result = receiver_fixed.receive(samples, 0, descriptor, registers, table, 0)
    return result, numerology, descriptor, arrival + signal.last_short_window()


def check_channel_pass_follows_window_lead():
    # the smoother removes the ramp that the full-band preamble measures, so H follows any lead in the CP
    cases = [(8, 32, 301, -1, 0x1900E1C0, [0.8 * np.exp(0.6j), 0.5 * np.exp(-2.1j)], (1, 31)),
             (8, 32, 302, 3, 0x2000E000, [0.7 * np.exp(-1.3j)], (1, 31)),
             (10, 128, 308, 2, 0x1900E1C0, [0.8 * np.exp(0.6j)], (1, 127)),
             (10, 64, 309, -2, 0x1000E400, [0.6 * np.exp(2.2j), 0.9, 0.4j, -0.7], (1, 63))]
    for nlog2, cp, seed, step, backoff, gains, (low, high) in cases:
        n = 1 << nlog2
        result, numerology, descriptor, truth = _receive(nlog2, cp, seed, step, backoff, gains)
        name = "N=%d CP=%d" % (n, cp)
        assert result.status == 0 and result.g == step, (name, result.status, result.g)
        lead = truth - result.timing
        assert low <= lead <= high, (name, "scene no longer leads inside the CP", lead)

        # expected H: chain gain, front-end and FFT gains, the FULL window's carrier phase and the timing ramp
        scale = 256.0 * 8 * n / np.sqrt(numerology.used) / 2 ** ((nlog2 + 1) // 2)
        full_start = result.timing + n + cp
        phase = np.exp(2j * np.pi * 4 * step * (full_start - descriptor.start) / n)
        bins = np.arange(n)
        ramp = np.exp(-2j * np.pi * bins * lead / n)
        used = numerology.used_mask()
        for chain, gain in enumerate(gains):
            estimate = result.channel[chain, :, 0] + 1j * result.channel[chain, :, 1]
            expected = gain * scale * phase * ramp
            error = np.abs(estimate[used] / expected[used] - 1)
            assert error.max() < 0.01, (name, chain, float(error.max()), int(np.argmax(error)))
            assert not estimate[~used].any(), (name, chain)

            # nv in 256 LSB^2 per bin, against -40 dB of the channel power per used bin or its floor of one
            assert result.noise[chain] <= max(1.0, 1e-4 * abs(gain * scale) ** 2 / 256.0), (name, chain, result.noise[chain])

        # the fine timing is the lead less half a CP
        fine_true = 256 * lead - 128 * cp
        assert abs(result.fine - fine_true) <= 256, (name, result.fine, fine_true)


def check_channel_pass_ignores_backoff():
    nlog2 = 10
    n = 1 << nlog2
    used = n * 25 // 32 // 2 * 2
    table = tables.random_tables(5, 8)
    bins = np.arange(n)
    used_bins = chest.used_mask(nlog2, used)
    grid = used_bins & (bins % 4 == 0)

    def quantized(values):
        return np.stack([np.round(values.real), np.round(values.imag)], axis=-1).astype(np.int64)[None]

    # a lead of -16 is a window 16 samples late, and 2,100 aliases to 2,100 - 2N
    for lead, fine in ((-16, 256 * -16 - 128 * 128), (40, 256 * 40 - 128 * 128), (2100, 256 * 52 - 128 * 128)):
        truth = 1800 * np.exp(0.6j) * np.exp(-2j * np.pi * bins * lead / n)
        full = np.where(used_bins, truth * qpsk_point(table.x2[bins]), 0)
        short = np.where(grid, 2 * truth * qpsk_point(table.x1[(bins // 4) % len(table.x1)]), 0)
        results = []
        for word in (0x00000008, 0x1900E1C0, 0x7A5AFFF0):
            registers = dict(Registers().shadow, BACKOFF=word)
            results.append(chest.channel_pass(quantized(short), quantized(full), table, nlog2, 128, used, 1, 0,
                                              registers))
        first = results[0]
        for other in results[1:]:
            assert np.array_equal(first["hs"], other["hs"]) and first["fine"] == other["fine"], lead
            assert np.array_equal(first["nv"], other["nv"]), lead
        estimate = first["hs"][0, :, 0] + 1j * first["hs"][0, :, 1]
        error = np.abs(estimate[used_bins] / truth[used_bins] - 1)
        assert error.max() < 0.01, (lead, float(error.max()))
        assert abs(first["fine"] - fine) <= 256, (lead, first["fine"], fine)
