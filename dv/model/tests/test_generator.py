"""Generator checks: preamble structure, power, descriptor round trip."""
import numpy as np

from mchmodel import burst, tables
from mchmodel.desc import Descriptor, Report


def _burst(nlog2=8, cp=32, pairs=1, space=2, mod=0):
    rng = np.random.default_rng(5)
    table = tables.random_tables(9, 8)
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=(1 << nlog2) * 3 // 4 // 2 * 2, pairs=pairs,
                                  space=space, ndata=3, mod=mod)
    return burst.generate(numerology, table, rng)


def check_short_preamble_repeats_four_times():
    for nlog2, cp in ((8, 32), (10, 128), (12, 256)):
        signal = _burst(nlog2, cp)
        wave = signal.waveform()
        n = 1 << nlog2
        body = wave[cp:cp + n].reshape(4, n // 4)
        for index in range(1, 4):
            assert np.allclose(body[index], body[0], atol=1e-9)
        assert np.allclose(wave[:cp], wave[n:n + cp], atol=1e-9)


def check_preambles_have_equal_power():
    signal = _burst(10, 64)
    n = 1 << 10
    wave = signal.waveform()
    short = np.mean(np.abs(wave[64:64 + n]) ** 2)
    full = np.mean(np.abs(wave[n + 128:2 * n + 128]) ** 2)
    assert abs(short / full - 1) < 0.02, (short, full)


def check_pair_spacing():
    signal = _burst(8, 32, pairs=3, space=4)
    assert signal.kinds[:10] == ["short", "full", "filler", "filler", "short", "full", "filler", "filler",
                                 "short", "full"]
    assert signal.kinds[10:] == ["data"] * 3


def check_descriptor_and_report_round_trip():
    descriptor = Descriptor(tag=0xBEEF, nlog2=12, chains=0xF, mod=3, tset=1, pairs=5, cp=1024, win=2048,
                            space=255, start=(1 << 63) + 5, ndata=4095, used=4094, pspace=32, pper=16,
                            gain=0xA5, dopp=-(1 << 31), ramp=-7)
    assert Descriptor.unpack(descriptor.pack()) == descriptor
    report = Report(tag=1, status=5, g=-9, ctx=15, flags=0x3FF, peak=0xFFFF, timing=123456789, frac=-16384,
                    fine=-300, nsym=4095, slips=3, stuffs=250, nv=[1, 2, 0xFFFF, 4])
    assert Report.unpack(report.pack()) == report
    assert (descriptor.pack() >> 16) & 0xF == 12
