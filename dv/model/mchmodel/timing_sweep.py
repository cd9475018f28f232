"""Noiseless timing over random table sets, the back-off coefficients and the CP lower bound L(N).

Usage: python3 -m mchmodel.timing_sweep [--tables 300] [--jobs 3] [--sizes 8,9,10,11,12]
           [--before X,Y] [--after X,Y] [--backoff WORD] [--margin 4] [--fit] [--out FILE] [--load FILE]
           [--pairs 1,2,3,4,5] [--steps 4,6,9]
       python3 -m mchmodel.timing_sweep --binding late,ontime [--position-step 4] [--jobs 6]

Every burst is noiseless on one chain after silence, with its own random
table set, data and carrier offset, and the double correlator decides with a
back-off of zero. t is then the decided window start less the start s of the
last pair's short-preamble CP. With a back-off z the burst is inside its CP,
in (s, s + CP], exactly when t - CP <= z <= t - 1. The margin asked of L(N)
on both sides is max(--margin, N/256) samples, because the spread between
table sets grows with N.

``--pairs`` sweeps every K of the list at the smallest spacing (S = 2), with
the same table set and offset for every K of one set, and every K enters the
row of its N and CP. ``--steps`` places a louder burst A (another size, CP
N/8, three QPSK data symbols, its own table set) one CP of A before a single
pair B with W = 14, A louder by each step in dB, and reports t - z of B per
N, CP and step, at CP = L(N), N/8 and N/4. Those rows enter neither the fit
nor L(N). The edges and back-off after default to the reset words.

``--binding`` sweeps where a window binds a noiseless burst, one burst per
window position d with its own table set and offset, every register at
reset, at CP = L(N), N/8 and N/4 and K = 1 to 5 (``--pairs``) at S = 2. The
arm time T gives the earliest opening E = T + N + CP + 64, and the
detector's first sample is T + 14. A late window has start = E - 200 and
W = 256, so it opens at E, and d runs from E + 16 down to E - CP - 200. An
on-time window has start = O = E + 300 (lead 300) and W = 256, and d runs
from O - CP - 100 to O + W + CP + 100. Each row gives the d range of the
bound bursts, the bursts inside the window proper that were found, t of the
bound ones (decided start less the start of the last pair's short-preamble
CP, inside when 1 <= t <= CP) with every burst outside, the smallest f - T
(f the burst's first sample) among them and the refusals by reason.
"""
import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import burst, channel, defs, tables
from .desc import Descriptor
from .fixed import cdet, ctrl, dcor
from .floating import chain as float_chain
from .registers import Registers

RESET_THRESH = 0x2000
RESET_FLOOR = defs.MCH_SHD_RESET_DET_FLOOR & 0xFFFF
WINDOW = 256
EARLY = 128
SPACE = 2
# the burst after a louder one: its window, and the louder burst's table seed and data
STEP_WINDOW = 14
STEP_EARLY = 7
STEP_TABLES = 7777
STEP_DATA = 3


def step_cps(nlog2):
    """The CPs swept after a louder burst: L(N), N/8 and N/4."""
    n = 1 << nlog2
    return {getattr(defs, "MCH_CP_LOW_%d" % n), n // 8, n // 4}


def cps(nlog2):
    """Every CP up to 64 and a few larger ones, N/8 and N/4 among them."""
    n = 1 << nlog2
    values = set(range(16, min(64, n // 4) + 1, 8))
    values |= {value for value in (96, 128, 192, 256, 512) if value <= n // 4}
    values |= {n // 8, n // 4}
    return sorted(values)


def edges(curve, ip, span, edge_x, edge_y):
    """(left, right) by the double correlator's rules on one stored curve."""
    peak = int(curve[ip])
    right_limit = dcor.frac(edge_y, peak)
    right = ip + span
    stop = min(ip + span, len(curve) - 1)
    below = np.flatnonzero(curve[ip + 1:stop + 1] < right_limit)
    if len(below):
        right = ip + 1 + int(below[0])
    left_limit = dcor.frac(edge_x, peak)
    low = max(ip - span, 0)
    left = low
    below = np.flatnonzero(curve[low:ip] < left_limit)
    if len(below):
        left = low + int(below[-1])
    return left, right


def used_bins(nlog2):
    return (1 << nlog2) * 25 // 32 // 2 * 2


def one(nlog2, cp, table_seed, offset, settings, pairs=1, step=None, index=0):
    """t of one noiseless burst for each (EDGE_X, EDGE_Y) word pair of settings, then the curve's maximum
    less the index of the burst's window position d, then 1 when the window binds the burst with every
    register at reset and 0 when it refuses it.

    t comes from the edges at a back-off of zero, so it is taken where the threshold is passed, whether or
    not that decision lies inside the binding region.

    pairs: preamble pairs K at spacing S = 2. step: None after silence, or the level of the louder burst
    A before it in dB, A's numerology following from ``index``, the table set's number.
    """
    n = 1 << nlog2
    table = tables.random_tables(table_seed, 8)
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=used_bins(nlog2), pairs=pairs, space=SPACE, ndata=1,
                                  mod=0)
    rng = np.random.default_rng(table_seed)
    signal = burst.generate(numerology, table, rng)
    span = n // 2 + cp
    arrival = 2 * n + 2 * cp + 600
    window, early = WINDOW, EARLY
    louder = None
    if step is not None:
        # A is never B's size, ends one CP of A before B, and its detector sums are in B's
        nlog2_a = 8 + (nlog2 - 8 + 1 + index % 4) % 5
        cp_a = (1 << nlog2_a) // 8
        numerology_a = burst.Numerology(nlog2=nlog2_a, cp=cp_a, used=used_bins(nlog2_a), ndata=STEP_DATA, mod=0)
        signal_a = burst.generate(numerology_a, tables.random_tables(table_seed + STEP_TABLES, 8), rng)
        arrival = max(arrival, 200 + signal_a.length + cp_a)
        louder = (signal_a, arrival - cp_a - signal_a.length,
                  channel.Path(offset_spacings=-offset / 2, level=256.0 * 10 ** (step / 20)))
        window, early = STEP_WINDOW, STEP_EARLY
    position = arrival + signal.window_position()
    descriptor = Descriptor(nlog2=nlog2, cp=cp, used=numerology.used, pairs=pairs, space=SPACE if pairs > 1 else 0,
                            ndata=1, mod=0, win=window, start=position - early, chains=1)
    scene = channel.Scene(arrival + signal.length + span + 2 * n, 0, 1, 0.0, table_seed)
    if louder is not None:
        signal_a, arrival_a, path_a = louder
        scene.add_burst(signal_a, arrival_a, path_a, arrival_a, 1)
    scene.add_burst(signal, arrival, channel.Path(offset_spacings=offset, level=256.0), descriptor.start, 1)
    real, imag = scene.digitize()
    metric, lags, _sums = cdet.correlations(np.stack([real, imag], axis=-1), nlog2, 1, None, RESET_FLOOR)
    _late, open_time, _nothing = ctrl.opening(0, descriptor)
    first_x, first_y = settings[0]
    reference = dcor.decide(metric, lags, 0, open_time, nlog2, cp, window, pairs, SPACE, span, first_x, first_y,
                            0, RESET_THRESH, lead=ctrl.lead(0, descriptor))
    if reference["decided"] is None:
        raise RuntimeError("no detection: N=%d CP=%d K=%d tables %d" % (n, cp, pairs, table_seed))
    # t counts from the start of the last pair's short-preamble CP
    start = arrival + signal.last_short_window() - cp
    last = reference["base"] + (min(pairs, 5) - 1) * reference["delta"]
    result = []
    for edge_x, edge_y in settings:
        left, right = edges(reference["curve"], reference["ip"], span, edge_x, edge_y)
        result.append(last + ((left + right) >> 1) - (n - 1) - start)
    # the search above must be the double correlator's own
    if result[0] != last + reference["decided"] - (n - 1) - start:
        raise RuntimeError("edge search differs from the double correlator model")
    # the curve's maximum less the index of the window position d
    result.append(int(np.argmax(reference["curve"])) - (span + early))
    shadow = Registers().shadow
    bound = dcor.decide(metric, lags, 0, open_time, nlog2, cp, window, pairs, SPACE, span, shadow["EDGE_X"],
                        shadow["EDGE_Y"], shadow["BACKOFF"], shadow["THRESH"], lead=ctrl.lead(0, descriptor))
    result.append(int(bound["found"]))
    return result


BIND_WINDOW = 256
BIND_LATE_START = 200
BIND_LEAD = 300
BIND_METRIC_AFTER_ARM = 14


def binding_positions(kind, cp, step):
    """d less E (late) or less O (on time) of every swept burst."""
    if kind == "late":
        return list(range(16, -cp - 200 - 1, -step))
    return list(range(-cp - 100, BIND_WINDOW + cp + 100 + 1, step))


def bind_one(kind, nlog2, cp, pairs, shift, seed, offset):
    """(shift, found, refused, t, f - T) of one noiseless burst at window position E + shift or O + shift."""
    decision, t, first = bind_decision(kind, nlog2, cp, pairs, shift, seed, offset)
    return shift, bool(decision["found"]), decision["refused"], t, first


def bind_decision(kind, nlog2, cp, pairs, shift, seed, offset, mod=0, twin=False):
    """(decision, t or None, f - T) of one noiseless burst at window position E + shift (late) or O + shift
    (on time), from the bit-true double correlator or with ``twin`` from the floating one."""
    n = 1 << nlog2
    shadow = Registers().shadow
    table = tables.random_tables(seed, 8)
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=used_bins(nlog2), pairs=pairs, space=SPACE, ndata=1,
                                  mod=mod)
    signal = burst.generate(numerology, table, np.random.default_rng(seed))
    span = ctrl.span_of(Descriptor(nlog2=nlog2, cp=cp), shadow["SPAN"])
    arm = 2 * (n + cp) + 600
    earliest = arm + n + cp + ctrl.WARMUP_EXTRA
    if kind == "late":
        start = earliest - BIND_LATE_START
        position = earliest + shift
    else:
        start = earliest + BIND_LEAD
        position = start + shift
    arrival = position - signal.window_position()
    descriptor = Descriptor(nlog2=nlog2, cp=cp, used=numerology.used, pairs=pairs, space=SPACE if pairs > 1 else 0,
                            ndata=1, mod=mod, win=BIND_WINDOW, start=start, chains=1)
    late, open_time, _nothing = ctrl.opening(arm, descriptor)
    if late != (kind == "late"):
        raise RuntimeError("binding sweep: window of kind %s opens %s" % (kind, "late" if late else "on time"))
    searched = ctrl.searched(descriptor, open_time)
    shape = dcor.geometry(open_time, nlog2, cp, searched, pairs, SPACE, span)
    range_end = shape["base"] + (shape["pairs"] - 1) * shape["delta"] + shape["length"] - 1
    length = max(arrival + signal.length, range_end) + 64
    scene = channel.Scene(length, 0, 1, 0.0, seed)
    scene.add_burst(signal, arrival, channel.Path(offset_spacings=offset, level=256.0), start, 1)
    real, imag = scene.digitize()
    first = arm + BIND_METRIC_AFTER_ARM
    samples = np.stack([real, imag], axis=-1)[:, first:range_end + 1]
    if twin:
        metric, lags = float_chain.metric_and_lags(samples[..., 0] + 1j * samples[..., 1], nlog2, 1,
                                                   shadow["DET_FLOOR"])
        decision = float_chain.decide(metric, lags, first, open_time, nlog2, cp, searched, pairs, SPACE, span,
                                      (shadow["EDGE_X"] & 0xFFFF) / 65536.0, (shadow["EDGE_Y"] & 0xFFFF) / 65536.0,
                                      dcor.backoff_samples(shadow["BACKOFF"], nlog2, cp),
                                      (shadow["THRESH"] & 0x3FFFF) / 65536.0, lead=ctrl.lead(arm, descriptor))
    else:
        metric, lags, _sums = cdet.correlations(samples, nlog2, 1, None, shadow["DET_FLOOR"] & 0xFFFF)
        decision = dcor.decide(metric, lags, first, open_time, nlog2, cp, searched, pairs, SPACE, span,
                               shadow["EDGE_X"], shadow["EDGE_Y"], shadow["BACKOFF"], shadow["THRESH"], late,
                               lead=ctrl.lead(arm, descriptor))
    t = None
    if decision["found"]:
        t = decision["timing"] - (arrival + signal.last_short_window() - cp)
    return decision, t, arrival - arm


def _bind_task(arguments):
    kind, nlog2, cp, pairs = arguments[:4]
    return (kind, nlog2, cp, pairs), bind_one(*arguments)


def binding_sweep(kinds, sizes, pairs, step, jobs, seed=1):
    """{(kind, nlog2, cp, K): [(shift, found, refused, t, f - T)]} with a fresh table set and offset per burst."""
    draw = np.random.default_rng(seed)
    tasks = []
    for kind in kinds:
        for nlog2 in sizes:
            for cp in sorted(step_cps(nlog2)):
                for k in pairs:
                    for shift in binding_positions(kind, cp, step):
                        tasks.append((kind, nlog2, cp, k, shift, int(draw.integers(1 << 30)),
                                      float(draw.uniform(-34.0, 34.0))))
    # the longest scenes first, so that the pool ends together
    tasks.sort(key=lambda task: -(task[1] * 8 + task[3]))
    rows = {}
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        for key, value in pool.map(_bind_task, tasks, chunksize=4):
            rows.setdefault(key, []).append(value)
    return {key: sorted(value) for key, value in rows.items()}


def print_binding(rows, out=sys.stdout):
    shadow = Registers().shadow
    for kind in ("late", "ontime"):
        keys = sorted(key for key in rows if key[0] == kind)
        if not keys:
            continue
        origin = "E" if kind == "late" else "O"
        if kind == "late":
            print("Late windows: start = E - %d, W = %d, opening E = T + N + CP + 64; inside = d >= E"
                  % (BIND_LATE_START, BIND_WINDOW), file=out)
        else:
            print("On-time windows: start = O = E + %d (lead %d), W = %d; inside = O <= d <= O + W - 1"
                  % (BIND_LEAD, BIND_LEAD, BIND_WINDOW), file=out)
        print("%5s %5s %2s %6s  %-15s %-9s %-11s %6s %8s  %s" % (
            "N", "CP", "K", "bursts", "bound d-%s" % origin, "inside", "t", "out CP", "min f-T",
            "refused (threshold/edge/region/passes)"), file=out)
        for key in keys:
            _kind, nlog2, cp, k = key
            entries = rows[key]
            bound = [entry for entry in entries if entry[1]]
            if kind == "late":
                inside = [entry for entry in entries if entry[0] >= 0]
            else:
                inside = [entry for entry in entries if 0 <= entry[0] <= BIND_WINDOW - 1]
            shifts = [entry[0] for entry in bound]
            times = [entry[3] for entry in bound]
            outside = [(entry[0], entry[3]) for entry in bound if not 1 <= entry[3] <= cp]
            refused = [sum(entry[2] == reason for entry in entries)
                       for reason in ("threshold", "edge", "region", "passes")]
            print("%5d %5d %2d %6d  %-15s %-9s %-11s %6d %8s  %s" % (
                1 << nlog2, cp, k, len(entries),
                "%d..%d" % (min(shifts), max(shifts)) if shifts else "none",
                "%d/%d" % (sum(entry[1] for entry in inside), len(inside)),
                "%d..%d" % (min(times), max(times)) if times else "-",
                len(outside), min(entry[4] for entry in bound) if bound else "-",
                "/".join(str(value) for value in refused)), file=out)
            gaps = [entry[0] for entry in entries if not entry[1] and shifts and min(shifts) < entry[0] < max(shifts)]
            if gaps:
                print("      not bound inside the bound range at d-%s = %s" % (origin, gaps[:12]), file=out)
            missed = [entry[0] for entry in inside if not entry[1]]
            if missed:
                print("      not found inside the window at d-%s = %s" % (origin, missed[:12]), file=out)
            if outside:
                print("      outside the CP (d-%s, t): %s" % (origin, outside[:12]), file=out)
    bound = [entry for entries in rows.values() for entry in entries if entry[1]]
    bad = [entry for key, entries in rows.items() for entry in entries if entry[1] and not 1 <= entry[3] <= key[2]]
    lost = [entry for key, entries in rows.items() for entry in entries if not entry[1]
            and (entry[0] >= 0 if key[0] == "late" else 0 <= entry[0] <= BIND_WINDOW - 1)]
    print("Bound %d of %d bursts, %d outside the CP, %d inside a window not found, smallest f - T %s, "
          "BACKOFF 0x%08X" % (len(bound), sum(len(entries) for entries in rows.values()), len(bad), len(lost),
                              min(entry[4] for entry in bound) if bound else "-", shadow["BACKOFF"]), file=out)


def _task(arguments):
    nlog2, cp, table_seed, offset, settings, pairs, step, index = arguments
    return nlog2, cp, step, one(nlog2, cp, table_seed, offset, settings, pairs, step, index)


def sweep(sizes, count, jobs, settings, seed=1, pairs=(1,), steps=()):
    """({(nlog2, cp): array (count * len(pairs), settings)}, {(nlog2, cp, step): array (count, settings)}) of t."""
    draw = np.random.default_rng(seed)
    tasks = []
    for index in range(count):
        # offsets cover the whole range, and every tenth set sits at the fractional wrap of +-2 spacings
        offset = float(draw.uniform(-34.0, 34.0))
        if index % 10 == 0:
            offset = float(draw.choice([-2.0, 2.0, -1.999, 1.999]))
        for nlog2 in sizes:
            for cp in cps(nlog2):
                for k in pairs:
                    tasks.append((nlog2, cp, 10000 + index, offset, settings, k, None, index))
                if cp in step_cps(nlog2):
                    for step in steps:
                        tasks.append((nlog2, cp, 10000 + index, offset, settings, 1, step, index))
    rows, step_rows = {}, {}
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        for nlog2, cp, step, values in pool.map(_task, tasks, chunksize=8):
            if step is None:
                rows.setdefault((nlog2, cp), []).append(values)
            else:
                step_rows.setdefault((nlog2, cp, step), []).append(values)
    return ({key: np.array(value) for key, value in rows.items()},
            {key: np.array(value) for key, value in step_rows.items()})


def _reset_task(arguments):
    nlog2, cp, table_seed, offset = arguments
    shadow = Registers().shadow
    t = one(nlog2, cp, table_seed, offset, [(shadow["EDGE_X"], shadow["EDGE_Y"])])[0]
    return nlog2, cp, table_seed, offset, t - dcor.backoff_samples(shadow["BACKOFF"], nlog2, cp)


def reset_positions(tasks, jobs=3):
    """Decided start less the CP start with the reset registers, for (nlog2, cp, table seed, offset) tasks."""
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(_reset_task, tasks, chunksize=4))


def margins(low, high, cp, z):
    """Samples to spare on the early and the late side of the CP for t in [low, high]."""
    return z - (high - cp), (low - 1) - z


def margin_of(nlog2, margin):
    return max(margin, (1 << nlog2) // 256)


def lower_bounds(rows, column, word, margin):
    """L(N): the smallest swept CP from which every swept CP keeps its margin on both sides."""
    result = {}
    for nlog2 in sorted({key[0] for key in rows}):
        swept = sorted(cp for (size, cp) in rows if size == nlog2)
        bound = None
        for cp in reversed(swept):
            series = rows[(nlog2, cp)][:, column]
            z = dcor.backoff_samples(word, nlog2, cp)
            if min(margins(series.min(), series.max(), cp, z)) < margin_of(nlog2, margin):
                break
            bound = cp
        result[nlog2] = bound
    return result


def fit(rows, column, margin):
    """The BACKOFF word whose smallest L(N) over the sizes is best, then whose worst margin is largest."""
    best = None
    for bo_cp in range(0, 1 << 14, 1 << 7):
        for bo_n in range(-(1 << 14), 0, 1 << 6):
            word = ((bo_cp & 0xFFFF) << 16) | (bo_n & 0xFFFF)
            bounds = lower_bounds(rows, column, word, margin)
            if any(value is None for value in bounds.values()):
                continue
            worst = min(min(margins(rows[key][:, column].min(), rows[key][:, column].max(), key[1],
                                    dcor.backoff_samples(word, *key))) - margin_of(key[0], margin)
                        for key in rows if key[1] >= bounds[key[0]])
            score = (sum(bounds.values()), -worst)
            if best is None or score < best[0]:
                best = (score, word)
    return best[1]


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mchmodel.timing_sweep")
    parser.add_argument("--tables", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--sizes", default="8,9,10,11,12")
    parser.add_argument("--before", default="0x4000,0x2666", help="EDGE_X,EDGE_Y words to compare against")
    reset = Registers().shadow
    parser.add_argument("--after", default="0x%X,0x%X" % (reset["EDGE_X"], reset["EDGE_Y"]),
                        help="EDGE_X,EDGE_Y words that L(N) is set for (the reset words)")
    parser.add_argument("--backoff", default="0x%08X" % reset["BACKOFF"], help="BACKOFF word (the reset word)")
    parser.add_argument("--margin", type=int, default=4, help="samples to spare on both sides of the CP")
    parser.add_argument("--fit", action="store_true", help="choose the BACKOFF word from the sweep")
    parser.add_argument("--out", default=None, help="JSON file with every t")
    parser.add_argument("--load", default=None, help="take t from a JSON file of --out instead of sweeping")
    parser.add_argument("--pairs", default="1", help="preamble pairs K to sweep, each at spacing S = 2")
    parser.add_argument("--steps", default="", help="levels in dB of a louder burst one CP before the swept one")
    parser.add_argument("--binding", default="", help="late, ontime or both: where windows bind noiseless bursts")
    parser.add_argument("--position-step", type=int, default=3, help="window positions between swept bursts")
    args = parser.parse_args(argv)
    sizes = [int(value) for value in args.sizes.split(",")]
    if args.binding:
        kinds = [kind for kind in args.binding.split(",") if kind]
        if any(kind not in ("late", "ontime") for kind in kinds):
            parser.error("--binding takes late and ontime")
        pairs = [int(value) for value in args.pairs.split(",")] if args.pairs != "1" else [1, 2, 3, 4, 5]
        print_binding(binding_sweep(kinds, sizes, pairs, args.position_step, args.jobs))
        return 0
    settings = [tuple(int(value, 0) for value in args.before.split(",")),
                tuple(int(value, 0) for value in args.after.split(","))]
    pairs = [int(value) for value in args.pairs.split(",")]
    steps = [float(value) for value in args.steps.split(",") if value]
    if args.load:
        with open(args.load) as handle:
            loaded = json.load(handle)
        rows = {tuple(int(value) for value in key.split(",")): np.array(series)
                for key, series in loaded.items() if key != "steps"}
        step_rows = {(int(key.split(",")[0]), int(key.split(",")[1]), float(key.split(",")[2])): np.array(series)
                     for key, series in loaded.get("steps", {}).items()}
    else:
        rows, step_rows = sweep(sizes, args.tables, args.jobs, settings, pairs=pairs, steps=steps)
    word = fit(rows, 1, args.margin) if args.fit else int(args.backoff, 0)
    bounds = lower_bounds(rows, 1, word, args.margin)

    count = len(next(iter(rows.values())))
    print("%d table sets per size, edges before %s and after %s, BACKOFF 0x%08X, margin max(%d, N/256)"
          % (count, args.before, args.after, word & 0xFFFFFFFF, args.margin))
    bound_column = len(settings) + 1
    bound_known = all(series.shape[1] > bound_column for series in rows.values())
    print("%6s %5s  %-13s %6s  %-13s %6s  %5s  %9s  %s" % ("N", "CP", "t before", "spread", "t after", "spread",
                                                         "z", "margins", "bound at reset" if bound_known else ""))
    for (nlog2, cp), series in sorted(rows.items()):
        z = dcor.backoff_samples(word, nlog2, cp)
        early, late = margins(series[:, 1].min(), series[:, 1].max(), cp, z)
        bound = "%d/%d" % (series[:, bound_column].sum(), len(series)) if bound_known else ""
        print("%6d %5d  %-13s %6d  %-13s %6d  %5d  %4d %4d  %s" % (
            1 << nlog2, cp, "%d..%d" % (series[:, 0].min(), series[:, 0].max()), np.ptp(series[:, 0]),
            "%d..%d" % (series[:, 1].min(), series[:, 1].max()), np.ptp(series[:, 1]), z, early, late, bound))
    print("L(N): " + ", ".join("N=%d: %s" % (1 << nlog2, bound) for nlog2, bound in sorted(bounds.items())))
    if all(series.shape[1] > len(settings) for series in rows.values()):
        spread = np.concatenate([series[:, len(settings)] for series in rows.values()])
        print("Curve maximum less the window position d: %d to %d" % (spread.min(), spread.max()))
    if step_rows:
        print("After a louder burst (edges after, BACKOFF 0x%08X): t - z per N, CP and step" % (word & 0xFFFFFFFF))
        print("%6s %5s %6s  %-13s %8s" % ("N", "CP", "dB", "t - z", "outside"))
        for (nlog2, cp, step), series in sorted(step_rows.items()):
            shifted = series[:, 1] - dcor.backoff_samples(word, nlog2, cp)
            outside = int(np.sum((shifted < 1) | (shifted > cp)))
            print("%6d %5d %6g  %-13s %4d/%d" % (1 << nlog2, cp, step, "%d..%d" % (shifted.min(), shifted.max()),
                                                 outside, len(shifted)))
    if args.out:
        saved = {"%d,%d" % key: value.tolist() for key, value in rows.items()}
        if step_rows:
            saved["steps"] = {"%d,%d,%g" % key: value.tolist() for key, value in step_rows.items()}
        with open(args.out, "w") as handle:
            json.dump(saved, handle)
    return 0


if __name__ == "__main__":
    sys.exit(main())
