#!/usr/bin/env python3
"""Scenarios of the target measurements, and the long runs of them outside CI.

  targets.py case KIND BURSTS FILE                       write a scenario file
  targets.py run KIND [--bursts 1000] [--chunk C]        generate, simulate and print the figures
                      [--gap SAMPLES]                    with that many samples between the bursts
  targets.py run back_to_back --bursts 100               random bursts one CP apart, both builds
  targets.py sum KIND [--build DIR]                      the figures over the chunks that finished
"""
import argparse
import json
import math
import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# kind: numerology, SNR, chains, targets checked by the bench (t timing, g integer step, f fractional error),
# and the bursts per chunk that the published figures were measured in
KINDS = {
    "timing_4ch": dict(nlog2=10, cp=128, used=800, chains=15, snr_db=0.0, pairs=1, targets="t", chunk=100),
    "timing_1ch_k5": dict(nlog2=10, cp=128, used=800, chains=1, snr_db=-3.0, pairs=5, space=2, targets="t",
                          chunk=25),
    "offset_1ch": dict(nlog2=10, cp=128, used=800, chains=1, snr_db=-3.0, pairs=1, targets="gf", chunk=25),
    # make targets runs the EVM kinds on their own lines, so "run all" leaves them out
    "evm": dict(nlog2=10, cp=128, used=800, chains=1, snr_db=30.0, pairs=1, targets="e", mod=3, ndata=6,
                taps="3tap", ppm=20.0, in_all=False, chunk=20),
    # 90 data symbols drift 2.07 samples at 20 ppm
    "evm_long": dict(nlog2=10, cp=128, used=800, chains=1, snr_db=30.0, pairs=1, targets="e", mod=3, ndata=90,
                     taps="3tap", ppm=20.0, in_all=False, chunk=20),
    # the burst right after the opening: every other window opens late and has its burst 3 positions after
    # the opening, and the rest are armed just in time with their burst 3 positions after start
    "timing_4ch_open": dict(nlog2=10, cp=128, used=800, chains=15, snr_db=0.0, pairs=1, targets="t", chunk=25,
                            windows=("late", "just")),
    "timing_1ch_k5_open": dict(nlog2=10, cp=128, used=800, chains=1, snr_db=-3.0, pairs=5, space=2, targets="t",
                               chunk=25, windows=("late", "just")),
    "offset_1ch_open": dict(nlog2=10, cp=128, used=800, chains=1, snr_db=-3.0, pairs=1, targets="tg", chunk=25,
                            windows=("late", "just")),
    # N = 256 with a lead of 300: the burst 3 positions before the window's last one, or after a late opening
    # no timing target is stated at N = 256, where the floating-point model itself misses the CP in one burst of ten
    "timing_1ch_n256_open": dict(nlog2=8, cp=32, used=200, chains=1, snr_db=-3.0, pairs=1, targets="g", chunk=25,
                                 windows=("end", "late")),
}

# the opening windows: samples of noise ahead of the first burst, between two bursts, and the window length
OPEN_LEAD = 9000
OPEN_GAP = 2048
OPEN_WIN = 256
# positions from the earliest opening E = T + N + CP + 64 to the window start: a late window starts 200
# before E, and an on-time one near the window's end has a lead of 300
LATE_START = -200
END_LEAD = 300
# arming lead of a window armed just in time, drawn at the latest arm time of the offer's range
JUST_LEAD = (4, 100)
# the model takes T = offered sample - 3, and T up to 4 samples after the offered one (model README, offer)
OFFER_ARM = -3
OFFER_ARM_LATEST = 4
# positions from the window's opening or start to the burst, and from the burst to the window's last one
AFTER_OPENING = 3

# random back-to-back bursts one CP apart, checked bit for bit by the continuous test (dv/tb/continuous.py)
BACK_TO_BACK = "back_to_back"


def scenario(kind, bursts, seed, gap=None):
    spec = KINDS[kind]
    draw = random.Random(seed)
    entries = []
    for _ in range(bursts):
        entry = dict(nlog2=spec["nlog2"], cp=spec["cp"], used=spec["used"], chains=spec["chains"],
                     snr_db=spec["snr_db"], pairs=spec["pairs"], ndata=spec.get("ndata", 1), mod=spec.get("mod", 0),
                     offset=round(draw.uniform(-34.0, 34.0), 4))
        for key in ("taps", "ppm"):
            if key in spec:
                entry[key] = spec[key]
        if "space" in spec:
            entry["space"] = spec["space"]
        if "windows" in spec:
            entry.update(opening_window(spec, spec["windows"][len(entries) % len(spec["windows"])], draw))
        if gap is not None:
            entry["gap"] = gap
        entries.append(entry)
    # every acquisition register keeps its reset value; a kind may set others (the tracking loop)
    result = dict(seed=seed, tables_seed=7, registers=dict(spec.get("registers", {})), bursts=entries)
    if "windows" in spec:
        # The arming cycle of an offered window is known only to a few samples, and so would be the DC
        # snapshot, which the model follows only where the DC loop stands still, so DC removal is off.
        result.update(cond_ctrl=OPEN_COND_CTRL, lead=OPEN_LEAD)
    return result


# conditioner CTRL with DC removal off and every other field at its reset value
OPEN_COND_CTRL = 0x4008


def opening_window(spec, window, draw):
    """Window start (as early, positions from start to the burst) and offer of one opening-window burst."""
    n = 1 << spec["nlog2"]
    warm = n + spec["cp"] + 64
    entry = dict(win=OPEN_WIN, gap=OPEN_GAP, arming_free=True)
    if window == "late":
        # E = d - 3 at the nominal arm time, start = E - 200
        entry.update(early=AFTER_OPENING - LATE_START, offer=warm + OFFER_ARM + LATE_START)
    elif window == "just":
        # start = E + lead at the latest arm time, burst 3 positions after start
        lead = draw.randint(*JUST_LEAD)
        entry.update(early=AFTER_OPENING, offer=warm + OFFER_ARM_LATEST + lead, just_in_time=True)
    else:
        # on time with a lead of 300, burst 3 positions before start + W - 1
        entry.update(early=OPEN_WIN - 1 - AFTER_OPENING, offer=warm + OFFER_ARM + END_LEAD)
    return entry


def run_chunk(kind, bursts, seed, build_dir, gap=None):
    """One scenario of `bursts` bursts; returns the bench's counts, or None when the run broke."""
    out = os.path.join(build_dir, f"{kind}_{bursts}_{seed}")
    os.makedirs(out, exist_ok=True)
    path = os.path.join(out, "scenario.json")
    with open(path, "w") as handle:
        json.dump(scenario(kind, bursts, seed, gap), handle, indent=1)
    build = "sync" if kind.startswith("evm") else "rx"
    # the floating twin costs as much as the bit-true model, so it runs only where a target compares with it
    float_reference = any(letter in KINDS[kind]["targets"] for letter in "fe")
    prepare = [sys.executable, os.path.join(ROOT, "dv", "tb", "prepare.py"), out, path, "--build", build]
    if float_reference:
        prepare.append("--float-reference")
    with open(os.path.join(out, "prepare.log"), "w") as log:
        if subprocess.run(prepare, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            print(f"{kind} seed {seed}: vector generation failed, log {out}/prepare.log")
            return None
    sim = os.path.join(ROOT, os.environ.get("MCH_SIM", "tools/sim.sh"))
    samples = int(re.search(r"samples=(\d+)", open(os.path.join(out, "vectors", "meta.txt")).read()).group(1))
    watchdog = max(40000 * bursts, 3 * samples) + 200000
    command = [sim, out, f"dv/tb/tb_{build}.f", f"mch_tb_{build}", str(seed), "-f", os.path.join(out, "checkers.f"),
               "+test=vectors", f"+vectors={out}/vectors", f"+targets={KINDS[kind]['targets']}",
               f"+watchdog={watchdog}", f"+dump_out={out}/symbols.txt"]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(out, "run.log"), "w") as log:
        log.write(result.stdout)
    counts = dict(total=0, timing=0, integer=0, frac_n=0, rtl_square=0.0, float_square=0.0)
    for line in result.stdout.splitlines():
        found = re.match(r"figure: timing inside the CP in (\d+) of (\d+) bursts", line)
        if found:
            counts["timing"], counts["total"] = int(found.group(1)), int(found.group(2))
        found = re.match(r"figure: integer offset correct in (\d+) of", line)
        if found:
            counts["integer"] = int(found.group(1))
        found = re.match(r"figure: fractional RMS error ([\d.]+) spacings, floating-point model ([\d.]+)", line)
        if found and float_reference:
            counts["frac_n"] = counts["total"]
            counts["rtl_square"] = float(found.group(1)) ** 2 * counts["total"]
            counts["float_square"] = float(found.group(2)) ** 2 * counts["total"]
    if counts["total"] == 0:
        print(f"{kind} seed {seed}: no figures, log {out}/run.log")
        return None
    # a chunk counts only when the bench also matched the model and every checker stayed quiet
    passed = "TEST PASSED" in result.stdout and "TEST FAILED" not in result.stdout
    if result.returncode != 0 or not passed:
        print(f"{kind} seed {seed}: the bench did not pass, log {out}/run.log")
        return None
    # the bench held every report's status to the model's, so the model's found windows are the design's
    truth = json.load(open(os.path.join(out, "vectors", "truth.json")))
    counts["found"] = sum(1 for entry in truth if entry["present"] and entry["status"] == 0)
    if kind.startswith("evm"):
        counts.update(evm_powers(os.path.join(out, "float", "twin_points.npz"), os.path.join(out, "symbols.txt")))
    # the counts stay with the chunk, so that finished chunks can be summed when a run is cut short
    with open(os.path.join(out, "counts.json"), "w") as handle:
        json.dump(counts, handle)
    # a chunk's vectors take about 100 MB; keep only the logs and the scenario
    for folder in ("vectors", "float", "cache"):
        shutil.rmtree(os.path.join(out, folder), ignore_errors=True)
    if os.path.exists(os.path.join(out, "symbols.txt")):
        os.remove(os.path.join(out, "symbols.txt"))
    return counts


def evm_powers(twin_path, dump_path):
    """Error and reference powers of the bench's equalized symbols and of the floating twin's, same bursts."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import numpy as np
    from mchmodel.fixed import eqdm

    # the twin's points and the sent ones, saved by the chunk's floating-point vector run
    twin = np.load(twin_path)
    masks, float_symbols, references = [], [], []
    for index in range(int(twin["bursts"])):
        masks.append(int(twin["mask_%d" % index]))
        count = 0
        while "twin_%d_%d" % (index, count) in twin:
            count += 1
        float_symbols.append([twin["twin_%d_%d" % (index, number)] for number in range(count)])
        references.append([twin["sent_%d_%d" % (index, number)] for number in range(count)])

    # the bench's beats: a header with the noise variances, then Y and H of each chain per data bin
    bursts = []
    for line in open(dump_path):
        if line.startswith("#"):
            continue
        user, _last, data = line.split()
        user, data = int(user), int(data, 16)
        if user & 1:
            bursts.append(dict(noise=[(data >> (16 * chain)) & 0xFFFF for chain in range(4)], symbols=[]))
            if user & 8:
                continue
        if user & 4:
            continue
        if user & 2:
            bursts[-1]["symbols"].append([])
        words = []
        for chain in range(4):
            lane = (data >> (64 * chain)) & ((1 << 64) - 1)
            words.append([lane & 0xFFFF, (lane >> 16) & 0xFFFF, (lane >> 32) & 0xFFFF, (lane >> 48) & 0xFFFF])
        bursts[-1]["symbols"][-1].append(words)

    def signed(value):
        return value - (1 << 16) if value & 0x8000 else value

    powers = dict(rtl_error=0.0, float_error=0.0, reference=0.0, points=0, evm_broken=0)
    if len(bursts) != len(masks):
        powers["evm_broken"] = 1
        return powers
    for burst, mask, burst_float, burst_reference in zip(bursts, masks, float_symbols, references):
        if len(burst["symbols"]) != len(burst_reference):
            powers["evm_broken"] = 1
            continue
        for beats, floating, reference in zip(burst["symbols"], burst_float, burst_reference):
            y = np.array([[[signed(b[c][0]), signed(b[c][1])] for b in beats] for c in range(4)], dtype=np.int64)
            h = np.array([[[signed(b[c][2]), signed(b[c][3])] for b in beats] for c in range(4)], dtype=np.int64)
            points, _gain, _lmax = eqdm.equalize(y, h, burst["noise"], mask)
            rtl = (points[:, 0] + 1j * points[:, 1]) / 8192.0
            if len(rtl) != len(reference):
                powers["evm_broken"] = 1
                continue
            powers["rtl_error"] += float(np.sum(np.abs(rtl - reference) ** 2))
            powers["float_error"] += float(np.sum(np.abs(np.asarray(floating) - reference) ** 2))
            powers["reference"] += float(np.sum(np.abs(reference) ** 2))
            powers["points"] += len(reference)
    return powers


def run(kind, bursts, chunk, seed, jobs, build_dir, gap=None):
    chunk = chunk or KINDS[kind]["chunk"]
    seeds = [seed + index for index in range((bursts + chunk - 1) // chunk)]
    sizes = [min(chunk, bursts - index * chunk) for index in range(len(seeds))]
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda item: run_chunk(kind, item[0], item[1], build_dir, gap), zip(sizes, seeds)))
    if any(result is None for result in results):
        print(f"{kind}: a run broke, so no figure is given")
        return False
    return report(kind, results)


def finished(kind, build_dir):
    """Counts of the chunks of a kind that finished in build_dir, whatever run they belonged to."""
    results = []
    for name in sorted(os.listdir(build_dir)):
        found = re.fullmatch(re.escape(kind) + r"_(\d+)_(\d+)", name)
        path = os.path.join(build_dir, name, "counts.json")
        if found and os.path.exists(path):
            with open(path) as handle:
                results.append(json.load(handle))
            print(f"  chunk {name}: {results[-1]['total']} bursts")
    return results


def report(kind, results):
    total = sum(r["total"] for r in results)
    timing = sum(r["timing"] for r in results)
    integer = sum(r["integer"] for r in results)
    frac_n = sum(r["frac_n"] for r in results)
    rtl_rms = math.sqrt(sum(r["rtl_square"] for r in results) / frac_n) if frac_n else float("nan")
    float_rms = math.sqrt(sum(r["float_square"] for r in results) / frac_n) if frac_n else float("nan")
    print(f"{kind}: {total} bursts")
    if all("found" in r for r in results):
        print(f"  found                     {sum(r['found'] for r in results)} of {total}")
    checked = KINDS[kind]["targets"]
    note = {letter: "" if letter in checked else ", not a target of this scenario" for letter in "tgfe"}
    print(f"  timing inside the CP      {timing} of {total} ({100.0 * timing / total:.1f} %), target 99 %{note['t']}")
    print(f"  integer offset correct    {integer} of {total}, target 999 of 1,000{note['g']}")
    if "f" in checked:
        print(f"  fractional RMS error      {rtl_rms:.4f} spacings, floating-point model {float_rms:.4f}, "
              f"target within 10 %")
    met = True
    for letter in KINDS[kind]["targets"]:
        if letter == "t":
            met &= timing >= 0.99 * total
        elif letter == "g":
            met &= integer >= 0.999 * total
        elif letter == "f":
            met &= frac_n == total and rtl_rms <= 1.1 * float_rms
    if kind.startswith("evm"):
        broken = sum(r.get("evm_broken", 0) for r in results)
        reference = sum(r["reference"] for r in results)
        if broken or reference == 0:
            print("  EVM: symbol dump and model disagree in shape, so no figure is given")
            met = False
        else:
            rtl_db = 10 * math.log10(sum(r["rtl_error"] for r in results) / reference)
            float_db = 10 * math.log10(sum(r["float_error"] for r in results) / reference)
            print(f"  equalized EVM             {rtl_db:.2f} dB, floating-point model {float_db:.2f} dB, "
                  f"target within 0.5 dB")
            met &= rtl_db <= float_db + 0.5
    print(f"  {'met' if met else 'NOT met'} ({KINDS[kind]['targets']})")
    return met


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    case = sub.add_parser("case")
    case.add_argument("kind", choices=sorted(KINDS))
    case.add_argument("bursts", type=int)
    case.add_argument("file")
    case.add_argument("--seed", type=int, default=2001)
    go = sub.add_parser("run")
    go.add_argument("kind", choices=sorted(KINDS) + [BACK_TO_BACK, "all"])
    go.add_argument("--bursts", type=int, default=1000)
    go.add_argument("--chunk", type=int, help="bursts per simulation, by default the kind's own (KINDS)")
    go.add_argument("--jobs", type=int, default=4)
    go.add_argument("--seed", type=int, default=3001)
    go.add_argument("--build", default=os.path.join(ROOT, "build", "targets"))
    go.add_argument("--gap", type=int, help="samples between the bursts, in place of the scenario's default")
    total = sub.add_parser("sum", help="the figures over the finished chunks of a kind in a build folder")
    total.add_argument("kind", choices=sorted(KINDS))
    total.add_argument("--build", default=os.path.join(ROOT, "build", "targets"))
    args = parser.parse_args()
    if args.command == "sum":
        results = finished(args.kind, args.build)
        if not results:
            print(f"{args.kind}: no finished chunk in {args.build}")
            sys.exit(1)
        met = report(args.kind, results)
        total = sum(result["total"] for result in results)
        if total < 1000:
            print(f"  only {total} of the target's 1,000 bursts")
        sys.exit(0 if met else 1)
    if args.command == "case":
        with open(args.file, "w") as handle:
            json.dump(scenario(args.kind, args.bursts, args.seed), handle, indent=1)
            handle.write("\n")
        return
    if args.kind == BACK_TO_BACK:
        sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
        import continuous
        results = [continuous.run_random(args.bursts, args.seed, args.build, build)
                   for build in ("rx", "sync")]
        sys.exit(0 if all(results) else 1)
    kinds = [kind for kind in sorted(KINDS) if KINDS[kind].get("in_all", True)] if args.kind == "all" else [args.kind]
    results = [run(kind, args.bursts, args.chunk, args.seed, args.jobs, args.build, args.gap) for kind in kinds]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
