#!/usr/bin/env python3
"""Bursts for the bit-exact tracking testbench, with the reference model's corrected bins and loop outputs."""
import argparse
import inspect
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mchmodel import defs  # noqa: E402
from mchmodel.fixed import track  # noqa: E402

D = defs.load()
CHAINS = D["MCH_CHAINS"]


def tag_word(ctx, kind, sym, last, shift, epoch, nlog2):
    word = ctx << D["MCH_TAG_CTX_LSB"]
    word |= kind << D["MCH_TAG_KIND_LSB"]
    word |= sym << D["MCH_TAG_SYM_LSB"]
    word |= last << D["MCH_TAG_LAST_BIT"]
    word |= (shift & 0xFFF) << D["MCH_TAG_SHIFT_LSB"]
    word |= epoch << D["MCH_TAG_EPOCH_LSB"]
    word |= nlog2 << D["MCH_TAG_NLOG2_LSB"]
    return word


def pack(values):
    """(chains, 2) int to {Q, I} per chain."""
    word = 0
    for c in range(CHAINS):
        word |= (int(values[c, 0]) & 0xFFFF) << (32 * c)
        word |= (int(values[c, 1]) & 0xFFFF) << (32 * c + 16)
    return word


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def run_burst(args, rng, ctx, nlog2, used, pspace, pper, cp, mask, loop_word, hyst_word, g, cell_h, pattern,
              pn_bits, lines):
    """Data symbols of one burst through the model; returns the loop state, window errors and snapshots."""
    n = 1 << nlog2
    k = track.signed_bins(nlog2)
    state = track.LoopState()
    drift_history = []
    errors = []
    snaps = []
    theta = rng.uniform(-3, 3)
    tau = rng.uniform(-0.3, 0.3)
    shift = args.shift
    fine_from = D[f"MCH_FB_DELAY_{1 << nlog2}"] - 1
    takes_sym = "symbol" in inspect.signature(track.loop_update).parameters
    if args.fine_shift is not None and not takes_sym:
        sys.exit("the model's loop_update has no symbol index, so it cannot place the fine-timing shift")
    for j in range(args.nsym):
        if args.fine_shift is not None:
            # the burst buffer applies the fine-timing shift from data symbol D - 1 on
            shift = args.shift + (args.fine_shift if j >= fine_from else 0)
        h_bins = cell_h[:, np.arange(n) // pspace] * np.exp(1j * args.channel_step * j)
        h_int = np.stack([np.round(h_bins.real), np.round(h_bins.imag)], -1).astype(np.int64)
        snaps.append([pack(h_int[:, m * pspace if m * pspace < n else n - 1]) for m in range(cell_h.shape[1])])

        last = 1 if j == args.nsym - 1 else 0
        offset = track.lattice_offset(pattern, pper, pspace, j)
        classes = track.lattice(nlog2, used, pspace, pattern, pper, j)
        points = (rng.choice([-1, 1], n) + 1j * rng.choice([-1, 1], n)) / np.sqrt(2)
        points = np.where(classes == 2, (1 - 2 * pn_bits[np.arange(n)]) * np.sqrt(2), points)
        points = np.where(classes == 0, 0, points)
        theta += rng.uniform(-0.2, 0.2)
        tau += args.tau_step
        ramp = np.exp(1j * (theta + 2 * np.pi * k * (shift - tau) / n))
        noise = (rng.normal(size=(CHAINS, n)) + 1j * rng.normal(size=(CHAINS, n))) * 3000 * 10 ** (-args.snr / 20)
        y = h_bins * points[None, :] * ramp[None, :] + noise
        received = np.stack([np.clip(np.round(y.real), -32768, 32767), np.clip(np.round(y.imag), -32768, 32767)],
                            -1).astype(np.int64)

        drift_used = drift_history[j - 2] if j >= 2 else 0
        slope = track.predicted_slope(drift_used, shift, nlog2)
        th, total, r_m = track.pilot_estimate(received, h_int, classes, pn_bits[:n], nlog2, used, mask, slope,
                                              pspace, offset)
        corrected = track.correct(received, th, total, nlog2)
        extra = {"symbol": j} if takes_sym else {}
        frequency, request = track.loop_update(state, th, r_m, drift_used, 0, shift & 0xFFF, nlog2, cp, g,
                                               loop_word, hyst_word, **extra)
        drift_history.append(state.predicted)
        errors.append(state.drift - 256 * shift)
        if frequency is not None:
            lines["freq"].append(f"{ctx} {frequency & 0xFFFFFFFF:08x}")
        if request is not None:
            lines["slip"].append(f"{ctx} {request & 3}")

        tag = tag_word(ctx, D["MCH_KIND_DATA"], j, last, shift, 0, nlog2)
        for i in range(n):
            b = bit_reverse(i, nlog2)
            bin_n = (b - 4 * g) % n
            lines["in"].append(f"{int(i == 0)} {int(i == n - 1)} {b:03x} {tag:011x} {pack(received[:, bin_n]):032x}")
        for bin_n in range(n):
            lines["nat"].append(f"{int(bin_n == 0)} {int(bin_n == n - 1)} {bin_n:03x} {tag:011x} "
                                f"{pack(received[:, bin_n]):032x}")
            lines["exp"].append(f"{int(classes[bin_n])} {pack(corrected[:, bin_n]):032x}")
    return state, errors, snaps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=2)
    parser.add_argument("--nlog2", type=int, default=8)
    parser.add_argument("--nsym", type=int, default=6)
    parser.add_argument("--shift", type=int, default=0, help="window shift of the data symbols")
    parser.add_argument("--tau-step", type=float, default=0.05)
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--channel-step", type=float, default=0.0,
                        help="phase turn of the channel (radians) from one data symbol to the next, so that "
                             "every symbol has a snapshot of its own (snap<burst>_<symbol>.hex)")
    parser.add_argument("--fine-shift", type=int, default=None,
                        help="fine-timing shift added to the window shift from data symbol D - 1 on")
    parser.add_argument("--stuff-edge", action="store_true",
                        help="set each burst's hysteresis so that its lowest window error sits exactly at "
                             "the stuff threshold")
    parser.add_argument("--same-slot", action="store_true",
                        help="every burst in context slot 1, each with a used-bin count, pilot spacing and "
                             "pattern period other than the previous burst's, so that a stale copy shows")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    nlog2 = args.nlog2
    n = 1 << nlog2

    pattern = rng.integers(0, 32, 16)
    pn_bits = rng.integers(0, 2, 4096)
    pn_words = [int(sum(int(pn_bits[32 * w + j]) << j for j in range(32))) for w in range(128)]

    lines = {name: [] for name in ("in", "nat", "exp", "freq", "slip", "res", "ctx")}
    previous = None
    for burst in range(args.bursts):
        ctx = 1 if args.same_slot else (2 * burst + 1) % D["MCH_CTX_NUM"]
        used = 2 * int(rng.integers(n // 4, n // 2 - 4))
        pspace = int(rng.integers(8, 33))
        pper = int(rng.integers(1, 17))
        if args.same_slot and previous is not None:
            if pspace == previous[1]:
                pspace = 8 + (pspace - 8 + 1 + int(rng.integers(0, 24))) % 25
            if used == previous[0]:
                used = used - 2 if used > n // 2 else used + 2
            if pper == previous[2]:
                pper = pper % 16 + 1
        previous = (used, pspace, pper)
        cp = 8 * int(rng.integers(2, n // 32 + 1))
        mask = int(rng.integers(1, 16))
        loop_word = int(rng.integers(0, 7)) | (int(rng.integers(0, 7)) << 8) | (int(rng.integers(0, 8)) << 12)
        hyst_word = int(rng.integers(0, 64))
        g = int(rng.integers(-9, 10))

        # channel: constant within each lattice cell, so one snapshot serves every offset
        cells = (n + pspace - 1) // pspace
        cell_h = (rng.normal(size=(CHAINS, cells)) + 1j * rng.normal(size=(CHAINS, cells))) * 3000

        # The window error does not depend on the hysteresis, so a first pass finds the errors and a
        # second one from the same random state runs with the hysteresis that meets the lowest of them.
        if args.stuff_edge:
            start_state = rng.bit_generator.state
            _, errors, _ = run_burst(args, rng, ctx, nlog2, used, pspace, pper, cp, mask, loop_word, hyst_word, g,
                                     cell_h, pattern, pn_bits, {name: [] for name in lines})
            hyst_word = -min(errors) - 128
            if not 0 <= hyst_word <= 255:
                sys.exit(f"burst {burst}: a lowest window error of {min(errors)} needs a hysteresis outside 0 to 255")
            rng.bit_generator.state = start_state
        lines["ctx"].append(f"{ctx} {used} {pspace} {pper} {cp} {mask} {loop_word} {hyst_word} {g}")
        state, _, snaps = run_burst(args, rng, ctx, nlog2, used, pspace, pper, cp, mask, loop_word, hyst_word, g,
                                    cell_h, pattern, pn_bits, lines)
        lines["res"].append(f"{ctx} {state.slips} {state.stuffs}")
        with open(os.path.join(args.out, f"snap{burst}.hex"), "w") as handle:
            handle.write("\n".join(f"{w:032x}" for w in snaps[0]) + "\n")
        for j, snap in enumerate(snaps):
            with open(os.path.join(args.out, f"snap{burst}_{j}.hex"), "w") as handle:
                handle.write("\n".join(f"{w:032x}" for w in snap) + "\n")

    with open(os.path.join(args.out, "tables.hex"), "w") as handle:
        handle.write("\n".join(f"{w:08x}" for w in pn_words) + "\n")
        handle.write("\n".join(f"{int(p):02x}" for p in pattern) + "\n")
    for name, content in lines.items():
        with open(os.path.join(args.out, f"{name}.txt"), "w") as handle:
            handle.write("\n".join(content) + ("\n" if content else ""))
    with open(os.path.join(args.out, "count.txt"), "w") as handle:
        handle.write(f"{args.bursts} {args.nsym} {nlog2} {len(lines['freq'])} {len(lines['slip'])}\n")


if __name__ == "__main__":
    main()
