#!/usr/bin/env python3
"""Vectors for the double correlator testbench: stimulus, context records and expected values.

Expected values come from the project reference model (mchmodel.fixed) and are checked
against the plain transcription in acq_ref.py, so the two must agree bit for bit.

Usage: gen_dcor.py CASE OUTDIR [SEED]
"""
import inspect
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import acq_ref  # noqa: E402
from mchmodel import burst as burstgen  # noqa: E402
from mchmodel import tables  # noqa: E402
from mchmodel.fixed import cdet as model_cdet  # noqa: E402
from mchmodel.fixed import dcor as model_dcor  # noqa: E402
from mchmodel.fixed import frac as model_frac  # noqa: E402

# record layout (mch_desc.vh, mch_regs.vh, mch_ctx.vh)
DESC_NLOG2, DESC_CHAINS, DESC_PAIRS, DESC_CP, DESC_WIN = 16, 20, 28, 32, 44
DESC_SPACING, DESC_START, DESC_DOPPLER, DESC_RAMP = 56, 64, 192, 224
SHD_LSB = 256
SHD_EDGE_X, SHD_EDGE_Y, SHD_BACKOFF, SHD_SPAN, SHD_THRESH, SHD_WEIGHTS = 0, 1, 2, 3, 4, 5
SHD_DET_FLOOR = 15
RESET_DET_FLOOR = 0x400
THRESH_MAX = (1 << 18) - 1
# cycles from the sample at a window's range end to its pass end: 23 in the detector, 15 here
PASS_END_AFTER_SAMPLE = 38
DIVIDE_CYCLES = 33
# cycles from the sample at a window's range end to its first lag-read cycle, less one per left-scan read
LAG_READ_AFTER_SAMPLE = 52
REC_W = 256 + 512 + 64 + 16 + 16 + 16 + 1
CONTEXTS = 56
AMPLITUDE = 350.0
RESET_EDGE_X = 0xD000
RESET_EDGE_Y = 0xF333
RESET_BACKOFF = 0x18A0FB80
WARMUP_EXTRA = 0
# the controller's earliest opening is T + N + CP + 64, and the lead from there is saturated to 12 bits
LEAD_WARMUP = 64
LEAD_MAX = (1 << 12) - 1
OFFSET_MOD = 1024


class Window:
    def __init__(self, ctx, nlog2, cp, win, start, arm, pairs=1, spacing=2, mask=1, dopp=0,
                 ramp=0, edge_x=0x4000, edge_y=0x2666, backoff=RESET_BACKOFF, span=0, thresh=0x2000,
                 weights=0x00404080, late=None, open_time=None, truth=None, abort=None,
                 reset=False, floor=0, replaced=False):
        self.__dict__.update(locals())
        del self.__dict__["self"]


def place_burst(signal, rng, table, nlog2, cp, start_index, pairs=1, spacing=2, ndata=2,
                offset=0.0, dopp=0, chains=1, amplitude=AMPLITUDE, time0=0):
    """Add one burst to signal (chains, T) complex, starting at sample index start_index."""
    n = 1 << nlog2
    numerology = burstgen.Numerology(nlog2=nlog2, cp=cp, used=int(n * 0.78) & ~1, pairs=pairs,
                                     space=spacing, ndata=ndata)
    burst = burstgen.generate(numerology, table, rng)
    wave = burst.waveform() * amplitude
    times = time0 + start_index + np.arange(len(wave))
    cycles = offset / n + dopp / 2.0 ** 32
    wave = wave * np.exp(2j * np.pi * cycles * times)
    stop = min(signal.shape[1], start_index + len(wave))
    for chain in range(chains):
        phase = np.exp(1j * rng.uniform(0, 2 * np.pi))
        signal[chain, start_index:stop] += wave[:stop - start_index] * phase
    return len(wave)


def record(window, time_window_start):
    desc = 0
    desc |= window.nlog2 << DESC_NLOG2
    desc |= window.mask << DESC_CHAINS
    desc |= window.pairs << DESC_PAIRS
    desc |= window.cp << DESC_CP
    desc |= window.win << DESC_WIN
    desc |= window.spacing << DESC_SPACING
    desc |= (time_window_start & ((1 << 64) - 1)) << DESC_START
    desc |= (window.dopp & 0xFFFFFFFF) << DESC_DOPPLER
    desc |= (window.ramp & 0xFFFFFFFF) << DESC_RAMP
    shadow = 0
    shadow |= window.edge_x << (32 * SHD_EDGE_X)
    shadow |= window.edge_y << (32 * SHD_EDGE_Y)
    shadow |= (window.backoff & 0xFFFFFFFF) << (32 * SHD_BACKOFF)
    shadow |= window.span << (32 * SHD_SPAN)
    shadow |= window.thresh << (32 * SHD_THRESH)
    shadow |= window.weights << (32 * SHD_WEIGHTS)
    shadow |= (window.floor & 0xFFFFFFFF) << (32 * SHD_DET_FLOOR)
    return desc | (shadow << SHD_LSB)


def quantize(signal, rng, noise_rms):
    if noise_rms > 0:
        signal = signal + (rng.normal(size=signal.shape) + 1j * rng.normal(size=signal.shape)) \
            * noise_rms / np.sqrt(2)
    re = np.clip(np.round(signal.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(signal.imag), -2048, 2047).astype(np.int64)
    return np.stack([re, im], axis=-1)


def build(case, seed):
    rng = np.random.default_rng(seed)
    table = tables.random_tables(seed)
    time0 = (1 << 32) - 2500
    noise = 0.0
    steps = []
    gaps = 0
    windows = []
    if case == "noiseless_n256":
        length = 3000
        signal = np.zeros((4, length), complex)
        s0 = 700
        place_burst(signal, rng, table, 8, 32, s0, offset=0.37, time0=time0)
        dp = time0 + s0 + 32 + 255
        windows.append(Window(0, 8, 32, 256, dp - 100, 10, backoff=calibrated_backoff(8, 32, seed),
                              truth=(time0 + s0, time0 + s0 + 32)))
    elif case == "noisy_n1024":
        length = 9000
        signal = np.zeros((4, length), complex)
        s0 = 3000
        place_burst(signal, rng, table, 10, 128, s0, offset=-1.3, chains=4, time0=time0)
        noise = AMPLITUDE
        dp = time0 + s0 + 128 + 1023
        windows.append(Window(5, 10, 128, 512, dp - 300, 20, mask=0xF, backoff=backoff_word(100, 10, 128),
                              thresh=0x0800))
    elif case == "timeout":
        length = 4000
        signal = np.zeros((4, length), complex)
        noise = AMPLITUDE
        windows.append(Window(2, 8, 32, 256, time0 + 1200, 10, mask=0x3))
    elif case == "span_n1024":
        length = 7000
        signal = np.zeros((4, length), complex)
        s0 = 2500
        place_burst(signal, rng, table, 10, 64, s0, offset=0.8, time0=time0)
        dp = time0 + s0 + 64 + 1023
        windows.append(Window(1, 10, 64, 128, dp - 64, 30, backoff=calibrated_backoff(10, 64, seed),
                              truth=(time0 + s0, time0 + s0 + 64)))
    elif case == "span_bound":
        # a short span register bounds both edge searches, which end at their span limits without an
        # edge inside the range, so the window is found with the midpoint on its peak
        length = 7000
        signal = np.zeros((4, length), complex)
        s0 = 2500
        place_burst(signal, rng, table, 10, 64, s0, offset=-0.25, chains=3, time0=time0)
        noise = AMPLITUDE / 2
        dp = time0 + s0 + 64 + 1023
        windows.append(Window(1, 10, 64, 300, dp - 150, 30, mask=0x7, span=100, backoff=backoff_word(32, 10, 64),
                              edge_x=0x0800, edge_y=0x0800))
    elif case == "k2_accum":
        length = 6000
        signal = np.zeros((4, length), complex)
        s0 = 1500
        place_burst(signal, rng, table, 8, 32, s0, pairs=2, spacing=3, ndata=1, offset=1.7,
                    chains=2, dopp=1 << 22, time0=time0)
        noise = AMPLITUDE / np.sqrt(2)
        dp = time0 + s0 + 32 + 255
        windows.append(Window(3, 8, 32, 128, dp - 40, 15, pairs=2, spacing=3, mask=0x3,
                              dopp=1 << 22, backoff=calibrated_backoff(8, 32, seed), thresh=0x1000,
                              truth=(time0 + s0 + 3 * 288, time0 + s0 + 3 * 288 + 32)))
    elif case == "late_k2":
        # the first sample after the arming lands inside pass 0's window (stale RAM masked), after the
        # burst's own position, so the peak's pass-0 term reads zero and the window is refused
        length = 6000
        signal = np.zeros((4, length), complex)
        s0 = 600
        place_burst(signal, rng, table, 8, 32, s0, pairs=2, spacing=4, ndata=1, offset=-0.6,
                    time0=time0)
        dp = time0 + s0 + 32 + 255
        windows.append(Window(4, 8, 32, 256, dp - 128, 880, pairs=2, spacing=4,
                              backoff=calibrated_backoff(8, 32, seed),
                              late=1, open_time=dp - 128))
    elif case == "shiftword_cp16":
        length = 3000
        signal = np.zeros((4, length), complex)
        s0 = 900
        place_burst(signal, rng, table, 8, 16, s0, offset=0.1, time0=time0)
        dp = time0 + s0 + 16 + 255
        # with CP = N/16 the default fractions leave too little margin, so use 0.7 on both sides
        windows.append(Window(6, 8, 16, 64, dp - 30, 40, edge_x=0xB333, edge_y=0xB333,
                              backoff=calibrated_backoff(8, 16, seed, 0xB333, 0xB333),
                              truth=(time0 + s0, time0 + s0 + 16)))
    elif case == "shiftword_cp1024":
        length = 14000
        signal = np.zeros((4, length), complex)
        s0 = 2000
        place_burst(signal, rng, table, 12, 1024, s0, ndata=1, offset=-1.9, time0=time0)
        dp = time0 + s0 + 1024 + 4095
        windows.append(Window(7, 12, 1024, 64, dp - 32, 50, backoff=calibrated_backoff(12, 1024, seed),
                              truth=(time0 + s0, time0 + s0 + 1024)))
    elif case == "energy_n4096":
        # four strong chains push the energy past 2^32, into the top bits of the leading-one index
        length = 13000
        signal = np.zeros((4, length), complex)
        s0 = 2500
        place_burst(signal, rng, table, 12, 512, s0, ndata=1, offset=1.2, chains=4,
                    amplitude=820.0, time0=time0)
        noise = AMPLITUDE / 2
        dp = time0 + s0 + 512 + 4095
        windows.append(Window(3, 12, 512, 256, dp - 128, 40, mask=0xF,
                              backoff=calibrated_backoff(12, 512, seed),
                              truth=(time0 + s0, time0 + s0 + 512)))
    elif case == "s5_late_arm":
        # a large-FFT window armed right after a short small-FFT burst
        length = 9000
        signal = np.zeros((4, length), complex)
        place_burst(signal, rng, table, 8, 32, 0 + 200, ndata=2, offset=0.2, time0=time0)
        place_burst(signal, rng, table, 12, 256, 1184 + 200, ndata=1, offset=0.5, time0=time0)
        dp_a = time0 + 200 + 32 + 255
        dp_b = time0 + 1384 + 256 + 4095
        windows.append(Window(0, 8, 32, 256, dp_a - 128, 2, backoff=calibrated_backoff(8, 32, seed),
                              truth=(time0 + 200, time0 + 232)))
        windows.append(Window(1, 12, 256, 256, dp_b - 128, 720 + 200,
                              backoff=calibrated_backoff(12, 256, seed),
                              truth=(time0 + 1384, time0 + 1384 + 256)))
    elif case in ("s6_silence", "s6_preceded"):
        # one back-off for a burst after silence and after an equal burst one CP earlier
        length = 8000
        signal = np.zeros((4, length), complex)
        s0 = 3000
        if case == "s6_preceded":
            n_prev = place_burst(signal, rng, table, 10, 32, 0, ndata=0, offset=0.0,
                                 time0=time0)
            s0 = n_prev + 32
        place_burst(signal, rng, table, 10, 32, s0, ndata=2, offset=0.3, time0=time0)
        dp = time0 + s0 + 32 + 1023
        windows.append(Window(2, 10, 32, 128, dp - 64, 10,
                              backoff=S6_BACKOFF, truth=(time0 + s0, time0 + s0 + 32)))
    elif case == "abort_rearm":
        length = 6000
        signal = np.zeros((4, length), complex)
        place_burst(signal, rng, table, 9, 64, 300, offset=0.9, chains=4, time0=time0)
        place_burst(signal, rng, table, 8, 32, 3000, offset=-0.4, chains=4, time0=time0)
        windows.append(Window(3, 9, 64, 256, time0 + 300 + 64 + 511 - 100, 5, mask=0xF,
                              abort=900))
        dp = time0 + 3000 + 32 + 255
        windows.append(Window(4, 8, 32, 256, dp - 100, 1000, mask=0x5,
                              backoff=calibrated_backoff(8, 32, seed),
                              truth=(time0 + 3000, time0 + 3032)))
    elif case == "reset_rearm":
        # a reset in mid-window, then an arming in the first cycle after the reset
        length = 6000
        signal = np.zeros((4, length), complex)
        place_burst(signal, rng, table, 10, 64, 200, offset=0.4, chains=2, time0=time0)
        place_burst(signal, rng, table, 9, 32, 3000, offset=-1.1, chains=2, time0=time0)
        noise = AMPLITUDE / 4
        windows.append(Window(2, 10, 64, 256, time0 + 200 + 64 + 1023 - 100, 5, mask=0x3,
                              abort=1400, reset=True))
        dp = time0 + 3000 + 32 + 511
        windows.append(Window(6, 9, 32, 256, dp - 100, 1400, mask=0x3,
                              backoff=calibrated_backoff(9, 32, seed),
                              truth=(time0 + 3000, time0 + 3032)))
    elif case in ("target_0db", "target_m3db"):
        # short versions of the timing targets: N = 1,024, CP = 128, offsets anywhere in range
        if case == "target_0db":
            bursts, slot, chains, pairs, snr_db = 6, 4000, 4, 1, 0.0
        else:
            bursts, slot, chains, pairs, snr_db = 2, 13500, 1, 5, -3.0
        length = bursts * slot
        signal = np.zeros((4, length), complex)
        for index in range(bursts):
            s0 = index * slot + 1200
            place_burst(signal, rng, table, 10, 128, s0, pairs=pairs, spacing=2, ndata=1,
                        offset=rng.uniform(-34, 34), chains=chains, time0=time0)
            dp = time0 + s0 + 128 + 1023
            last = s0 + (pairs - 1) * 2 * 1152
            windows.append(Window(index, 10, 128, 256, dp - 128 + int(rng.integers(-60, 60)),
                                  index * slot + 10, pairs=pairs, spacing=2,
                                  mask=(1 << chains) - 1, backoff=backoff_word(99, 10, 128), thresh=0x0400,
                                  truth=(time0 + last, time0 + last + 128)))
        noise = AMPLITUDE / np.sqrt(10 ** (snr_db / 10))
    elif case == "backoff_words":
        # the reset edges and back-off at N = 1,024, CP = 128 and at N = 256, CP = 32, and a word
        # with a negative size coefficient at N = 256, CP = 32
        length = 12000
        signal = np.zeros((4, length), complex)
        s0 = 2000
        place_burst(signal, rng, table, 10, 128, s0, offset=0.6, chains=2, time0=time0)
        dp = time0 + s0 + 128 + 1023
        windows.append(Window(2, 10, 128, 256, dp - 128, 10, mask=0x3, edge_x=RESET_EDGE_X,
                              edge_y=RESET_EDGE_Y, truth=(time0 + s0, time0 + s0 + 128)))
        # the first burst ends at 6,608, so the second starts one of its CPs later
        s1 = 6736
        place_burst(signal, rng, table, 8, 32, s1, offset=-1.4, chains=2, time0=time0)
        dp = time0 + s1 + 32 + 255
        windows.append(Window(3, 8, 32, 256, dp - 100, 5000, mask=0x3, edge_x=RESET_EDGE_X,
                              edge_y=RESET_EDGE_Y, truth=(time0 + s1, time0 + s1 + 32)))
        s2 = 9000
        place_burst(signal, rng, table, 8, 32, s2, offset=1.9, chains=2, time0=time0)
        dp = time0 + s2 + 32 + 255
        windows.append(Window(4, 8, 32, 256, dp - 100, 8000, mask=0x3,
                              backoff=(0x7FF0 << 16) | (-0x1000 & 0xFFFF)))
    elif case == "odd_window":
        # W = 64, then W = 1 with the burst at the window start and W = 5 decided on its last
        # position, so both odd windows read the lags of an even last entry. The W = 5 window's
        # back-off is set to put its lag index exactly on j = W - 1.
        length = 5000
        signal = np.zeros((4, length), complex)
        s0, s1, s2 = 300, 2000, 3600
        backoff = calibrated_backoff(8, 32, seed)
        place_burst(signal, rng, table, 8, 32, s0, offset=14.78, time0=time0)
        place_burst(signal, rng, table, 8, 32, s1, offset=-14.28, time0=time0)
        place_burst(signal, rng, table, 8, 32, s2, offset=5.4, time0=time0)
        dp = [time0 + s + 32 + 255 for s in (s0, s1, s2)]
        windows.append(Window(0, 8, 32, 64, dp[0] - 32, 10, backoff=backoff,
                              truth=(time0 + s0, time0 + s0 + 32)))
        windows.append(Window(1, 8, 32, 1, dp[1], 1200, backoff=backoff))
        windows.append(Window(2, 8, 32, 5, dp[2] - 16, 2800, backoff=backoff_word(0, 8, 32)))
        shape = evaluate(time0, quantize(signal, rng, 0.0), windows[2], length, check=False)["decision"]
        if shape.get("lag_index") is None:
            raise SystemExit("odd_window: the W = 5 window must see its burst above the threshold")
        windows[2].backoff = backoff_word(shape["lag_index"] - 4, 8, 32)
    elif case == "late_extent":
        # Two windows of W = 1,024 that open 600 positions after their start. The first burst lies
        # wholly past start + 1,023 and times out, the second lies inside and is found.
        length = 4700
        signal = np.zeros((4, length), complex)
        start0, start1 = 500, 2900
        place_burst(signal, rng, table, 8, 32, start0 + 1424 - 287, offset=1.2, time0=time0)
        place_burst(signal, rng, table, 8, 32, start1 + 850 - 287, offset=-0.7, time0=time0)
        backoff = calibrated_backoff(8, 32, seed)
        windows.append(Window(3, 8, 32, 1024, time0 + start0, start0 + 600 - 288, backoff=backoff))
        windows.append(Window(4, 8, 32, 1024, time0 + start1, start1 + 600 - 288, backoff=backoff,
                              truth=(time0 + start1 + 850 - 287, time0 + start1 + 850 - 255)))
    elif case == "abort_lag":
        # Aborts from three cycles before to three after the first cycle of the lag-read state,
        # then armings that replace a window one cycle before, in and one after that cycle.
        slot, count = 1500, 11
        length = slot * count
        signal = np.zeros((4, length), complex)
        backoff = calibrated_backoff(8, 32, seed)
        for index in range(count):
            s0 = index * slot + 700
            place_burst(signal, rng, table, 8, 32, s0, ndata=1, offset=rng.uniform(-3, 3), time0=time0)
            dp = time0 + s0 + 32 + 255
            windows.append(Window(index, 8, 32, 16, dp - 8, index * slot + 10, backoff=backoff))
        shapes = expected(time0, quantize(signal, np.random.default_rng(seed), 0.0), windows)
        for index, shape in enumerate(shapes):
            decision = shape["decision"]
            if not decision["found"]:
                raise SystemExit(f"abort_lag: window {index} must find its burst")
            end = decision["base"] + decision["length"] - 1 - time0
            reads = (decision["peak_index"] - 1) // 2 - decision["left"] // 2 + 1
            lag_read = end + LAG_READ_AFTER_SAMPLE + reads
            if index < 7:
                windows[index].abort = lag_read + index - 3
            elif index < count - 1:
                windows[index].replaced = True
                windows[index + 1].arm = lag_read + index - 8
    elif case == "gaps_n512":
        length = 5000
        signal = np.zeros((4, length), complex)
        s0 = 1500
        place_burst(signal, rng, table, 9, 64, s0, offset=1.95, chains=4, time0=time0)
        noise = AMPLITUDE / 4
        dp = time0 + s0 + 64 + 511
        windows.append(Window(5, 9, 64, 200, dp - 77, 100, mask=0xB,
                              backoff=calibrated_backoff(9, 64, seed),
                              truth=(time0 + s0, time0 + s0 + 64)))
        gaps = 1
    elif case == "floor_dc":
        # a noiseless burst leaves a constant DC residual behind it: at the reset floor the empty
        # window after it times out, with the floor off the residual is found, and a later burst
        # at the reset floor is found inside its CP
        length = 7000
        signal = np.zeros((4, length), complex)
        s0 = 600
        end = s0 + place_burst(signal, rng, table, 8, 32, s0, ndata=2, offset=0.3, time0=time0)
        signal[0, end:] += 9 - 6j
        windows.append(Window(1, 8, 32, 256, time0 + end + 900, end + 400, floor=RESET_DET_FLOOR))
        windows.append(Window(2, 8, 32, 256, time0 + end + 2200, end + 1700, floor=0))
        s1 = end + 3600
        place_burst(signal, rng, table, 8, 32, s1, offset=-0.7, time0=time0)
        dp = time0 + s1 + 32 + 255
        windows.append(Window(3, 8, 32, 256, dp - 100, s1 - 700, backoff=calibrated_backoff(8, 32, seed),
                              floor=RESET_DET_FLOOR, truth=(time0 + s1, time0 + s1 + 32)))
    elif case == "floor_edge":
        # constant inputs on chains 0, 1 and 3 at the edge of the reset floor over three chains: a
        # sum of 3,072 LSB^2 equals f C and is not below it, 3,071 is; chain 2 is masked and strong
        length = 4000
        signal = np.zeros((4, length), complex)
        signal[0, :1500] = 32
        signal[1, :1500] = 32
        signal[3, :1500] = 32
        signal[0, 1500:] = 32 + 1j
        signal[1, 1500:] = 30 + 11j
        signal[3, 1500:] = 32 + 1j
        signal[2, :] = 500
        windows.append(Window(1, 8, 32, 256, time0 + 600, 100, mask=0xB, floor=RESET_DET_FLOOR))
        windows.append(Window(2, 8, 32, 256, time0 + 2600, 2000, mask=0xB, floor=RESET_DET_FLOOR))
    elif case in ("rearm_open", "rearm_pass_end", "rearm_abort"):
        # A window with a detection is closed after its pass end while its divide runs, by a
        # replacing arming or by an abort and an arming 10 cycles later. The next window finds no
        # burst above its threshold, so its decision would follow its pass end at once if the old
        # divide could mark it ready.
        length = 5000
        signal = np.zeros((4, length), complex)
        s0 = 700
        place_burst(signal, rng, table, 8, 32, s0, offset=0.6, time0=time0)
        dp = time0 + s0 + 32 + 255
        first = Window(3, 8, 32, 256, dp - 100, 10, replaced=(case != "rearm_abort"))
        shape = expected(time0, quantize(signal, np.random.default_rng(seed), 0.0), [first])[0]
        if not shape["decision"]["found"]:
            raise SystemExit("the first window must find its burst")
        end = shape["decision"]["base"] + shape["decision"]["length"] - 1 - time0
        pass_end = end + PASS_END_AFTER_SAMPLE
        if case == "rearm_open":
            arm = pass_end + 20
        elif case == "rearm_pass_end":
            arm = pass_end
        else:
            # the abort takes one cycle and one idle cycle, so the arming is 10 cycles after it
            first.abort = pass_end + 5
            arm = first.abort + 8
        if case != "rearm_pass_end" and arm > pass_end + DIVIDE_CYCLES:
            raise SystemExit("the arming must come while the old divide runs")
        windows.append(first)
        s1 = arm + 900
        place_burst(signal, rng, table, 8, 32, s1, offset=-0.9, time0=time0)
        dp = time0 + s1 + 32 + 255
        windows.append(Window(4, 8, 32, 256, dp - 100, arm, thresh=THRESH_MAX))
    elif case == "comp_steps":
        # loop steps in both preambles: three of 2 dB on chain 0 as in the AGC case that moved the
        # timing, a wrap of the offset below zero on chain 1, a step past the 96-code limit on chain 2,
        # one before the second arming on chain 3 and one on chain 1 between that arming and the
        # relatch sample, which both end up in the second window's reference
        length = 6000
        signal = np.zeros((4, length), complex)
        s0, s1 = 300, 3000
        place_burst(signal, rng, table, 8, 32, s0, offset=0.7, chains=4, time0=time0)
        place_burst(signal, rng, table, 8, 32, s1, offset=-1.3, chains=4, time0=time0)
        noise = AMPLITUDE / 8
        backoff = calibrated_backoff(8, 32, seed)
        windows.append(Window(1, 8, 32, 256, time0 + s0 + 32 + 255 - 100, 5, mask=0xF, backoff=backoff,
                              truth=(time0 + s0, time0 + s0 + 32)))
        windows.append(Window(2, 8, 32, 256, time0 + s1 + 32 + 255 - 100, 1400, mask=0xF, backoff=backoff,
                              truth=(time0 + s1, time0 + s1 + 32)))
        steps = [(0, s0 + 28, -4), (0, s0 + 92, -4), (0, s0 + 156, -4), (1, 0, 5), (1, s0 + 60, -8),
                 (1, s0 + 200, 3), (3, 1200, 6), (1, 2000, 10), (0, s1 + 10, 4), (2, s1 + 120, -100),
                 (3, s1 + 250, -2)]
    elif case in BINDING_CASES:
        signal, windows = binding(case, seed, table, time0)
        length = signal.shape[1]
    else:
        raise SystemExit(f"unknown case {case}")
    samples = quantize(signal, rng, noise)
    offset = np.zeros((4, length), dtype=np.int64)
    if case == "gaps_n512":
        # three loop steps of 2 dB on chain 1 inside the short preamble
        for at in (s0 + 100, s0 + 228, s0 + 356):
            step_gain(samples, offset, 1, at, -4)
    elif case == "comp_steps":
        for chain, at, codes in steps:
            step_gain(samples, offset, chain, at, codes)
    return time0, samples, windows, gaps, offset


def step_gain(samples, offset, chain, at, codes):
    """A loop step of codes (0.5 dB each) on one chain from sample at: the samples take the new gain
    and the chain's loop offset moves by the same codes, modulo 1,024."""
    factor = 10 ** (codes / 40)
    samples[chain, at:] = np.clip(np.round(samples[chain, at:] * factor), -2048, 2047).astype(np.int64)
    offset[chain, at:] = (offset[chain, at:] + codes) % OFFSET_MOD


class Scene:
    """One burst and the window armed for it, laid out from index origin.

    noise: None, or the rms of white noise over the burst's pair 0 only (its first spacing of samples).
    """

    def __init__(self, key, window, burst_at, pairs=1, spacing=2, offset=0.0, want=None, noise=None):
        self.key, self.window, self.burst_at = key, window, burst_at
        self.pairs, self.spacing, self.offset = pairs, spacing, offset
        self.want = want or {}
        self.noise = noise


def render(scenes, length, table, time0):
    signal = np.zeros((4, length), complex)
    for scene in scenes:
        window = scene.window
        place_burst(signal, np.random.default_rng(scene.key), table, window.nlog2, window.cp, scene.burst_at,
                    pairs=scene.pairs, spacing=scene.spacing, ndata=1, offset=scene.offset, time0=time0)
        if scene.noise:
            # the same noise shape at every rms, so a search over the rms is deterministic
            count = scene.spacing * ((1 << window.nlog2) + window.cp)
            shape = np.random.default_rng(scene.key + 7).normal(size=(2, count))
            stop = min(length, scene.burst_at + count)
            signal[0, scene.burst_at:stop] += ((shape[0] + 1j * shape[1]) * scene.noise / np.sqrt(2))[
                :stop - scene.burst_at]
    return signal


def range_end(window, time0):
    """Index of the last position of the window's last pass."""
    n = 1 << window.nlog2
    span = window.span if 0 < window.span <= n // 2 + window.cp else n // 2 + window.cp
    arm_time = time0 + window.arm
    opening = window.open_time if window.open_time is not None else max(window.start, arm_time + n + window.cp)
    searched = window.start + window.win - opening if opening > window.start else window.win
    delta = window.spacing * (n + window.cp)
    pairs = min(max(window.pairs, 1), 5)
    return opening - span + (pairs - 1) * delta + searched + 2 * span + (searched & 1) - 1 - time0


def scene_stop(scene, table, time0):
    """First index after the scene: its burst and its window's range, then room for the decision."""
    window = scene.window
    n = 1 << window.nlog2
    burst = place_burst(np.zeros((1, 0), complex), np.random.default_rng(scene.key), table, window.nlog2,
                        window.cp, 0, pairs=scene.pairs, spacing=scene.spacing, ndata=1)
    return max(range_end(window, time0), scene.burst_at + burst) + n // 2 + window.cp + 200


def scene_result(scene, table, time0):
    stop = scene_stop(scene, table, time0)
    samples = quantize(render([scene], stop, table, time0), None, 0.0)
    return evaluate(time0, samples, scene.window, stop, check=False)


def place_for_lag(scene, table, time0, target):
    """Move the scene's burst until the window decides on lag index target."""
    tried = {}
    at = scene.burst_at
    for _ in range(16):
        scene.burst_at = at
        decision = scene_result(scene, table, time0)["decision"]
        lag = decision.get("lag_index")
        if lag is None:
            raise SystemExit(f"burst at {at}: the window sees no peak above its threshold")
        tried[at] = lag
        if lag == target:
            scene.want["lag"] = target
            return scene
        step = target - lag
        at += step
        while at in tried:
            at += 1 if step > 0 else -1
    raise SystemExit(f"no burst position gives lag index {target}: tried {tried}")


def place_for_peak(scene, table, time0, target):
    """Move the scene's burst until the window's peak lies at curve index target. The maximum of a flat top
    can skip an index, so other carrier offsets are tried too."""
    tried = {}
    start, offset = scene.burst_at, scene.offset
    for attempt in range(8):
        scene.offset = offset + 0.13 * attempt
        at = start
        tried = {}
        for _ in range(12):
            scene.burst_at = at
            ip = scene_result(scene, table, time0)["decision"]["peak_index"]
            if ip is None:
                raise SystemExit(f"burst at {at}: the window sees no peak")
            tried[at] = ip
            if ip == target:
                scene.want["ip"] = target
                return scene
            step = target - ip
            at += step
            while at in tried:
                at += 1 if step > 0 else -1
    raise SystemExit(f"no burst position gives peak index {target}: tried {tried}")


def place_for_spread(scene, table, time0, spread):
    """Raise the noise over pair 0 until the own terms at the peak lie exactly spread bits apart, with both
    edge searches usable and j inside the binding region."""
    for step in range(120):
        scene.noise = 40.0 * 1.05 ** step
        decision = scene_result(scene, table, time0)["decision"]
        if decision.get("first_term") is None or not (decision["edges"] and decision["in_region"]):
            continue
        if abs(decision["first_term"] - decision["last_term"]) == spread:
            scene.want["spread"] = spread
            return scene
    raise SystemExit(f"no noise level gives own terms {spread} bits apart")


def place_for_edge(scene, table, time0, near):
    """Move the scene's burst later until the left scan finds its edge at index near or below."""
    for _ in range(48):
        decision = scene_result(scene, table, time0)["decision"]
        if decision.get("left_found"):
            if decision["left"] > near:
                raise SystemExit(f"burst at {scene.burst_at}: left edge at index {decision['left']}, past {near}")
            return scene
        scene.burst_at += 1
    raise SystemExit("no burst position gives a left edge near index 0")


def fallback_decision(result, time0):
    """Timing the window would give if the span limit and index 0 stood in for missing edges, with
    g = min(CP, span), or None where that rule refuses it too."""
    decision, cfg = result["decision"], result["cfg"]
    curve, span, length = decision["curve"], decision["span"], decision["length"]
    win = acq_ref.searched_length(cfg)
    last_base = decision["base"] + (min(max(cfg["pairs"], 1), 5) - 1) * decision["delta"]
    start = time0 + result["window"].arm
    stop = start + len(result["metric"])
    delivered = [start <= last_base + i < stop for i in range(length)]
    allowance = min(cfg["cp"], span)
    region = [i for i in range(span - allowance, span + win + allowance) if delivered[i]]
    if not region:
        return None
    ip = max(region, key=lambda i: (curve[i], -i))
    peak = curve[ip]
    if peak < cfg["thresh"] * min(max(cfg["pairs"], 1), 5) * (cfg["cp"] // 2):
        return None
    right = ip + span
    for i in range(ip + 1, min(ip + span, length - 1) + 1):
        if not delivered[i]:
            break
        if curve[i] < acq_ref.frac_of(cfg["edge_y"], peak):
            right = i
            break
    left = max(ip - span, 0)
    for i in range(ip - 1, left - 1, -1):
        if curve[i] < acq_ref.frac_of(cfg["edge_x"], peak):
            left = i
            break
    decided = ((left + right) >> 1) - acq_ref.backoff_samples(cfg["backoff"], cfg["n"], cfg["cp"])
    lag = decided - span
    if not -(min(cfg["cp"] // 2, cfg["lead"] + acq_ref.REACH_EARLY) + cfg["cp"] // 2) <= lag <= win - 1:
        return None
    return last_base + decided - (cfg["n"] - 1)


def binding(case, seed, table, time0):
    """Scenes of the binding region, each window with the properties it is written for."""
    scenes = []
    cursor = 0

    def add(scene, target=None):
        nonlocal cursor
        # room before the scene for a burst that place_for_lag moves earlier
        shift = cursor - min(scene.window.arm, scene.burst_at) + (100 if target is None else 600)
        scene.window.arm += shift
        scene.burst_at += shift
        scene.window.start += shift
        if scene.window.open_time is not None:
            scene.window.open_time += shift
        scene.key = seed * 100 + len(scenes)
        scenes.append(scene)
        if target is not None:
            place_for_lag(scene, table, time0, target)
        cursor = scene_stop(scene, table, time0)
        return scene

    def on_time(ctx, nlog2, cp, win, lead, **kw):
        # armed at index 1,000 with the given lead
        n = 1 << nlog2
        start = time0 + 1000 + n + cp + LEAD_WARMUP + lead
        return Window(ctx, nlog2, cp, win, start, 1000, edge_x=kw.pop("edge_x", RESET_EDGE_X),
                      edge_y=kw.pop("edge_y", RESET_EDGE_Y), backoff=kw.pop("backoff", RESET_BACKOFF), **kw)

    def burst_index(window, position):
        # burst start for a pair-0 window position d = start + position
        n = 1 << window.nlog2
        return window.start - time0 + position - (n + window.cp - 1)

    def truth(scene):
        lo = time0 + scene.burst_at + (scene.pairs - 1) * scene.spacing * ((1 << scene.window.nlog2) + scene.window.cp)
        scene.window.truth = (lo, lo + scene.window.cp)

    if case == "bind_left":
        # long lead, so a = CP/2 = 16: a curve peaking 8 positions before the opening is found and timed
        # inside its CP from its own flanks, with its lags read at its own j >= -g (no clamp), and one 24
        # before the opening lies beyond O - a and is refused
        for ctx, position, want in ((0, -8, dict(found=True, peak="left", clamp=False, lags_differ=True)),
                                    (1, -24, dict(found=False, refused="region", peak="left"))):
            window = on_time(ctx, 8, 32, 128, 1000)
            scene = add(Scene(0, window, burst_index(window, position), offset=0.4 - ctx, want=want))
            if want["found"]:
                truth(scene)
    elif case == "bind_right":
        # a curve peaking 8 positions past the window's last position is found, one 40 past it refused
        for ctx, position, want in ((2, 63 + 8, dict(found=True, peak="right", clamp=False)),
                                    (3, 63 + 40, dict(found=False, refused="region", peak="right"))):
            window = on_time(ctx, 8, 32, 64, 1000)
            scene = add(Scene(0, window, burst_index(window, position), offset=-1.1 + ctx, want=want))
            if want["found"]:
                truth(scene)
    elif case == "bind_lag_left":
        # j = -(a + CP/2) = -32 found and -33 refused, with a = CP/2 from a long lead
        for ctx, target, found in ((4, -32, True), (5, -33, False)):
            window = on_time(ctx, 8, 32, 128, 1000)
            scene = Scene(0, window, burst_index(window, target + 16), offset=0.7,
                          want=dict(found=found, early=16, refused=None if found else "region"))
            add(scene, target)
    elif case == "bind_lag_right":
        # late windows (lead 0, W' = 156 of W = 256): j = W' - 1 found and W' refused
        for ctx, target, found in ((6, 155, True), (7, 156, False)):
            n, cp = 256, 32
            arm = 1000
            opening = time0 + arm + n + cp + LEAD_WARMUP
            window = Window(ctx, 8, cp, 256, opening - 100, arm, edge_x=RESET_EDGE_X, edge_y=RESET_EDGE_Y,
                            late=1, open_time=opening)
            scene = Scene(0, window, opening - time0 + target + 16 - (n + cp - 1), offset=-0.3,
                          want=dict(found=found, searched=156, refused=None if found else "region"))
            add(scene, target)
    elif case == "bind_small_lead":
        # N = 1,024, CP = 256 and a lead of 10, so a = 90 < CP/2: j = -218 found and -219 refused; the
        # burst begins before the arming
        for ctx, target, found in ((0, -218, True), (1, -219, False)):
            window = on_time(ctx, 10, 256, 64, 10)
            scene = Scene(0, window, burst_index(window, target + 128), offset=1.6,
                          want=dict(found=found, early=90, refused=None if found else "region"))
            add(scene, target)
    elif case == "bind_span":
        # SPAN = 24 < CP = 32, so g = 23 and the peak region starts at index 1: a peak in the left allowance
        # with its left edge near index 0 is found, the same with a low left edge, whose scan reaches index 0
        # without one, is refused, and a curve still rising at the region's end is refused because its right
        # search is cut at the last position without an edge
        window = on_time(0, 8, 32, 64, 1000, span=24)
        scene = add(Scene(0, window, burst_index(window, -8), offset=2.2,
                          want=dict(found=True, peak="left", allowance=23, left_near=4)))
        place_for_edge(scene, table, time0, 4)
        truth(scene)
        window = on_time(1, 8, 32, 64, 1000, span=24, edge_x=0x1000)
        add(Scene(0, window, burst_index(window, -8), offset=-0.6,
                  want=dict(found=False, refused="edges", missing="left", peak="left", allowance=23,
                            scan_zero=True)))
        window = on_time(2, 8, 32, 64, 1000, span=24)
        add(Scene(0, window, burst_index(window, 63 + 27), offset=1.3,
                  want=dict(found=False, refused="edges", missing="right", peak="right", allowance=23,
                            cut=True)))
    elif case == "bind_scan_zero":
        # SPAN = CP = 32: with a low left edge the scan from a peak in the left allowance reaches index 0
        # without an edge and refuses the window; with the reset edge the same burst, moved until its edge
        # lies at index 0 to 4, is found
        window = on_time(3, 8, 32, 64, 1000, span=32, edge_x=0x1000, backoff=backoff_word(0, 8, 32))
        add(Scene(0, window, burst_index(window, -14), offset=-2.5,
                  want=dict(found=False, refused="edges", missing="left", peak="left", scan_zero=True)))
        window = on_time(4, 8, 32, 64, 1000, span=32, backoff=backoff_word(0, 8, 32))
        scene = add(Scene(0, window, burst_index(window, -14), offset=-2.5,
                          want=dict(found=True, left_near=4)))
        place_for_edge(scene, table, time0, 4)
    elif case == "bind_cut_span":
        # N = 1,024, CP = 128, SPAN = 64 with the edge fractions 0.25 and 0.15 of back-to-back scenes, so that
        # no search finds an edge within its span: a peak inside the window is found with the midpoint on
        # it. A peak on the opening (ip = span) has its left scan end at index 0 unclamped and is found, one
        # position earlier the scan is clamped and the window refused. A peak on the window's last position
        # has its right search reach ip + span = L - 1 and is found, one position later it is cut and refused.
        n, cp, span = 1024, 128, 64
        for ctx, peak, want in ((0, None, dict(found=True, at_limit=("left", "right"), mid_on_peak=True)),
                                (1, span, dict(found=True, at_limit=("left", "right"), mid_on_peak=True)),
                                (2, span - 1, dict(found=False, refused="edges", missing="left")),
                                (3, span + 255, dict(found=True, at_limit=("left", "right"), mid_on_peak=True)),
                                (4, span + 256, dict(found=False, refused="edges", missing="right", cut=True))):
            window = on_time(ctx, 10, cp, 256, 1000, span=span, edge_x=0x4000, edge_y=0x2666)
            position = 100 if peak is None else peak - span
            scene = add(Scene(0, window, burst_index(window, position), offset=0.45 * ctx - 1.2, want=want))
            if peak is not None:
                place_for_peak(scene, table, time0, peak)
                cursor = scene_stop(scene, table, time0)
            if want["found"]:
                truth(scene)
                scene.want["inside"] = True
    elif case == "bind_lag_record":
        # The lag record starts g positions before the opening. N = 256, CP = 32 and a long lead (a = 16):
        # with the default span (g = CP = 32) bursts decided at j = -1 and j = -32 read their lags there,
        # without the clamp; with SPAN = 24 (g = 23) j = -23 reads its own entry, and j = -24 and -32 read
        # entry -23 and set window_clamp. A back-off of 40 keeps those peaks clear of index 0.
        for ctx, span, target, clamp in ((0, 0, -1, False), (1, 0, -32, False), (2, 24, -23, False),
                                         (3, 24, -24, True), (4, 24, -32, True)):
            backoff = RESET_BACKOFF if span == 0 else backoff_word(40, 8, 32)
            window = on_time(ctx, 8, 32, 64, 1000, span=span, backoff=backoff)
            allowance = 32 if span == 0 else 23
            scene = Scene(0, window, burst_index(window, target + 16), offset=0.6 * ctx - 1.1,
                          want=dict(found=True, clamp=clamp, lag_read=max(target, -allowance),
                                    allowance=allowance, lags_differ=True))
            add(scene, target)
    elif case == "bind_pass_spread":
        # K = 2 aligned windows whose burst has noise over pair 0 only: own terms exactly
        # MCH_PASS_SPREAD = 3 bits apart are found, 4 bits apart refused
        for ctx, spread in ((0, 3), (1, 4)):
            window = on_time(ctx, 8, 32, 64, 300, pairs=2, spacing=2)
            want = dict(found=True) if spread <= acq_ref.PASS_SPREAD else dict(found=False, refused="own")
            scene = add(Scene(0, window, burst_index(window, 20), pairs=2, spacing=2, offset=0.8 - ctx,
                              want=want, noise=40.0))
            place_for_spread(scene, table, time0, spread)
            cursor = scene_stop(scene, table, time0)
            if spread <= acq_ref.PASS_SPREAD:
                truth(scene)
    elif case in ("bind_far_span64", "bind_far_span16"):
        # N = 1,024, CP = 128, W = 256: noiseless bursts 300 and 600 positions before the opening of an
        # on-time window (lead 1,000) and of a late one, and 145 and 345 positions after the end of an
        # on-time window. Each peak lies at an end of the peak region, where its search without an edge is
        # clamped at index 0 or cut at the last position, so every one is refused. The ones that the older
        # fall-back edges bound outside their CP are marked
        span = int(case[len("bind_far_span"):])
        n, cp = 1024, 128
        bound = FAR_BOUND[span]
        for ctx, (kind, position) in enumerate((("on_time", -300), ("on_time", -600), ("late", -300),
                                                ("late", -600), ("on_time", 255 + 145),
                                                ("on_time", 255 + 345))):
            if kind == "on_time":
                window = on_time(ctx, 10, cp, 256, 1000, span=span, thresh=0x0400)
                opening = window.start
            else:
                arm = 3000
                opening = time0 + arm + n + cp + LEAD_WARMUP
                window = Window(ctx, 10, cp, 256, opening - 100, arm, span=span, thresh=0x0400,
                                edge_x=RESET_EDGE_X, edge_y=RESET_EDGE_Y, late=1, open_time=opening)
            want = dict(found=False, refused="edges")
            if (kind, position) in bound:
                want["fallback_outside"] = True
            add(Scene(0, window, opening - time0 + position - (n + cp - 1), offset=0.3 * ctx - 0.7,
                      want=want))
    elif case.startswith("bind_sweep_span"):
        # N = 1,024, CP = 128, W = 256 and a lead of 1,000: noiseless bursts from 1,500 positions before the
        # opening to 1,445 after the window's end in steps of 100. A window binds only a burst that it
        # times inside its CP
        span = int(case[len("bind_sweep_span"):])
        n, cp = 1024, 128
        for index, position in enumerate(range(-1500, 255 + 1501, 100)):
            window = on_time(index, 10, cp, 256, 1000, span=span, thresh=0x0400)
            scene = add(Scene(0, window, burst_index(window, position), offset=0.37 * index - 5.0,
                              want=dict(bound_inside=True)))
            truth(scene)
    elif case.startswith("bind_pairs_k"):
        # K pairs, windows m pair spacings off the burst: refused by the own-term check for m != 0,
        # found and inside the CP for m = 0
        pairs = int(case[-1])
        spacing = 3 if pairs in (2, 4) else 2
        delta = spacing * 288
        for index, m in enumerate(sorted({-(pairs - 1), -1, 0, 1, pairs - 1})):
            window = on_time(index, 8, 32, 64, 300, pairs=pairs, spacing=spacing)
            window.start += m * delta
            window.arm += m * delta
            want = dict(found=True) if m == 0 else dict(found=False, refused="own")
            scene = add(Scene(0, window, burst_index(window, 20 - m * delta), pairs=pairs, spacing=spacing,
                              offset=0.9 * m - 0.2, want=want))
            if m == 0:
                truth(scene)
    elif case == "bind_pass0_masked":
        # K = 2 windows armed inside pass 0's range: the peak on a pass-0 position before the first beat
        # reads e0 = 0 and is refused, a peak past the masked positions is found
        n, cp = 256, 32
        delta = 2 * (n + cp)
        d0 = 3000
        window = Window(5, 8, cp, 128, time0 + d0 - 64, d0 + 100, pairs=2, spacing=2, late=1,
                        open_time=time0 + d0 - 64, edge_x=RESET_EDGE_X, edge_y=RESET_EDGE_Y)
        add(Scene(0, window, d0 - (n + cp - 1), pairs=2, offset=0.3,
                  want=dict(found=False, refused="own", masked=True)))
        window = Window(6, 8, cp, 256, time0 + d0 - 200, d0 - 300, pairs=2, spacing=2, late=1,
                        open_time=time0 + d0 - 200, edge_x=RESET_EDGE_X, edge_y=RESET_EDGE_Y)
        scene = add(Scene(0, window, d0 - (n + cp - 1), pairs=2, offset=-0.8,
                          want=dict(found=True, masked_before=True)))
        truth(scene)
        del delta
    else:
        raise SystemExit(f"unknown case {case}")
    signal = render(scenes, cursor, table, time0)
    windows = [scene.window for scene in scenes]
    for scene in scenes:
        scene.window.want = scene.want
        # CP start of the burst's last pair
        n = 1 << scene.window.nlog2
        scene.window.burst_cp = time0 + scene.burst_at + (scene.pairs - 1) * scene.spacing * (n + scene.window.cp)
    return signal, windows


BINDING_CASES = ("bind_left", "bind_right", "bind_lag_left", "bind_lag_right", "bind_small_lead", "bind_span",
                 "bind_scan_zero", "bind_cut_span", "bind_lag_record", "bind_pass_spread", "bind_far_span64", "bind_far_span16", "bind_sweep_span16", "bind_sweep_span64",
                 "bind_sweep_span128", "bind_pairs_k2", "bind_pairs_k3",
                 "bind_pairs_k4", "bind_pairs_k5", "bind_pass0_masked")
# bursts of the far cases that the span limit and index 0 standing in for missing edges bound outside their CP
FAR_BOUND = {64: {("on_time", -300), ("on_time", -600), ("late", -300), ("late", -600)},
             16: {("on_time", 255 + 145), ("on_time", 255 + 345)}}


def check_binding(case, results, time0):
    """Each window of a binding case must exercise what it is written for."""
    for index, result in enumerate(results):
        want = getattr(result["window"], "want", {})
        decision = result["decision"]
        span, win = decision["span"], acq_ref.searched_length(result["cfg"])
        ip = decision["peak_index"]
        seen = dict(found=decision["found"], lag=decision.get("lag_index"), early=decision["early"],
                    allowance=decision["allowance"], searched=win, ip=ip,
                    first_term=decision.get("first_term"), last_term=decision.get("last_term"))
        problems = []
        if want.get("inside"):
            lo, hi = result["window"].truth
            if not (decision["found"] and lo <= decision["timing"] <= hi):
                problems.append("not found inside its CP")
        if want.get("bound_inside"):
            lo, hi = result["window"].truth
            if decision["found"] and not lo <= decision["timing"] <= hi:
                problems.append(f"bound with timing {decision['timing'] - lo} from the CP start")
        elif not decision["above"]:
            problems.append("peak below the threshold")
        for key in ("found", "lag", "early", "allowance", "searched"):
            if key in want and want[key] != seen[key]:
                problems.append(f"{key} {seen[key]}, expected {want[key]}")
        if "peak" in want and ip is not None:
            where = "left" if ip < span else ("right" if ip > span + win - 1 else "window")
            if where != want["peak"]:
                problems.append(f"peak index {ip} lies in the {where} part, expected {want['peak']}")
        if "clamp" in want and (not decision["found"] or bool(decision["flags"] >> 9 & 1) != want["clamp"]):
            problems.append("window_clamp differs")
        refused = want.get("refused")
        if refused == "region" and (not decision.get("edges") or decision.get("in_region", True)):
            problems.append(f"not refused by the binding region alone (lag {seen['lag']})")
        if refused == "own" and (not decision.get("edges") or not decision.get("in_region")
                                 or decision.get("own_terms", True)):
            problems.append(f"not refused by the own-term check alone (lag {seen['lag']}, terms "
                            f"{seen['first_term']} and {seen['last_term']})")
        if refused == "edges" and decision.get("edges", True):
            problems.append("no edge search clamped at index 0 or cut at the last position")
        missing = want.get("missing")
        if missing == "left" and (not decision.get("left_clamped") or decision.get("right_cut", True)):
            problems.append("not refused by a left scan clamped at index 0 alone")
        if missing == "right" and (not decision.get("right_cut") or decision.get("left_clamped", True)):
            problems.append("not refused by a right search cut at the last position alone")
        # a search without an edge at its span limit: (side, found at the limit)
        for side in want.get("at_limit", ()):
            limit = ip - span if side == "left" else ip + span
            if decision.get(side + "_found", True) or decision.get(side) != limit:
                problems.append(f"the {side} search does not end at its span limit {limit} without an edge")
        if want.get("mid_on_peak") and decision.get("decided") is not None \
                and (decision["left"] + decision["right"]) >> 1 != ip:
            problems.append(f"midpoint {(decision['left'] + decision['right']) >> 1} is not the peak index {ip}")
        if "ip" in want and ip != want["ip"]:
            problems.append(f"peak index {ip}, expected {want['ip']}")
        if "lag_read" in want and decision["found"] and decision["lag_read"] != want["lag_read"]:
            problems.append(f"lags read at {decision['lag_read']}, expected {want['lag_read']}")
        if want.get("lags_differ") and decision["found"] and decision["lags"] == decision["lags_at_open"]:
            problems.append("the lags at the decided position equal those at the opening")
        if "spread" in want and decision.get("first_term") is not None \
                and abs(decision["first_term"] - decision["last_term"]) != want["spread"]:
            problems.append(f"own terms {decision['first_term']} and {decision['last_term']}, "
                            f"expected {want['spread']} bits apart")
        if want.get("cut") and not (ip is not None and ip + span > decision["length"] - 1):
            problems.append("the right search is not cut at the last position")
        if "left_near" in want and not (decision.get("left_found") and decision["left"] <= want["left_near"]):
            problems.append(f"left edge {decision.get('left')} not found at index {want['left_near']} or below")
        if want.get("fallback_outside"):
            timing = fallback_decision(result, time0)
            window = result["window"]
            cp_start = window.burst_cp
            if timing is None or cp_start <= timing <= cp_start + window.cp:
                problems.append(f"the fall-back edges do not bind the burst outside its CP (timing {timing})")
        first_time = time0 + result["window"].arm
        if want.get("masked") and (ip is None or decision["base"] + ip >= first_time or seen["first_term"] != 0):
            problems.append("the peak's pass-0 entry was delivered")
        if want.get("masked_before") and not (decision["base"] < first_time <= decision["base"] + (ip or 0)):
            problems.append("pass 0 has no masked position before a delivered peak")
        if want.get("scan_zero") and not (ip is not None and ip < span and not decision["left_found"]):
            problems.append("the left scan does not run down to index 0 without an edge")
        if problems:
            raise SystemExit(f"{case} window {index}: " + "; ".join(problems))


# one back-off for both S6 bursts: the one after silence centred in its CP
S6_BACKOFF = None


def backoff_word(z, nlog2, cp):
    """A BACKOFF word whose back-off at this numerology is exactly z, with cCP = 0.5."""
    size_coef = (z - cp // 2) << (16 - nlog2)
    assert -0x8000 <= size_coef < 0x8000
    word = (0x2000 << 16) | (size_coef & 0xFFFF)
    assert acq_ref.backoff_samples(word, 1 << nlog2, cp) == z
    return word


def calibrated_backoff(nlog2, cp, seed, edge_x=0x4000, edge_y=0x2666, span=0):
    """Back-off word that centres a noiseless burst of other content, alone after silence, in its CP."""
    rng = np.random.default_rng(seed + 1000)
    table = tables.random_tables(seed + 1000)
    n = 1 << nlog2
    length = 4 * n + 4 * cp + 1200
    signal = np.zeros((4, length), complex)
    s0 = n + 100
    place_burst(signal, rng, table, nlog2, cp, s0, ndata=1)
    samples = quantize(signal, rng, 0.0)
    dp = s0 + cp + n - 1
    # a long window, so the midpoint of a zero back-off stays inside it
    window = Window(0, nlog2, cp, 1024, dp - 32, 0, backoff=0, edge_x=edge_x, edge_y=edge_y,
                    span=span)
    result = expected(0, samples, [window])[0]
    return backoff_word(result["decision"]["timing"] - (s0 + cp // 2), nlog2, cp)


def evaluate(time0, samples, window, stop, offset=None, check=True):
    """Decision of one window whose beats run from its arming to sample index stop."""
    chunk = samples[:, window.arm:stop]
    chunk_offset = None if offset is None else offset[:, window.arm:stop]
    n = 1 << window.nlog2
    arm_time = time0 + window.arm
    open_time = max(window.start, arm_time + n + window.cp)
    late = 1 if open_time > window.start else 0
    if window.open_time is not None:
        open_time = window.open_time
    if window.late is not None:
        late = window.late
    lead = 0 if late else min(max(open_time - (arm_time + n + window.cp + LEAD_WARMUP), 0), LEAD_MAX)
    # the relatch sample: the first one at or after O - (3N + 3CP) / 2
    relatch = min(max(open_time - (3 * n + 3 * window.cp) // 2 - arm_time, 0), chunk.shape[1] - 1)
    metric, lags = acq_ref.cdet(chunk, window.nlog2, window.mask, chunk_offset, relatch, window.floor)
    cfg = dict(n=n, cp=window.cp, win=window.win, pairs=window.pairs,
               spacing=window.spacing, open=open_time, edge_x=window.edge_x,
               edge_y=window.edge_y, backoff=window.backoff, span=window.span,
               thresh=window.thresh, late=late, start=window.start, dopp=window.dopp,
               ramp=window.ramp, weights=window.weights, lead=lead)
    decision = acq_ref.dcor(arm_time, metric, lags, cfg)
    frac = acq_ref.frac(decision["found"], decision["timing"], decision["lags"], cfg)
    if check:
        cross_check(chunk, chunk_offset, relatch, window, cfg, arm_time, metric, lags, decision, frac)
    return dict(window=window, metric=metric, lags=lags, cfg=cfg,
                decision=decision, frac=frac, open=open_time, late=late, lead=lead)


def expected(time0, samples, windows, offset=None):
    arms = [w.arm for w in windows] + [samples.shape[1]]
    return [evaluate(time0, samples, window, arms[index + 1], offset)
            for index, window in enumerate(windows)]


def model_correlations(chunk, nlog2, mask, offset, relatch, floor):
    """The model's coarse detector; a model without the relatch of the gain compensation gets the
    samples compensated by this transcription."""
    parameters = inspect.signature(model_cdet.correlations).parameters
    if offset is not None and "reference" in parameters and hasattr(model_cdet, "references"):
        return model_cdet.correlations(chunk, nlog2, mask, floor_word=floor, offsets=offset,
                                       reference=model_cdet.references(offset, relatch))
    if offset is not None:
        chunk = acq_ref.compensate(chunk, offset, relatch)
    return model_cdet.correlations(chunk, nlog2, mask, floor_word=floor)


def cross_check(chunk, offset, relatch, window, cfg, arm_time, metric, lags, decision, frac):
    """The project's reference model must agree with this transcription bit for bit."""
    model_metric, model_lags, _ = model_correlations(chunk, window.nlog2, window.mask, offset, relatch,
                                                     window.floor)
    if not (np.array_equal(model_metric, metric) and np.array_equal(model_lags, lags)):
        raise SystemExit("reference model and transcription differ on the coarse metric")
    backoff = window.backoff
    if not hasattr(model_dcor, "backoff_samples"):
        # a model from before the two-coefficient word reads BACKOFF[15:0] as samples
        backoff = acq_ref.backoff_samples(window.backoff, 1 << window.nlog2, window.cp) & 0xFFFF
    model = model_dcor.decide(model_metric, model_lags, arm_time, cfg["open"], window.nlog2,
                              window.cp, acq_ref.searched_length(cfg), window.pairs, window.spacing,
                              decision["span"], window.edge_x, window.edge_y, backoff,
                              window.thresh, late=bool(cfg["late"]), lead=cfg["lead"])
    same = (model["found"] == decision["found"] and model["peak"] == decision["peak_report"]
            and model["flags"] == decision["flags"])
    if same and model["found"]:
        same = (model["timing"] == decision["timing"]
                and list(np.asarray(model["lags"]).reshape(-1)) == decision["lags"])
    model_frac_word = 0
    if model["found"]:
        model_frac_word = model_frac.estimate(np.asarray(model["lags"]).reshape(3, 2),
                                              model["timing"], window.nlog2, window.cp,
                                              window.pairs, window.spacing, cfg["start"],
                                              window.dopp, window.ramp, window.weights) & 0xFFFF
    if not same or model_frac_word != frac:
        raise SystemExit("reference model and transcription differ on the decision")


def calibrate_s6(seed):
    global S6_BACKOFF
    S6_BACKOFF = 0
    time0, samples, windows, _, _ = build("s6_silence", seed)
    result = expected(time0, samples, windows)[0]
    lo, hi = windows[0].truth
    centre = (lo + hi) // 2
    S6_BACKOFF = backoff_word(result["decision"]["timing"] - centre, 10, 32)


def hexline(value, bits):
    return format(value & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def main():
    case, out = sys.argv[1], sys.argv[2]
    seed = int(sys.argv[3]) if len(sys.argv) > 3 else 1
    os.makedirs(out, exist_ok=True)
    if case.startswith("s6_"):
        calibrate_s6(seed)
    if case.startswith("thresh_"):
        # the threshold one step above or exactly at the accumulated peak
        time0, samples, windows, gaps, offset = build("noiseless_n256", seed)
        first = expected(time0, samples, windows, offset)[0]
        kcp = windows[0].pairs * (windows[0].cp // 2)
        windows[0].thresh = first["decision"]["peak"] // kcp + (1 if case == "thresh_miss" else 0)
    else:
        time0, samples, windows, gaps, offset = build(case, seed)
    results = expected(time0, samples, windows, offset)
    length = samples.shape[1]
    # each context holds one record, so windows that share a context must share its record
    records = {}
    for window in windows:
        shared = record(window, window.start)
        if window.ctx >= CONTEXTS or records.setdefault(window.ctx, shared) != shared:
            raise SystemExit(f"{case}: context {window.ctx} is out of range or shared by windows of other records")
    found = [result["decision"]["found"] for result in results]
    # a constant residual gives a flat curve without edges, so the floor shows in the hold and the peak
    above = [result["decision"]["above"] and result["decision"]["hold"] for result in results]
    if case == "floor_dc" and (above != [False, True, True] or found != [False, False, True]):
        raise SystemExit(f"floor_dc: windows above the threshold {above} and found {found}, expected the residual "
                         f"above it only without the floor, and the later burst found")
    if case == "floor_edge" and (above != [True, False] or any(found)):
        raise SystemExit(f"floor_edge: windows above the threshold {above} and found {found}, expected the first "
                         f"above it and neither found")
    if case == "span_bound":
        decision = results[0]["decision"]
        if not (found[0] and not decision["left_found"] and not decision["right_found"]
                and decision["left"] + decision["right"] == 2 * decision["peak_index"]):
            raise SystemExit("span_bound: the window must search both edges to the span limit and be found on its peak")
    if case == "late_extent" and (found != [False, True] or [r["late"] for r in results] != [1, 1]):
        raise SystemExit(f"late_extent: windows found {found}, expected a time-out and then a detection")
    if case == "odd_window" and not all(found):
        raise SystemExit(f"odd_window: windows found {found}, expected all three")
    if case.startswith("rearm_") and found[1]:
        raise SystemExit("the window after the hazard must find nothing above its threshold")
    if case in BINDING_CASES:
        check_binding(case, results, time0)
    if case.startswith("bind_sweep_span"):
        # every span binds bursts in its window and refuses some far outside it because their search without an
        # edge was clamped at index 0 or cut at the last position; SPAN = 16 is shorter than the curve's flanks
        # down to the reset edge fractions, so it binds on the peak with both searches at their span limits
        refused_edges = sum(r["decision"]["above"] and not r["decision"].get("edges", True) for r in results)
        at_limit = sum(r["decision"]["found"] and not r["decision"]["left_found"] and not r["decision"]["right_found"]
                       for r in results)
        if not any(found) or not refused_edges or (results[0]["decision"]["span"] == 16 and not at_limit):
            raise SystemExit(f"{case}: {sum(found)} bursts bound ({at_limit} at both span limits) and "
                             f"{refused_edges} refused for a missing edge")
        print(f"{case}: {sum(found)} of {len(found)} bursts bound ({at_limit} at both span limits), "
              f"{refused_edges} refused for a missing edge")

    with open(os.path.join(out, "samples.hex"), "w") as handle:
        for index in range(length):
            word = 0
            for chain in range(4):
                re, im = samples[chain, index]
                word |= ((int(im) & 0xFFF) << 12 | (int(re) & 0xFFF)) << (24 * chain)
                word |= int(offset[chain, index]) << (96 + 10 * chain)
            handle.write(hexline(word, 136) + "\n")

    ctx_lines = ["0" * ((REC_W + 3) // 4)] * CONTEXTS
    events = []
    met_lines = []
    win_lines = []
    for index, result in enumerate(results):
        window = result["window"]
        ctx_lines[window.ctx] = hexline(record(window, window.start), REC_W)
        events.append((window.arm, 1, window.ctx, result["late"], result["open"], result["lead"]))
        if window.abort is not None:
            events.append((window.abort, 3 if window.reset else 2, window.ctx, 0, 0, 0))
        met_start = len(met_lines)
        for beat in range(len(result["metric"])):
            word = (time0 + window.arm + beat) & ((1 << 64) - 1)
            word |= int(result["metric"][beat]) << 64
            lag_word = 0
            for lag in range(3):
                re, im = result["lags"][beat][lag]
                lag_word |= ((int(im) & 0xFFFF) << 16 | (int(re) & 0xFFFF)) << (32 * lag)
            word |= lag_word << 88
            met_lines.append(hexline(word, 184))
        decision = result["decision"]
        status = 0 if decision["found"] else 1
        word = decision["timing"] & ((1 << 64) - 1)
        word |= decision["peak_report"] << 64
        word |= decision["flags"] << 80
        word |= result["frac"] << 96
        word |= status << 112
        word |= int(decision["found"]) << 116
        word |= int(decision["hold"]) << 117
        word |= int(window.truth is not None) << 118
        word |= int(window.abort is not None or window.replaced) << 119
        lag_word = 0
        for part in range(6):
            lag_word |= (decision["lags"][part] & 0xFFFFFF) << (24 * part)
        word |= lag_word << 120
        if window.truth is not None:
            word |= (window.truth[0] & ((1 << 64) - 1)) << 264
            word |= (window.truth[1] & ((1 << 64) - 1)) << 328
        word |= met_start << 392
        word |= len(result["metric"]) << 424
        end = decision["base"] + (window.pairs - 1) * decision["delta"] + decision["length"] - 1
        # worst case of the decision after the range end, in samples at one sample per clock
        budget = max(decision["span"] // 2 + 60, 74)
        word |= (end & ((1 << 64) - 1)) << 456
        word |= budget << 520
        if decision["hold_position"] is not None:
            word |= (decision["hold_position"] & ((1 << 64) - 1)) << 552
        win_lines.append(hexline(word, 616))
        print(f"window {index}: found={decision['found']} peak={decision['peak']} "
              f"ip={decision['peak_index']} left={decision['left']} right={decision['right']} "
              f"timing={decision['timing'] - time0 if decision['found'] else None} "
              f"truth={None if window.truth is None else (window.truth[0] - time0, window.truth[1] - time0)} "
              f"frac={result['frac']:#06x} hold={decision['hold']} backoff={window.backoff:#010x} "
              f"lead={result['lead']} lag={decision.get('lag_index')} terms={decision.get('first_term')},"
              f"{decision.get('last_term')}")
        if window.truth is not None and decision["found"]:
            if not window.truth[0] <= decision["timing"] <= window.truth[1]:
                print(f"reference timing of window {index} lies outside the CP")
    events.sort(key=lambda event: (event[0], -event[1]))
    with open(os.path.join(out, "ctx.hex"), "w") as handle:
        handle.write("\n".join(ctx_lines) + "\n")
    with open(os.path.join(out, "events.hex"), "w") as handle:
        for sample, kind, ctx, late, open_time, lead in events:
            word = sample | kind << 32 | (ctx & 7) << 36 | late << 39 | (open_time & ((1 << 64) - 1)) << 40
            word |= lead << 104 | (ctx >> 3) << 116
            handle.write(hexline(word, 119) + "\n")
    with open(os.path.join(out, "met.hex"), "w") as handle:
        handle.write("\n".join(met_lines) + "\n")
    with open(os.path.join(out, "windows.hex"), "w") as handle:
        handle.write("\n".join(win_lines) + "\n")
    with open(os.path.join(out, "params.hex"), "w") as handle:
        for value in (length, len(events), len(met_lines), len(results), time0, gaps, seed):
            handle.write(hexline(value, 64) + "\n")


if __name__ == "__main__":
    main()
