#!/usr/bin/env python3
"""Derotator vectors: windows of random bursts with their frequency steps, expected from the reference model."""
import os
import random
import sys

import numpy as np

from mchmodel import defs
from mchmodel.fixed import derot

BURSTS = 8
MASK32 = 0xFFFFFFFF


def tag_word(ctx, kind, last, nlog2):
    return (ctx << defs.MCH_TAG_CTX_LSB) | (kind << defs.MCH_TAG_KIND_LSB) | \
        (last << defs.MCH_TAG_LAST_BIT) | (nlog2 << defs.MCH_TAG_NLOG2_LSB)


def main():
    out = sys.argv[1]
    rng = random.Random(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    os.makedirs(out, exist_ok=True)
    contexts = []
    with open(os.path.join(out, "ctx.txt"), "w") as ctx_file:
        for ctx in range(defs.MCH_CTX_NUM):
            nlog2 = 8 + (ctx % 2)
            doppler = rng.getrandbits(32)
            ramp = rng.randint(-3000, 3000) & MASK32 if ctx < 4 else rng.getrandbits(32)
            frac = rng.getrandbits(16)
            contexts.append((nlog2, doppler, ramp, frac))
            ctx_file.write(f"{nlog2:x} {doppler:08x} {ramp:08x} {frac:04x}\n")
    with open(os.path.join(out, "beats.txt"), "w") as beats, \
            open(os.path.join(out, "expect.txt"), "w") as expect:
        for burst in range(BURSTS):
            ctx = rng.randrange(defs.MCH_CTX_NUM)
            nlog2, doppler, ramp, frac = contexts[ctx]
            n = 1 << nlog2
            nco = derot.Derotator(doppler, ramp, frac, nlog2)
            start = [rng.randint(-60, 60), (1 << 25) - 6 * n - 100, -(1 << 25) + 3,
                     rng.randrange(1 << 24)][burst % 4]
            rel = start
            windows = rng.randint(3, 6)
            for window in range(windows):
                kind = 0 if window == 0 else (1 if window == 1 else 2)
                last = 1 if window == windows - 1 else 0
                samples = np.array([[[rng.randint(-2048, 2047), rng.randint(-2048, 2047)]
                                     for _ in range(n)] for _ in range(defs.MCH_CHAINS)])
                # the window's step rides on its beats and counts from its first beat; later beats
                # carry other values, which the derotator must ignore, and so must a SHORT window
                step = 0 if rng.random() < 0.4 else rng.choice([1, -1]) * rng.randint(1, 200000)
                if kind != 0 and step != 0:
                    nco.correct(step & MASK32)
                rotated, epoch = nco.window(samples, rel)
                tag = tag_word(ctx, kind, last, nlog2)
                for beat in range(n):
                    data = 0
                    for chain in range(defs.MCH_CHAINS):
                        i_part, q_part = samples[chain, beat]
                        data |= ((int(i_part) & 0xFFF) | ((int(q_part) & 0xFFF) << 12)) << (24 * chain)
                    freq = step & MASK32 if beat == 0 else rng.getrandbits(32)
                    beats.write(f"B {(rel + beat) & MASK32:08x} {int(beat == 0)} {int(beat == n - 1)} "
                                f"{tag:010x} {data:024x} {freq:08x}\n")
                    word = 0
                    for chain in range(defs.MCH_CHAINS):
                        i_part, q_part = rotated[chain, beat]
                        word |= ((int(i_part) & 0xFFFF) | ((int(q_part) & 0xFFFF) << 16)) << (32 * chain)
                    out_tag = tag | (epoch << defs.MCH_TAG_EPOCH_LSB)
                    expect.write(f"{word:032x} {int(beat == 0)} {int(beat == n - 1)} {out_tag:010x}\n")
                rel += n + rng.randint(16, 80)
            # an idle gap between bursts
            beats.write("G\n")


if __name__ == "__main__":
    main()
