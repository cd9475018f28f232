"""Target measurements of the model: the bit-true chain and its floating twin on the same bursts.

Usage: python3 -m mchmodel.targets KIND [--bursts N] [--seed S] [--backoff WORD] [--loop WORD] [--jobs J]
"""
import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import burst, channel, metrics, receiver_fixed, tables
from .desc import Descriptor
from .fixed import eqdm
from .floating import chain as float_chain
from .registers import Registers

KINDS = {
    # chains, snr, pairs, space, mod, taps, ppm
    "timing4": dict(chains=4, snr=0.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1),
    "timing1k5": dict(chains=1, snr=-3.0, pairs=5, space=2, mod=0, taps=False, ppm=0.0, ndata=1),
    "offset": dict(chains=1, snr=-3.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1),
    "evm": dict(chains=1, snr=30.0, pairs=1, space=2, mod=3, taps=True, ppm=20.0, ndata=6),
    "evm_long": dict(chains=1, snr=30.0, pairs=1, space=2, mod=3, taps=True, ppm=20.0, ndata=90),
    # the burst right after the opening: a late window with its burst 3 positions after the opening, or one
    # armed just in time (start = E + lead, lead 4 to 100) with its burst 3 positions after start
    "timing4_late": dict(chains=4, snr=0.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1, window="late"),
    "timing4_just": dict(chains=4, snr=0.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1, window="just"),
    "timing1k5_late": dict(chains=1, snr=-3.0, pairs=5, space=2, mod=0, taps=False, ppm=0.0, ndata=1,
                           window="late"),
    "timing1k5_just": dict(chains=1, snr=-3.0, pairs=5, space=2, mod=0, taps=False, ppm=0.0, ndata=1,
                           window="just"),
    "offset_late": dict(chains=1, snr=-3.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1, window="late"),
    "offset_just": dict(chains=1, snr=-3.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1, window="just"),
    # N = 256: 3 positions before an on-time window's last position with a lead of 300, or after a late opening
    "n256_end": dict(chains=1, snr=-3.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1, window="end",
                     nlog2=8),
    "n256_late": dict(chains=1, snr=-3.0, pairs=1, space=2, mod=0, taps=False, ppm=0.0, ndata=1, window="late",
                      nlog2=8),
}

# noise ahead of a burst of the opening kinds
OPEN_LEAD = 9000
# positions from the earliest opening E = T + N + CP + 64 to start: a late window, and the on-time one whose
# burst lies near its end
LATE_START = -200
END_LEAD = 300
# the detector's first sample after the arm time T, as the testbench's offered windows have it
METRIC_AFTER_ARM = 14
AFTER_OPENING = 3


def opening_window(window, position, n, cp, width, rng):
    """(start, arm time) of an opening kind's window around a burst at window position d."""
    warm = n + cp + 64
    if window == "late":
        earliest = position - AFTER_OPENING
        return earliest + LATE_START, earliest - warm
    if window == "just":
        start = position - AFTER_OPENING
        return start, start - int(rng.integers(4, 101)) - warm
    start = position + AFTER_OPENING - (width - 1)
    return start, start - END_LEAD - warm


def one_burst(kind, rng, seed, registers, nlog2=10):
    """Draw one burst of the target's conditions and receive it with both chains."""
    setting = KINDS[kind]
    nlog2 = setting.get("nlog2", nlog2)
    window_kind = setting.get("window")
    n = 1 << nlog2
    cp = n // 8
    table = tables.random_tables(seed, 8)
    table.v_nlog2 = nlog2
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=n * 25 // 32 // 2 * 2, pairs=setting["pairs"],
                                  space=setting["space"], ndata=setting["ndata"], mod=setting["mod"])
    signal = burst.generate(numerology, table, rng)
    mask = (1 << setting["chains"]) - 1
    noise = 256.0 / 10 ** (setting["snr"] / 20)
    length = (numerology.total_symbols() + 6) * (n + cp) + 4000
    arrival = 2000 + 2 * (n + cp) if window_kind is None else OPEN_LEAD
    length += arrival - 2000 - 2 * (n + cp)
    scene = channel.Scene(length, 0, 4, noise, seed)
    position = arrival + signal.window_position()
    window = 256
    early = int(rng.integers(16, window - 16))
    offset = float(rng.uniform(-34.0, 34.0))
    start, arm_time = position - early, 0
    if window_kind is not None:
        start, arm_time = opening_window(window_kind, position, n, cp, window, rng)
    descriptor = Descriptor(nlog2=nlog2, cp=cp, used=numerology.used, pairs=setting["pairs"],
                            space=setting["space"] if setting["pairs"] > 1 else 0, ndata=setting["ndata"],
                            mod=setting["mod"], win=window, start=start, chains=mask)
    path = channel.Path(offset_spacings=offset, level=256.0, clock_ppm=setting["ppm"])
    if setting["taps"]:
        path.taps = channel.three_tap(rng)
        path.chain_taps = {chain: channel.three_tap(rng) for chain in range(1, 4)}
    scene.add_burst(signal, arrival, path, descriptor.start, mask)
    real, imag = scene.digitize()
    # chains outside the mask carry no burst and are not read
    samples = receiver_fixed.conditioned(real[:setting["chains"]], imag[:setting["chains"]], registers)
    metric_time = arm_time + METRIC_AFTER_ARM if window_kind is not None else None
    fixed = receiver_fixed.receive(samples, 0, descriptor, registers, table, arm_time, metric_time=metric_time)
    floating = float_chain.receive(samples[..., 0] + 1j * samples[..., 1], 0, descriptor, registers, table,
                                   arm_time)
    truth = dict(window=arrival + signal.last_short_window(), offset=offset, cp=cp, signal=signal,
                 delay=max(delay for delay, _gain in path.taps))
    return fixed, floating, truth


def _burst(arguments):
    kind, seed, index, backoff, loop = arguments
    registers = Registers()
    for chain in range(4):
        registers.cond[chain]["CTRL"] = 0x4008
    if backoff is not None:
        registers.shadow["BACKOFF"] = backoff
    if loop is not None:
        registers.shadow["TRK_LOOP"] = loop
    draw = seed * 100000 + index
    return one_burst(kind, np.random.default_rng(draw), draw, registers)


def run(kind, bursts, seed, backoff=None, jobs=1, loop=None):
    """Every burst draws from its own generator, so the figures do not depend on jobs."""
    tasks = [(kind, seed, index, backoff, loop) for index in range(bursts)]
    if jobs > 1:
        with ProcessPoolExecutor(max_workers=jobs) as pool:
            rows = list(pool.map(_burst, tasks, chunksize=4))
    else:
        rows = [_burst(task) for task in tasks]
    return summarize(kind, rows)


def summarize(kind, rows):
    figures = {}
    fixed_timing = [f.timing if f.status == 0 else None for f, _fl, _t in rows]
    float_timing = [fl["timing"] if fl["status"] == 0 else None for _f, fl, _t in rows]
    truths = [t for _f, _fl, t in rows]
    figures["bursts"] = len(rows)
    figures["fixed_found"] = sum(f.status == 0 for f, _fl, _t in rows)
    figures["fixed_timing_rate"] = np.mean([d is not None and metrics.timing_inside_cp(d, t["window"], t["cp"])
                                            for d, t in zip(fixed_timing, truths)])
    figures["float_timing_rate"] = np.mean([d is not None and metrics.timing_inside_cp(d, t["window"], t["cp"])
                                            for d, t in zip(float_timing, truths)])
    fixed_ok = [(f, t) for f, _fl, t in rows if f.status == 0]
    figures["fixed_integer_correct"] = sum(metrics.integer_offset_correct(f.g, t["offset"], f.frac / 8192.0)
                                           for f, t in fixed_ok)
    fixed_fracs = [f.frac / 8192.0 for f, _t in fixed_ok]
    float_rows = [(fl, t) for _f, fl, t in rows if fl["status"] == 0]
    figures["fixed_frac_rms"] = metrics.fractional_rms_error(fixed_fracs, [t["offset"] for _f, t in fixed_ok])
    figures["float_frac_rms"] = metrics.fractional_rms_error([fl["frac"] for fl, _t in float_rows],
                                                             [t["offset"] for _fl, t in float_rows])
    if kind.startswith("evm"):
        fixed_points, float_points, references = [], [], []
        for fixed, floating, truth in rows:
            if fixed.status or floating["status"]:
                continue
            for index, entry in enumerate(fixed.symbols):
                points, _gs, _lmax = eqdm.equalize(entry["y"], entry["h"], fixed.noise, 1)
                fixed_points.append((points[:, 0] + 1j * points[:, 1]) / 8192.0)
                float_points.append(floating["symbols"][index]["points"])
                signal = truth["signal"]
                references.append(signal.spectra[signal.numerology.first_data_symbol() + index,
                                                 signal.data_bins[index]])
        figures["fixed_evm_db"] = metrics.evm_db(fixed_points, references)
        figures["float_evm_db"] = metrics.evm_db(float_points, references)
    return figures


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mchmodel.targets")
    parser.add_argument("kind", choices=sorted(KINDS))
    parser.add_argument("--bursts", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--backoff", type=lambda text: int(text, 0), default=None, help="BACKOFF word")
    parser.add_argument("--loop", type=lambda text: int(text, 0), default=None, help="TRK_LOOP word")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args(argv)
    figures = run(args.kind, args.bursts, args.seed, args.backoff, args.jobs, args.loop)
    for key, value in figures.items():
        print("%s=%s" % (key, value))
    return 0


if __name__ == "__main__":
    sys.exit(main())
