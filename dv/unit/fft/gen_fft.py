#!/usr/bin/env python3
"""FFT unit vectors: input beats and the reference model's output beats."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from mchmodel import defs  # noqa: E402
from mchmodel.fixed import fft as fixed_fft  # noqa: E402

CHAINS = defs.MCH_CHAINS
WIDTH = defs.MCH_FFT_W
FULL = (1 << (WIDTH - 1)) - 1


def symbol_samples(rng, style, n):
    """One symbol for every chain as int (chains, n, 2)."""
    if style == "mixed":
        style = rng.choice(["noise", "loud", "full", "tone", "small"])
    if style == "noise":
        data = rng.normal(0, 4000, (CHAINS, n, 2))
    elif style == "loud":
        data = rng.normal(0, 12000, (CHAINS, n, 2))
    elif style == "full":
        data = rng.integers(-FULL - 1, FULL + 1, (CHAINS, n, 2))
    elif style == "tone":
        bins = rng.integers(0, n, CHAINS)
        level = rng.uniform(500, FULL, CHAINS)
        phase = 2 * np.pi * np.outer(bins, np.arange(n)) / n
        data = np.stack([np.cos(phase), np.sin(phase)], axis=-1) * level[:, None, None]
    else:
        data = rng.integers(-8, 9, (CHAINS, n, 2))
    return np.clip(np.round(data), -FULL - 1, FULL).astype(np.int64)


def pack_data(chains):
    """chains: int (CHAINS, 2) of {I, Q} -> integer of the {Q, I} words, chain c at c*32."""
    word = 0
    mask = (1 << WIDTH) - 1
    for chain in range(CHAINS):
        i_part = int(chains[chain, 0]) & mask
        q_part = int(chains[chain, 1]) & mask
        word |= ((q_part << WIDTH) | i_part) << (chain * 2 * WIDTH)
    return word


def random_tag(rng, nlog2):
    tag = int(rng.integers(0, 1 << 30)) | (int(rng.integers(0, 1 << 30)) << 30)
    tag &= (1 << defs.MCH_TAG_W) - 1
    field = ((1 << defs.MCH_NLOG2_W) - 1) << defs.MCH_TAG_NLOG2_LSB
    return (tag & ~field) | (nlog2 << defs.MCH_TAG_NLOG2_LSB)


BAD = 1 << defs.MCH_TAG_BAD_BIT
LAST = 1 << defs.MCH_TAG_LAST_BIT


def mid_window_tags(rng, tag, sent):
    """Per-beat tags of a window whose BAD and LAST are clear at its first beat.

    Half of them set both bits from a random beat to the end, as the burst buffer does on
    an overflow. The others pulse each bit on one beat, and every other field changes after
    the first beat, which must not reach the output.
    """
    tag &= ~(BAD | LAST)
    if rng.random() < 0.5:
        rise = int(rng.integers(1, sent))
        return [tag if position < rise else tag | BAD | LAST for position in range(sent)]
    other = int(rng.integers(0, 1 << 30)) | (int(rng.integers(0, 1 << 30)) << 30)
    other &= ((1 << defs.MCH_TAG_W) - 1) & ~(BAD | LAST)
    bad_at = int(rng.integers(1, sent))
    last_at = int(rng.integers(1, sent))
    tags = [tag]
    for position in range(1, sent):
        value = other
        if position == bad_at:
            value |= BAD
        if position == last_at:
            value |= LAST
        tags.append(value)
    return tags


def window_tag(beat_tags):
    """Expected output tag: the first beat's fields, BAD and LAST ORed over every beat."""
    tag = beat_tags[0]
    for value in beat_tags:
        tag |= value & (BAD | LAST)
    return tag


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sizes", default="12,11,10,9,8",
                        help="comma-separated log2 sizes, or 'random:COUNT'")
    parser.add_argument("--style", default="noise")
    parser.add_argument("--short", type=float, default=0.0,
                        help="probability that a window ends early (padded with zeros)")
    parser.add_argument("--bad-mid", type=float, default=0.0,
                        help="probability that BAD and LAST rise after a window's first beat")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    if args.sizes.startswith("random:"):
        sizes = [int(v) for v in rng.integers(8, 13, int(args.sizes.split(":")[1]))]
    else:
        sizes = [int(v) for v in args.sizes.split(",")]

    data_w = CHAINS * 2 * WIDTH
    tag_w = defs.MCH_TAG_W
    inputs = []
    expected = []
    for nlog2 in sizes:
        n = 1 << nlog2
        samples = symbol_samples(rng, args.style, n)
        sent = n
        if args.short and rng.random() < args.short:
            sent = int(rng.integers(1, n))
            samples[:, sent:, :] = 0
        tag = random_tag(rng, nlog2)
        beat_tags = [tag] * sent
        if args.bad_mid and sent > 2 and rng.random() < args.bad_mid:
            beat_tags = mid_window_tags(rng, tag, sent)
        for position in range(sent):
            first = 1 if position == 0 else 0
            last = 1 if position == sent - 1 else 0
            word = pack_data(samples[:, position, :])
            beat_tag = beat_tags[position]
            inputs.append((((last << 1) | first) << (tag_w + data_w)) | (beat_tag << data_w) | word)
        tag = window_tag(beat_tags)
        out = fixed_fft.fft(samples, nlog2)
        bins = fixed_fft.output_bins(nlog2)
        for position in range(n):
            first = 1 if position == 0 else 0
            last = 1 if position == n - 1 else 0
            word = pack_data(out[:, position, :])
            head = (((last << 1) | first) << defs.MCH_BIN_W) | int(bins[position])
            expected.append((head << (tag_w + data_w)) | (tag << data_w) | word)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "fft_in.hex"), "w") as handle:
        handle.write("\n".join(f"{value:x}" for value in inputs) + "\n")
    with open(os.path.join(args.out, "fft_exp.hex"), "w") as handle:
        handle.write("\n".join(f"{value:x}" for value in expected) + "\n")
    with open(os.path.join(args.out, "fft_count.txt"), "w") as handle:
        handle.write(f"{len(inputs)} {len(expected)}\n")
    print(f"{len(sizes)} symbols, {len(inputs)} input beats, {len(expected)} output beats")


if __name__ == "__main__":
    main()
