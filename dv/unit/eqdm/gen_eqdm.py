#!/usr/bin/env python3
"""Random bursts for the last-stage testbenches, with the expected beats of both builds and the done pulses."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import eqdm_ref  # noqa: E402
from mchmodel import constellation, defs  # noqa: E402
from mchmodel.fixed import eqdm as model_eqdm  # noqa: E402

D = defs.load()
CHAINS = D["MCH_CHAINS"]
TAG_W = D["MCH_TAG_W"]
CLASS_NULL, CLASS_DATA, CLASS_PILOT = D["MCH_CLASS_NULL"], D["MCH_CLASS_DATA"], D["MCH_CLASS_PILOT"]


def tag_word(ctx, sym, last, bad, shift, epoch, nlog2):
    word = ctx << D["MCH_TAG_CTX_LSB"]
    word |= D["MCH_KIND_DATA"] << D["MCH_TAG_KIND_LSB"]
    word |= sym << D["MCH_TAG_SYM_LSB"]
    word |= last << D["MCH_TAG_LAST_BIT"]
    word |= bad << D["MCH_TAG_BAD_BIT"]
    word |= shift << D["MCH_TAG_SHIFT_LSB"]
    word |= epoch << D["MCH_TAG_EPOCH_LSB"]
    word |= nlog2 << D["MCH_TAG_NLOG2_LSB"]
    return word


def complex_words(values):
    """(chains, 2) int array to the packed {Q, I} word of all chains."""
    word = 0
    for c in range(CHAINS):
        word |= (int(values[c, 0]) & 0xFFFF) << (32 * c)
        word |= (int(values[c, 1]) & 0xFFFF) << (32 * c + 16)
    return word


def quantize(z, limit=32767):
    return np.stack([np.clip(np.round(z.real), -limit - 1, limit), np.clip(np.round(z.imag), -limit - 1, limit)],
                    -1).astype(np.int64)


def make_burst(rng, args, burst_index):
    mod = int(rng.choice(args.mods))
    mask = int(rng.integers(1, 16)) if args.random_mask else 15
    ls = int(rng.choice(args.scales))
    ctx = burst_index % 8
    nsym = int(rng.integers(1, args.max_symbols + 1))
    bins = int(rng.integers(6, args.max_bins + 1))
    amplitude = float(rng.choice([600.0, 3000.0, 12000.0]))
    if args.noise == "equal":
        nv = np.full(CHAINS, int(rng.integers(1, 400)))
    elif args.noise == "spread":
        nv = rng.integers(1, 4000, CHAINS)
        nv[rng.integers(0, CHAINS)] = int(rng.integers(1, 20))
    else:
        nv = np.array([int(v) for v in rng.choice([0, 1, 7, 300, 65535, 40000], CHAINS)])
    bad_end = rng.random() < args.bad
    bad_after = int(rng.integers(0, nsym + 1)) if bad_end else nsym
    points, bits = constellation.all_points(mod)
    beats = []
    for j in range(bad_after):
        classes = rng.choice([CLASS_NULL, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_PILOT], bins)
        if not np.any(classes == CLASS_DATA):
            classes[rng.integers(0, bins)] = CLASS_DATA
        h = (rng.normal(size=(CHAINS, bins)) + 1j * rng.normal(size=(CHAINS, bins))) * amplitude
        if args.style == "extreme":
            h = h * 8
        x = points[rng.integers(0, len(points), bins)]
        sigma = np.sqrt(np.maximum(nv, 1) * 256.0 / 2)[:, None]
        y = h * x[None, :] + (rng.normal(size=(CHAINS, bins)) + 1j * rng.normal(size=(CHAINS, bins))) * sigma
        yq = quantize(y)
        hq = quantize(h)
        last = 1 if (j == nsym - 1 and not bad_end) else 0
        for b in range(bins):
            beats.append(dict(y=yq[:, b], h=hq[:, b], nv=nv, cls=int(classes[b]), first=int(b == 0),
                              last=int(b == bins - 1), tag=tag_word(ctx, j, last, 0, 0, 0, 8)))
    if bad_end:
        zero = np.zeros((CHAINS, 2), dtype=np.int64)
        beats.append(dict(y=zero, h=zero, nv=nv, cls=CLASS_NULL, first=1, last=1,
                          tag=tag_word(ctx, bad_after, 1, 1, 0, 0, 8)))
    return dict(ctx=ctx, mod=mod, mask=mask, ls=ls, nv=nv, beats=beats, bad=bad_end, good_symbols=bad_after)


def expected(burst):
    """Beats and done pulse of one burst, from the framing rules of the unit document."""
    data = [b for b in burst["beats"] if b["cls"] == CLASS_DATA and not (b["tag"] >> D["MCH_TAG_BAD_BIT"]) & 1]
    out = []
    if data:
        y = np.stack([b["y"] for b in data], axis=1)
        h = np.stack([b["h"] for b in data], axis=1)
        llr = eqdm_ref.llrs(y, h, burst["nv"], burst["mask"], burst["mod"], burst["ls"])
        # the reference model and this transcription of the unit document must agree
        model = model_eqdm.llrs(y, h, burst["nv"], burst["mask"], burst["mod"], burst["ls"])
        if not np.array_equal(np.asarray(model), llr):
            sys.exit("the reference model and the document transcription disagree")
    pending = False
    first_out = True
    k = 0
    for b in burst["beats"]:
        if (b["tag"] >> D["MCH_TAG_BAD_BIT"]) & 1:
            break
        if b["first"]:
            pending = True
        if b["cls"] == CLASS_DATA:
            user = (1 if first_out else 0) | (2 if pending else 0)
            out.append([0, user, eqdm_ref.pack(llr[k])])
            k += 1
            pending = False
            first_out = False
    if burst["bad"]:
        if out:
            out.append([1, 4, 0])
    elif out:
        out[-1][0] = 1
    return out, (burst["ctx"], burst["good_symbols"])


def expected_symout(burst):
    """Beats and done pulse of one burst at the sync-only formatter, from its unit document."""
    out = []
    pending = False
    for b in burst["beats"]:
        if (b["tag"] >> D["MCH_TAG_BAD_BIT"]) & 1:
            break
        if b["first"]:
            pending = True
        if b["cls"] == CLASS_DATA:
            if not out:
                header = 0
                for c in range(CHAINS):
                    if (burst["mask"] >> c) & 1:
                        header |= int(b["nv"][c]) << (16 * c)
                out.append([0, 0x09, header])
            word = 0
            for c in range(CHAINS):
                if (burst["mask"] >> c) & 1:
                    word |= (int(b["y"][c, 0]) & 0xFFFF) << (64 * c)
                    word |= (int(b["y"][c, 1]) & 0xFFFF) << (64 * c + 16)
                    word |= (int(b["h"][c, 0]) & 0xFFFF) << (64 * c + 32)
                    word |= (int(b["h"][c, 1]) & 0xFFFF) << (64 * c + 48)
            out.append([0, 2 if pending else 0, word])
            pending = False
    if burst["bad"]:
        if out:
            out.append([1, 4, 0])
    elif out:
        out[-1][0] = 1
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=12)
    parser.add_argument("--mods", default="0,1,2,3")
    parser.add_argument("--scales", default="1,4,16,64,256,1024")
    parser.add_argument("--noise", default="spread", choices=["equal", "spread", "extreme"])
    parser.add_argument("--style", default="normal", choices=["normal", "extreme"])
    parser.add_argument("--random-mask", action="store_true")
    parser.add_argument("--bad", type=float, default=0.0)
    parser.add_argument("--max-symbols", type=int, default=3)
    parser.add_argument("--max-bins", type=int, default=40)
    args = parser.parse_args()
    args.mods = [int(v) for v in args.mods.split(",")]
    args.scales = [int(v) for v in args.scales.split(",")]
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    in_lines, exp_lines, done_lines, starts, sym_lines = [], [], [], [], []
    for index in range(args.bursts):
        burst = make_burst(rng, args, index)
        starts.append(f"{len(in_lines)} {len(exp_lines)} {len(done_lines)} {len(sym_lines)}")
        for b in burst["beats"]:
            nv_word = 0
            for c in range(CHAINS):
                nv_word |= int(b["nv"][c]) << (16 * c)
            word = b["cls"]
            word = (word << 1) | b["first"]
            word = (word << 1) | b["last"]
            word = (word << 4) | burst["mask"]
            word = (word << 2) | burst["mod"]
            word = (word << 16) | burst["ls"]
            word = (word << TAG_W) | b["tag"]
            word = (word << 64) | nv_word
            word = (word << 128) | complex_words(b["h"])
            word = (word << 128) | complex_words(b["y"])
            in_lines.append(f"{word:097x}")
        beats, done = expected(burst)
        for last, user, data in beats:
            exp_lines.append(f"{(last << 56) | (user << 48) | data:015x}")
        done_lines.append(f"{(done[0] << 12) | done[1]:04x}")
        for last, user, data in expected_symout(burst):
            sym_lines.append(f"{(last << 264) | (user << 256) | data:067x}")
    for name, lines in (("eq_in.hex", in_lines), ("eq_exp.hex", exp_lines), ("eq_done.hex", done_lines),
                        ("sym_exp.hex", sym_lines)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "eq_bursts.txt"), "w") as handle:
        handle.write("\n".join(starts) + "\n")
    with open(os.path.join(args.out, "eq_count.txt"), "w") as handle:
        handle.write(f"{len(in_lines)} {len(exp_lines)} {len(done_lines)} {len(sym_lines)}\n")


if __name__ == "__main__":
    main()
