#!/usr/bin/env python3
"""Derotator vectors: windows of random bursts and corrections, expected from the reference model."""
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
                rotated, epoch = nco.window(samples, rel)
                tag = tag_word(ctx, kind, last, nlog2)
                # corrections sent in the middle of the window count for the next one
                corrections = {}
                for _ in range(rng.choice([0, 1, 1, 2, 3])):
                    beat = rng.randrange(8, n - 8)
                    own = rng.random() < 0.8
                    target = ctx if own else (ctx + rng.randint(1, 7)) % defs.MCH_CTX_NUM
                    step = rng.randint(-200000, 200000) & MASK32
                    corrections[beat] = (target, step)
                for beat in range(n):
                    data = 0
                    for chain in range(defs.MCH_CHAINS):
                        i_part, q_part = samples[chain, beat]
                        data |= ((int(i_part) & 0xFFF) | ((int(q_part) & 0xFFF) << 12)) << (24 * chain)
                    target, step = corrections.get(beat, (0, 0))
                    valid = 1 if beat in corrections else 0
                    beats.write(f"B {(rel + beat) & MASK32:08x} {int(beat == 0)} {int(beat == n - 1)} "
                                f"{tag:010x} {data:024x} {valid} {target} {step:08x}\n")
                    word = 0
                    for chain in range(defs.MCH_CHAINS):
                        i_part, q_part = rotated[chain, beat]
                        word |= ((int(i_part) & 0xFFFF) | ((int(q_part) & 0xFFFF) << 16)) << (32 * chain)
                    out_tag = tag | (epoch << defs.MCH_TAG_EPOCH_LSB)
                    expect.write(f"{word:032x} {int(beat == 0)} {int(beat == n - 1)} {out_tag:010x}\n")
                for target, step in corrections.values():
                    if target == ctx:
                        nco.correct(step)
                rel += n + rng.randint(16, 80)
            # a late correction for the finished burst is dropped
            beats.write(f"G {ctx} {rng.getrandbits(32):08x}\n")


if __name__ == "__main__":
    main()
