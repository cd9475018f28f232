#!/usr/bin/env python3
"""Vectors and expected results for the integer offset and channel estimator unit bench.

The preambles are sent as the transmitter builds them (inverse FFT and cyclic
prefix), through a flat channel per chain and the residual offset 4g, and the
windows are cut the window lead early and taken through a forward FFT.
Expected values come from the bit-true model in dv/model. Without noise the
model's smoothed estimate is also checked against the true channel, which
catches a wrong sign of the short-preamble rotation or of the timing ramp.
With --truth the bench checks the design against the true channel and fine
timing instead of the model (truth.txt and truth_h.txt).
"""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mchmodel import defs  # noqa: E402
from mchmodel.fixed import chest, ioff  # noqa: E402
from mchmodel.tables import TableSet, qpsk_point  # noqa: E402

KIND_SHORT, KIND_FULL, KIND_DATA = defs.MCH_KIND_SHORT, defs.MCH_KIND_FULL, defs.MCH_KIND_DATA
CLASS_NULL, CLASS_DATA, CLASS_PILOT = defs.MCH_CLASS_NULL, defs.MCH_CLASS_DATA, defs.MCH_CLASS_PILOT
SHADOW = defs.MCH_CTX_SHD_LSB
SHADOW_WORD = dict(BACKOFF=defs.MCH_SHD_BACKOFF, FINE_THRESH=defs.MCH_SHD_FINE_THRESH, CE_FIR0=defs.MCH_SHD_CE_FIR0,
                   CE_FIR1=defs.MCH_SHD_CE_FIR1, CE_UPDATE=defs.MCH_SHD_CE_UPDATE,
                   PILOT_BOOST=defs.MCH_SHD_PILOT_BOOST)
REC_DIGITS = (defs.MCH_CTX_REC_W + 3) // 4
TAG_DIGITS = (defs.MCH_TAG_W + 3) // 4
AMPLITUDE = 4000.0
REG = dict(BACKOFF=8, FINE_THRESH=1, CE_FIR0=0x0040_0080, CE_FIR1=0x0000_0020, CE_UPDATE=2, PILOT_BOOST=0x5A82)


def parse():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--burst", action="append", required=True,
                        help="nlog2,cp,g,data_symbols[,ctx[,events]]; events: s AGC step in the short "
                             "preamble, f in the full-band one, b bad short window, B bad full-band window, "
                             "d a bad data window right after the data symbols")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise", type=float, default=0.0)
    parser.add_argument("--tolerance", type=float, default=0.01)
    parser.add_argument("--backoff", type=lambda text: int(text, 0), default=REG["BACKOFF"],
                        help="BACKOFF register word, which the channel estimator must ignore")
    parser.add_argument("--lead", type=int, default=None,
                        help="samples by which the windows start early, 0 to CP (default CP/2)")
    parser.add_argument("--truth", action="store_true",
                        help="write the true H and fine timing for the bench to check the design against")
    parser.add_argument("--restart", type=int, default=0,
                        help="the bench resets the units during the bursts before this one, so only this "
                             "burst and the later ones are expected, and burst numbering starts again here")
    parser.add_argument("--spacing", type=int, default=None, help="pilot spacing Df (default drawn from 8, 12, 16)")
    parser.add_argument("--taps", default=None, help="smoother taps c1,c2,c3 (default the reset CE_FIR0 and CE_FIR1)")
    parser.add_argument("--pattern", default=None,
                        help="comma-separated pattern entries from entry 0 (default drawn), which also set the period")
    return parser.parse_args()


def bitrev(value, bits):
    return int(format(value, "0%db" % bits)[::-1], 2)


def word(values):
    """Four chains' (I, Q) pairs as a 128-bit {Q, I} word, chain c at [32c +: 32]."""
    result = 0
    for chain, (real, imag) in enumerate(values):
        result |= (((int(imag) & 0xFFFF) << 16) | (int(real) & 0xFFFF)) << (32 * chain)
    return result


def tag(ctx, kind, symbol, last, nlog2, agc=0, bad=0):
    return ((ctx << defs.MCH_TAG_CTX_LSB) | (kind << defs.MCH_TAG_KIND_LSB) | (symbol << defs.MCH_TAG_SYM_LSB)
            | (last << defs.MCH_TAG_LAST_BIT) | (nlog2 << defs.MCH_TAG_NLOG2_LSB) | (agc << defs.MCH_TAG_AGC_BIT)
            | (bad << defs.MCH_TAG_BAD_BIT))


def quantize(values, rng, noise):
    noisy = values + (rng.normal(0, noise, values.shape) + 1j * rng.normal(0, noise, values.shape) if noise else 0)
    pair = np.stack([np.floor(noisy.real + 0.5), np.floor(noisy.imag + 0.5)], axis=-1)
    return np.clip(pair, -32768, 32767).astype(np.int64)


def preamble_windows(short_bins, full_bins, nlog2, cp, step, lead, start):
    """FFT outputs of the SHORT and FULL windows, each starting lead samples early.

    The two symbols are sent back to back from absolute sample index start,
    each as the inverse FFT of its transmitted bins with a cyclic prefix, and
    the residual offset of 4g spacings turns with the absolute index.
    """
    n = 1 << nlog2
    symbols = [np.fft.ifft(spectrum, axis=-1) for spectrum in (short_bins, full_bins)]
    signal = np.concatenate([np.concatenate([body[:, n - cp:], body], axis=-1) for body in symbols], axis=-1)
    index = start + np.arange(signal.shape[-1])
    signal = signal * np.exp(2j * math.pi * ((4 * step * index) % n) / n)[None, :]
    windows = []
    for symbol in (0, 1):
        first = symbol * (n + cp) + cp - lead
        windows.append(np.fft.fft(signal[:, first:first + n], axis=-1))
    return windows[0], windows[1], start + (n + cp) + cp - lead


def main():
    args = parse()
    REG["BACKOFF"] = args.backoff & 0xFFFFFFFF
    if args.taps is not None:
        c1, c2, c3 = [int(tap) & 0xFFF for tap in args.taps.split(",")]
        REG["CE_FIR0"] = (c2 << 16) | c1
        REG["CE_FIR1"] = c3
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    spacing = int(rng.choice([8, 12, 16]))
    period = int(rng.integers(1, 4))
    tables = TableSet(x1=rng.integers(0, 4, 1024), x2=rng.integers(0, 4, 4096),
                      pilot_pn=rng.integers(0, 2, 4096), pattern=rng.integers(0, 32, 16))

    # pattern overrides come after every draw above, so the other tests keep their vectors
    if args.spacing is not None:
        spacing = args.spacing
    if args.pattern is not None:
        entries = [int(entry) for entry in args.pattern.split(",")]
        if not 1 <= len(entries) <= 16:
            sys.exit("the pattern period is 1 to 16 entries")
        period = len(entries)
        tables.pattern[:period] = entries
    fft_lines, cy_lines, out_lines, snap_lines, g_lines, res_lines, fine_lines, rec_lines = [], [], [], [], [], [], [], []
    truth_lines, truth_h_lines, nv_truth_lines = [], [], []
    v_sets = {}
    good_bursts = 0
    for index, spec in enumerate(args.burst):
        fields = spec.split(",")
        nlog2, cp, step, symbols = [int(x) for x in fields[:4]]
        ctx = int(fields[4]) if len(fields) > 4 and fields[4] else index + 1
        events = fields[5] if len(fields) > 5 else ""
        cut = ("b" in events) or ("B" in events)
        n = 1 << nlog2
        used = n - n // 8 - 2 * int(rng.integers(0, 8))
        # results of bursts before a reset are not expected, and the banks count again from it
        expect = index >= args.restart
        # the snapshot halves go by burst parity
        bank = (index - args.restart) % 2
        g_sink = g_lines if expect else []
        res_sink = res_lines if expect else []
        fine_sink = fine_lines if expect else []
        snap_sink = snap_lines if expect else []
        out_sink = out_lines if expect else []
        # the V table is written for one FFT size, so each size takes its own table set
        if nlog2 not in v_sets:
            if len(v_sets) == 2:
                sys.exit("at most two FFT sizes, one per table set")
            v_sets[nlog2] = (len(v_sets), [tables.v_word(p, nlog2) for p in range(n // 4)])
        table_set, v_words = v_sets[nlog2]
        gains = rng.uniform(0.5, 1.0, 4) * np.exp(1j * rng.uniform(-math.pi, math.pi, 4))
        bins = np.arange(n)
        used_bins = chest.used_mask(nlog2, used)
        lead = cp // 2 if args.lead is None else args.lead
        if not 0 <= lead <= cp:
            sys.exit("burst %d: a window lead of %d leaves the cyclic prefix of %d" % (index, lead, cp))
        grid = used_bins & (bins % 4 == 0)
        sent_short = np.where(grid, 2 * AMPLITUDE * qpsk_point(tables.x1[(bins // 4) % 1024]), 0)
        sent_full = np.where(used_bins, AMPLITUDE * qpsk_point(tables.x2[bins]), 0)
        start = int(rng.integers(0, 1 << 20))
        short, full, full_start = preamble_windows(gains[:, None] * sent_short[None, :],
                                                   gains[:, None] * sent_full[None, :], nlog2, cp, step, lead, start)
        # true H at transmitted bin k: the gain, the FULL window's offset phase and the timing ramp
        truth = (gains[:, None] * AMPLITUDE * np.exp(2j * math.pi * ((4 * step * full_start) % n) / n)
                 * np.exp(-2j * math.pi * bins * lead / n)[None, :])
        short_q = quantize(short, rng, args.noise)
        full_q = quantize(full, rng, args.noise)

        # a bad window ends the burst: no result, one terminator beat
        windows = [(KIND_SHORT, short_q, int("s" in events), int("b" in events))]
        if "b" not in events:
            windows.append((KIND_FULL, full_q, int("f" in events), int("B" in events)))
        for kind, spectra, agc, bad in windows:
            for position in range(n):
                k = bitrev(position, nlog2)
                fft_lines.append("%03x %032x %d %d %0*x" % (k, word(spectra[:, k]), position == 0, position == n - 1,
                                                             TAG_DIGITS, tag(ctx, kind, 0, 0, nlog2, agc, bad)))
        base = defs.MCH_CTX_DESC_LSB
        record = ((nlog2 << (base + defs.MCH_DESC_NLOG2_LSB)) | (0xF << (base + defs.MCH_DESC_CHAINS_LSB))
                  | (table_set << (base + defs.MCH_DESC_TSET_BIT)) | (cp << (base + defs.MCH_DESC_CP_LSB))
                  | (used << (base + defs.MCH_DESC_USED_LSB)) | (spacing << (base + defs.MCH_DESC_PSPACE_LSB))
                  | (period << (base + defs.MCH_DESC_PPERIOD_LSB)))
        for name, position in SHADOW_WORD.items():
            record |= REG[name] << (SHADOW + 32 * position)
        # the last stage's fields pass through untouched: a different value in every burst
        record |= ((ctx + index) % 4) << (base + defs.MCH_DESC_MOD_LSB)
        record |= ((0x0100 + 0x1357 * (index + 1)) & 0xFFFF) << (SHADOW + 32 * defs.MCH_SHD_LLR_SCALE)
        rec_lines.append("%x %0*x" % (ctx, REC_DIGITS, record))
        if cut:
            out_sink.append("%03x %d %032x %032x %016x %d %d %x" % (0, CLASS_NULL, 0, 0, 0, 1, 1, ctx))
            print("burst %d: ctx %d cut short by a bad window" % (index, ctx))
            continue
        good_bursts += int(expect)

        # integer offset
        b_values = ioff.b_metric(short_q, full_q, v_words, nlog2, 0xF)
        found = ioff.decide(b_values)
        g_sink.append("%x %02x %04x" % (ctx, found & 0x1F, ioff.flags(found, 0)))

        # channel pass
        estimate = chest.channel_pass(short_q, full_q, tables, nlog2, cp, used, 0xF, found, REG,
                                      short_dropped="s" in events)
        hs = estimate["hs"]
        if args.noise == 0.0 and not args.truth:
            error = np.abs(hs[..., 0] + 1j * hs[..., 1] - truth)[:, used_bins] / np.abs(truth[:, used_bins])
            if error.max() > args.tolerance:
                sys.exit("burst %d: model estimate off the channel by %.3f" % (index, error.max()))
        if args.truth and expect:
            # whether a fine timing within a sample of the truth must shift (1), must not (0) or may (2)
            # the fine timing is referred to the middle of the CP
            threshold = REG["FINE_THRESH"] & 0xFFF
            error = lead - cp / 2
            shift = 1 if abs(error) > threshold + 1 else 0 if abs(error) + 1 <= threshold else 2
            truth_lines.append("%x %d %d" % (ctx, round(256 * error), shift))
            for k in bins[used_bins]:
                truth_h_lines.append("%x %03x %s" % (ctx, k, " ".join("%.3f %.3f" % (h.real, h.imag)
                                                                     for h in truth[:, k])))
        if expect:
            # each FFT output component carries noise of deviation args.noise, and nv is sigma^2 / 256
            nv_truth_lines.append("%x %.3f" % (ctx, 2.0 * args.noise ** 2 / 256.0))
        flags = (1 << defs.MCH_FLAG_FINE_SHIFT) if estimate["fine_shift"] else 0
        flags |= (1 << defs.MCH_FLAG_AGC_SHORT_DROP) if "s" in events else 0
        flags |= (1 << defs.MCH_FLAG_AGC_FULL_INVALID) if "f" in events else 0
        nv_word = sum(int(v) << (16 * c) for c, v in enumerate(estimate["nv"]))
        res_sink.append("%x %04x %016x %04x" % (ctx, estimate["fine"] & 0xFFFF, nv_word, flags))
        fine_sink.append("%x %03x" % (ctx, estimate["shift"] & 0xFFF))
        for symbol in (0, 1):
            offset = tables.pattern[symbol % period] % spacing
            for k in bins[used_bins & (bins % spacing == offset)]:
                snap_sink.append("%x %x %03x %032x" % (bank, symbol, k // spacing, word(hs[:, k])))

        # data symbols and their output passes
        stored = hs.copy()
        for symbol in range(symbols):
            offset = tables.pattern[symbol % period] % spacing
            classes = np.where(used_bins, np.where(bins % spacing == offset, CLASS_PILOT, CLASS_DATA), CLASS_NULL)
            points = np.where(classes == CLASS_PILOT, (1 - 2 * tables.pilot_pn[bins]) * REG["PILOT_BOOST"] / 16384.0,
                              qpsk_point(rng.integers(0, 4, n)))
            points = np.where(used_bins, points, 0)
            values = truth * points[None, :]
            corrected = quantize(values, rng, args.noise)
            ahead = tables.pattern[(symbol + 2) % period] % spacing
            for k in bins[used_bins & (bins % spacing == ahead)]:
                snap_sink.append("%x %x %03x %032x" % (bank, symbol % 2, k // spacing, word(stored[:, k])))
            updated = chest.output_pass(stored, corrected, classes, tables.pilot_pn, nlog2, REG["CE_UPDATE"],
                                        REG["PILOT_BOOST"], spacing)
            # with a bad data window after them, the good symbols carry no last bit
            last = int(symbol == symbols - 1 and "d" not in events)
            for k in range(n):
                cy_lines.append("%x %03x %032x %d %d %d %0*x" % (ctx, k, word(corrected[:, k]), classes[k], k == 0,
                                                                 k == n - 1, TAG_DIGITS,
                                                                 tag(ctx, KIND_DATA, symbol, last, nlog2)))
                out_sink.append("%03x %d %032x %032x %016x %d %d %x" % (k, classes[k], word(corrected[:, k]),
                                                                          word(updated[:, k]), nv_word, k == 0,
                                                                          k == n - 1, ctx))
            stored = updated
        if "d" in events:
            # the reorder buffer's terminating beat: passed on with H and nv zero, right behind the held beats
            cy_lines.append("%x %03x %032x %d %d %d %0*x" % (ctx, 0, 0, CLASS_NULL, 1, 1, TAG_DIGITS,
                                                             tag(ctx, KIND_DATA, symbols, 0, nlog2, bad=1)))
            out_sink.append("%03x %d %032x %032x %016x %d %d %x" % (0, CLASS_NULL, 0, 0, 0, 1, 1, ctx))

        print("burst %d: ctx %d N %d CP %d g %d found %d U %d Df %d P %d fine %d nv %s"
              % (index, ctx, n, cp, step, found, used, spacing, period, estimate["fine"],
                 [int(v) for v in estimate["nv"]]))

    files = dict(fft=fft_lines, cy=cy_lines, exp_out=out_lines, exp_snap=snap_lines, exp_g=g_lines,
                 exp_res=res_lines, exp_fine=fine_lines, rec=rec_lines, exp_count=["go %d" % good_bursts, "restart %d" % args.restart],
                 truth=truth_lines, truth_h=truth_h_lines, nv_truth=nv_truth_lines)
    for name, lines in files.items():
        with open(os.path.join(args.out, name + ".txt"), "w") as handle:
            handle.write("\n".join(lines) + ("\n" if lines else ""))
    with open(os.path.join(args.out, "x1.hex"), "w") as handle:
        handle.write("".join("%x\n" % code for code in tables.x1))
    with open(os.path.join(args.out, "x2.hex"), "w") as handle:
        handle.write("".join("%08x\n" % sum(int(tables.x2[16 * w + j]) << (2 * j) for j in range(16)) for w in range(256)))
    with open(os.path.join(args.out, "pn.hex"), "w") as handle:
        handle.write("".join("%08x\n" % sum(int(tables.pilot_pn[32 * w + j]) << j for j in range(32)) for w in range(128)))
    with open(os.path.join(args.out, "pat.hex"), "w") as handle:
        handle.write("".join("%02x\n" % entry for entry in tables.pattern))
    words_by_set = {table_set: v_words for table_set, v_words in v_sets.values()}
    for table_set in (0, 1):
        v_words = words_by_set.get(table_set, [])
        with open(os.path.join(args.out, "v%d.hex" % table_set), "w") as handle:
            handle.write("".join("%010x\n" % (v_words[p] if p < len(v_words) else 0) for p in range(1024)))


if __name__ == "__main__":
    main()
