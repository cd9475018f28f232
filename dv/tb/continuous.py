#!/usr/bin/env python3
"""Scenarios and checks of the continuous-reception tests, and their long runs outside CI.

  continuous.py case NAME FILE                      write one of the fixed scenarios (dv/tests/cases/cont_*.json)
  continuous.py random BURSTS SEED FILE             write a random back-to-back scenario
  continuous.py check VECTORS [--require ...] [--abort-after-slip | --stall-after-slip CYCLES]
  continuous.py run [--bursts 100] [--seed S]       random back-to-back run at the top level (make targets)
"""
import argparse
import json
import os
import random
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from mchmodel import defs  # noqa: E402
from mchmodel.fixed import track  # noqa: E402

# A window of 16 with a span of 64 lets a short burst's window be armed one CP after the previous burst.
# With edge fractions of 0.25 and 0.15 the span then cuts both edge searches, so the decision lands on
# the peak, within a sample of the true position, less the back-off, whatever the table set. BACKOFF
# 0x2000_0004 reads as four samples where the back-off is BACKOFF[15:0], and as CP/2 plus 4 N / 2^16
# where it is cN N + cCP CP (cCP = 0.5), so the decision falls inside the CP either way.
SHORT_WINDOW = dict(win=16, early=8)
CUT_SPAN = dict(SPAN=64, BACKOFF=0x20000004, EDGE_X=0x4000, EDGE_Y=0x2666)
FULL_SPAN = dict(SPAN=0, BACKOFF=defs.MCH_SHD_RESET_BACKOFF, EDGE_X=defs.MCH_SHD_RESET_EDGE_X,
                 EDGE_Y=defs.MCH_SHD_RESET_EDGE_Y)
USED = {8: 200, 9: 400, 10: 800, 11: 1600, 12: 3200}
# cycles from a burst abort to the acceptance of its report, well past the report's arrival
ABORT_REPORT_DELAY = 10000


def cp_low(nlog2):
    """The smallest legal CP of a size: the descriptor include's L(N) where it has one."""
    n = 1 << nlog2
    return defs.DEFS.get("MCH_DESC_CP_LOW_%d" % n, defs.DEFS.get("MCH_CP_LOW_%d" % n, defs.MCH_CP_MIN))


def four_chains(entry):
    entry.setdefault("chains", 15)
    return entry


def case_s3():
    draw = random.Random(31)
    bursts = []
    for index in range(8):
        bursts.append(four_chains(dict(nlog2=12, cp=96, used=3200, pspace=16, pairs=1, ndata=8, mod=index % 4,
                                       win=2048, early=1024, offset=round(draw.uniform(-30, 30), 3),
                                       gap=96)))
    # a long tail, because shifts of the last burst can move its windows past the default one
    return dict(seed=31, tables_seed=21, lead=12000, tail=20000, bursts=bursts)


def case_a3():
    draw = random.Random(32)
    bursts = []
    for group in range(12):
        for index, (nlog2, cp) in enumerate(((12, 512), (8, 32), (8, 32))):
            bursts.append(four_chains(dict(nlog2=nlog2, cp=cp, used=USED[nlog2], pspace=16 if nlog2 == 12 else 8,
                                           pairs=1, ndata=1, mod=(group + index) % 4,
                                           offset=round(draw.uniform(-30, 30), 3), gap=cp, **SHORT_WINDOW)))
    return dict(seed=32, tables_seed=23, lead=12000, registers=dict(CUT_SPAN), bursts=bursts)


def case_long256():
    return dict(seed=33, tables_seed=25, registers=dict(CUT_SPAN),
                bursts=[four_chains(dict(nlog2=8, cp=cp_low(8), used=200, pairs=1, ndata=2000, mod=2,
                                         offset=5.3, **SHORT_WINDOW))])


def case_short896_dc_off():
    """The same bursts with DC removal off, for the stall past the buffer.

    Which bursts such a stall loses, and so which of them raise a hold that freezes the DC estimate,
    depends on cycles that the specification leaves open, so the model could not know the DC estimate
    of the bursts received after them.
    """
    return dict(base="cont_short896.json", cond_ctrl=defs.MCH_COND_RESET_CTRL & ~1)


def case_short896():
    draw = random.Random(34)
    bursts = [four_chains(dict(nlog2=8, cp=32, used=200, pairs=1, ndata=1, mod=index % 4, gap=32,
                               offset=round(draw.uniform(-30, 30), 3), **SHORT_WINDOW)) for index in range(90)]
    return dict(seed=34, tables_seed=27, registers=dict(CUT_SPAN), bursts=bursts)


def tracking_case(seed, nlog2, cp, ndata, ppm, ramp_error, extra=None):
    """One long burst with clock offset, Doppler ramp and a residual offset, and optionally a burst after it.

    Every case runs the drift loop at its reset gains.
    """
    bursts = [four_chains(dict(nlog2=nlog2, cp=cp, used=USED[nlog2], pairs=1, ndata=ndata, mod=3, snr_db=30.0,
                               offset=7.3, ppm=ppm, ramp_error=ramp_error, **SHORT_WINDOW))]
    if extra is not None:
        bursts.append(four_chains(dict(nlog2=nlog2, cp=cp, used=USED[nlog2], pairs=1, mod=1, snr_db=30.0,
                                       offset=-3.1, **dict(SHORT_WINDOW, **extra))))
    registers = dict(CUT_SPAN)
    return dict(seed=seed, tables_seed=29, registers=registers, bursts=bursts)


def case_abort_preamble():
    """Short bursts one CP apart, one of them cut by a burst abort while its short preamble is read.

    The aborted burst's full-band window is its terminating window, so the integer offset search keeps
    that burst's short preamble without lending it, and the next bursts must still find their own. DC
    removal is off, because the aborted burst's hold falls at its report's acceptance.
    """
    draw = random.Random(35)
    bursts = [four_chains(dict(nlog2=8, cp=32, used=200, pairs=1, ndata=1, mod=index % 4, gap=32,
                               offset=round(draw.uniform(-30, 30), 3), **SHORT_WINDOW)) for index in range(12)]
    return dict(seed=35, tables_seed=29, registers=dict(CUT_SPAN), bursts=bursts,
                cond_ctrl=defs.MCH_COND_RESET_CTRL & ~1)


def opposite_drift_case(seed, nlog2, cp, ndata):
    """Two long bursts with opposite clock offsets, so that one of them slips and the other stuffs."""
    bursts = []
    for ppm, ramp_error, offset, mod in ((-100.0, -4e-5, 7.3, 3), (100.0, 4e-5, -3.1, 2)):
        bursts.append(four_chains(dict(nlog2=nlog2, cp=cp, used=USED[nlog2], pairs=1, ndata=ndata, mod=mod,
                                       snr_db=30.0, offset=offset, ppm=ppm, ramp_error=ramp_error,
                                       **SHORT_WINDOW)))
    bursts[1]["gap"] = 32
    return dict(seed=seed, tables_seed=29, registers=dict(CUT_SPAN), bursts=bursts)


def case_overflow_mid_window():
    """Five bursts at N = 4,096 one CP apart, then a sixth long after them.

    Under an output stall the first three hold all 24 channel-store blocks, so the fourth one's
    full-band window waits at the FFT output and the reader stops inside one of its windows. The
    buffer then overflows in mid-window, and the fifth burst's short preamble is lost from its
    first sample and reaches the channel estimator while the fourth one's channel pass runs.
    """
    draw = random.Random(36)
    bursts = [four_chains(dict(nlog2=12, cp=256, used=USED[12], pspace=16, pairs=1, ndata=1, mod=index % 4,
                               win=2048, early=1024, offset=round(draw.uniform(-30, 30), 3), gap=256))
              for index in range(5)]
    bursts.append(four_chains(dict(nlog2=12, cp=256, used=USED[12], pspace=16, pairs=1, ndata=2, mod=3,
                                   win=2048, early=1024, offset=round(draw.uniform(-30, 30), 3), gap=60000)))
    return dict(seed=36, tables_seed=31, lead=12000, tail=20000, bursts=bursts)


CASES = {
    "s3": case_s3,
    "a3": case_a3,
    "long256": case_long256,
    "short896": case_short896,
    "short896_dc_off": case_short896_dc_off,
    "track256_20ppm": lambda: tracking_case(41, 8, 32, 420, 20.0, 2e-5),
    "track256_100ppm": lambda: tracking_case(42, 8, 32, 120, -100.0, -4e-5),
    "track1024_20ppm": lambda: tracking_case(43, 10, 128, 110, -20.0, 1e-4),
    "track1024_100ppm": lambda: tracking_case(44, 10, 128, 100, 100.0, -1e-4),
    "track256_plus100ppm": lambda: tracking_case(48, 8, 32, 120, 100.0, 4e-5),
    "track256_both": lambda: opposite_drift_case(47, 8, 32, 120),
    # a second burst follows, so that records the first one leaves behind would show in its data
    "track_cut_abort": lambda: tracking_case(45, 8, 32, 120, 100.0, 4e-5, dict(ndata=40, gap=32)),
    # the stall must outlast the buffer and, where the reorder store takes the symbols, the store too
    "track_cut_overflow": lambda: tracking_case(46, 8, 32, 250, 100.0, 4e-5, dict(ndata=40, gap=60000)),
    "abort_preamble": case_abort_preamble,
    "overflow_mid_window": case_overflow_mid_window,
}


# ----------------------------------------------------------------------------
# random back-to-back bursts

def random_burst(draw, nlog2=None, cp=None, pairs=None, ndata=None, win=None, early=None):
    nlog2 = nlog2 or draw.choice((8, 9, 10, 11, 12))
    n = 1 << nlog2
    if cp is None:
        cp = 8 * draw.randint(-(-max(cp_low(nlog2), 32) // 8), n // 32)
    pairs = pairs or draw.choice((1, 1, 1, 2, 3))
    entry = dict(nlog2=nlog2, cp=cp, used=USED[nlog2], pspace=draw.choice((8, 16)), pper=draw.randint(1, 4),
                 pairs=pairs, space=2 if pairs > 1 else 0, ndata=ndata or draw.randint(1, 6),
                 mod=draw.randint(0, 3), chains=draw.randint(1, 15), offset=round(draw.uniform(-30, 30), 3),
                 win=win or SHORT_WINDOW["win"], early=early or SHORT_WINDOW["early"], gap=cp)
    return entry


def random_scenario(bursts, seed):
    """Bursts one CP apart at random numerology, with the named patterns placed among them."""
    draw = random.Random(seed)
    long_filler = dict(nlog2=12, cp=96, pairs=1, ndata=4)
    s3 = dict(nlog2=12, cp=96, pairs=1, ndata=8, win=2048, early=1024)
    patterns = [
        [dict(nlog2=12, cp=512, ndata=2), dict(nlog2=8, cp=32, ndata=3)],
        [dict(nlog2=12, cp=512, pairs=1, ndata=1), dict(nlog2=8, cp=32, pairs=1, ndata=1),
         dict(nlog2=8, cp=32, pairs=1, ndata=1)],
        [dict(nlog2=12, cp=256, ndata=6), dict(nlog2=8, cp=32, pairs=2, ndata=3)],
        # a window of 2,048 is armed early enough only after a long burst
        [long_filler, s3, s3],
    ]
    if bursts < 20:
        patterns = patterns[:1]
    groups = [[random_burst(draw, **fixed) for fixed in pattern] for pattern in patterns]
    count = max(0, bursts - sum(len(group) for group in groups))
    items = [[random_burst(draw)] for _ in range(count)]
    for group in groups:
        items.insert(draw.randint(1, len(items)), group)
    entries = [entry for item in items for entry in item]

    # a window of 2,048 searches the full span with the reset edges and back-off, the others the cut
    # span; the registers are written between the captures
    registers = None
    for index, entry in enumerate(entries):
        entry["gap"] = entry["cp"]
        wanted = dict(FULL_SPAN) if entry["win"] > 1024 else dict(CUT_SPAN)
        if not index:
            first = wanted
        elif wanted != registers:
            entry["registers"] = wanted
        registers = wanted
    return dict(seed=seed, tables_seed=seed % 97 + 3, lead=12000, tail=20000, registers=first, bursts=entries)


def aborted(make, delay):
    """A case whose first burst is aborted after its first slip or stuff, its report accepted `delay` later.

    The fall of the aborted burst's hold, two cycles after that acceptance, sets the DC estimate that the
    next burst starts from, so the test holds the report to the cycle the model is given.
    """
    def case():
        scenario = make()
        scenario["bursts"][0]["abort_after_slip"] = delay
        return scenario
    return case


CASES["track_cut_abort"] = aborted(CASES["track_cut_abort"], ABORT_REPORT_DELAY)


# ----------------------------------------------------------------------------
# checks of the model's vectors before a simulation

def check_vectors(directory, require, abort_after_slip, stall_after_slip):
    truth = json.load(open(os.path.join(directory, "truth.json")))
    meta = dict(line.strip().split("=", 1) for line in open(os.path.join(directory, "meta.txt")) if "=" in line)
    problems = []
    if meta.get("exact") != "1":
        problems.append("the model's vectors are not bit-exact")
    # the bench checks the design's timing against the truth; a model outside the CP only warns here
    bad_timing = [entry["tag"] for entry in truth if entry["present"] and entry["status"] == defs.MCH_STATUS_OK
                  and not entry["last_short_window"] - entry["cp"] < entry["timing"] <= entry["last_short_window"]]
    if bad_timing:
        print("check: warning, model timing outside the CP for tags %s" % bad_timing[:8])
    kinds = {"slip": 0, "stuff": 0, "frequency": 0}
    applied = {"slip": 0, "stuff": 0, "frequency": 0}
    for entry in truth:
        for _source, kind, value in entry["requests"]:
            if kind == "slip":
                kinds["slip" if int(value) > 0 else "stuff"] += 1
            elif kind == "frequency":
                kinds["frequency"] += 1
        for _symbol, shift, step, _start, source in entry.get("applied", []):
            if step:
                applied["frequency"] += 1
            if source == 1 and shift:
                applied["slip" if shift > 0 else "stuff"] += 1
    print("model requests: %s; records that acted: %s" % (kinds, applied))
    for name in require:
        if name == "slip-or-stuff":
            if applied["slip"] + applied["stuff"] == 0:
                problems.append("no slip or stuff acts on a window")
        elif name not in applied:
            problems.append("unknown requirement %s" % name)
        elif applied[name] == 0:
            problems.append("no %s acts on a window" % name)
    # the budget's worst backlog (interface specification, Job descriptors), checked with every sink ready
    lines = ["backlog_limit=%d" % max(backlog_budget(word) for word in descriptor_words(directory))]
    if abort_after_slip or stall_after_slip:
        first = truth[0]
        slips = [a for a in first.get("applied", []) if a[1] and a[4] == 1]
        ends = [a for a in slips if a[0] < first["nsym"] - 4]
        if not ends:
            problems.append("the first burst has no slip or stuff early enough to cut after")
        else:
            symbol, shift, _step, start, _source = ends[0]
            n = 1 << meta_nlog2(directory)
            if abort_after_slip:
                # the model places the abort, because the report's release drops the burst's hold
                abort = first.get("abort")
                if not abort or abort["symbol"] != symbol:
                    problems.append("the model places no abort after the first slip or stuff")
                else:
                    lines.append("abort_time=%d" % abort["abort_time"])
                    lines.append("report_release=%d" % abort["report_release"])
                    print("abort after the shift %+d of data symbol %d (window start %d), report accepted in "
                          "cycle %d" % (shift, symbol, start, abort["report_release"]))
            else:
                lines.append("stall_time=%d" % (start + n))
                lines.append("stall_cycles=%d" % stall_after_slip)
                print("output stall from the end of data symbol %d, shifted %+d (window start %d)"
                      % (symbol, shift, start))
    with open(os.path.join(directory, "continuous.txt"), "w") as handle:
        handle.write("# key=value read by the continuous test\n")
        handle.writelines(line + "\n" for line in lines)
    for problem in problems:
        print("check: " + problem)
    return not problems


def descriptor_words(directory):
    return [int(line.split()[1], 16) for line in open(os.path.join(directory, "desc.txt"))
            if not line.startswith("#")]


def backlog_budget(word):
    """N + CP + W + span + span/2 + 192 + N/2 + 256 of one descriptor, with the default span N/2 + CP."""
    def field(lsb, width):
        return (word >> lsb) & ((1 << width) - 1)
    n = 1 << field(defs.MCH_DESC_NLOG2_LSB, 4)
    cp = field(defs.MCH_DESC_CP_LSB, 11)
    window = field(defs.MCH_DESC_WIN_LSB, 12)
    span = n // 2 + cp
    return n + cp + window + span + span // 2 + 192 + n // 2 + 256


def meta_nlog2(directory):
    for line in open(os.path.join(directory, "desc.txt")):
        if line.startswith("#"):
            continue
        word = int(line.split()[1], 16)
        return (word >> defs.MCH_DESC_NLOG2_LSB) & 0xF
    raise ValueError("no descriptor")


# ----------------------------------------------------------------------------
# long run outside CI

def run_random(bursts, seed, build_dir, build):
    out = os.path.join(build_dir, "back_to_back_%d_%d_%s" % (bursts, seed, build))
    os.makedirs(out, exist_ok=True)
    path = os.path.join(out, "scenario.json")
    with open(path, "w") as handle:
        json.dump(random_scenario(bursts, seed), handle, indent=1)
    with open(os.path.join(out, "prepare.log"), "w") as log:
        steps = [[sys.executable, os.path.join(ROOT, "dv", "tb", "prepare.py"), out, path, "--build", build],
                 [sys.executable, os.path.join(ROOT, "dv", "tb", "continuous.py"), "check",
                  os.path.join(out, "vectors")]]
        for step in steps:
            if subprocess.run(step, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
                print("back_to_back: vector generation or its check failed, log %s/prepare.log" % out)
                return False
    samples = int(re.search(r"samples=(\d+)", open(os.path.join(out, "vectors", "meta.txt")).read()).group(1))
    sim = os.path.join(ROOT, os.environ.get("MCH_SIM", "tools/sim.sh"))
    command = [sim, out, "dv/tb/tb_%s.f" % build, "mch_tb_%s" % build, str(seed), "-f",
               os.path.join(out, "checkers.f"), "+test=continuous", "+vectors=%s/vectors" % out,
               "+watchdog=%d" % (3 * samples + 200000)]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(out, "run.log"), "w") as log:
        log.write(result.stdout)
    passed = result.returncode == 0 and "TEST PASSED" in result.stdout and not re.search(
        r"TEST FAILED|Error|ERROR|Assertion failed", result.stdout)
    for line in result.stdout.splitlines():
        if line.startswith("figure:"):
            print("  " + line)
    print("back_to_back: %d bursts, seed %d, %s build: %s (log %s/run.log)"
          % (bursts, seed, build, "passed" if passed else "FAILED", out))
    return passed


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    case = sub.add_parser("case")
    case.add_argument("name", choices=sorted(CASES))
    case.add_argument("file")
    rand = sub.add_parser("random")
    rand.add_argument("bursts", type=int)
    rand.add_argument("seed", type=int)
    rand.add_argument("file")
    check = sub.add_parser("check")
    check.add_argument("vectors")
    check.add_argument("--require", default="", help="comma list of slip, stuff, frequency, slip-or-stuff")
    check.add_argument("--abort-after-slip", action="store_true")
    check.add_argument("--stall-after-slip", type=int, default=0, metavar="CYCLES")
    go = sub.add_parser("run")
    go.add_argument("--bursts", type=int, default=100)
    go.add_argument("--seed", type=int, default=5001)
    go.add_argument("--build", choices=("rx", "sync"), default="rx")
    go.add_argument("--dir", default=os.path.join(ROOT, "build", "targets"))
    args = parser.parse_args()
    if args.command in ("case", "random"):
        content = CASES[args.name]() if args.command == "case" else random_scenario(args.bursts, args.seed)
        with open(args.file, "w") as handle:
            json.dump(content, handle, indent=1)
            handle.write("\n")
        return
    if args.command == "check":
        require = [name for name in args.require.split(",") if name]
        sys.exit(0 if check_vectors(args.vectors, require, args.abort_after_slip, args.stall_after_slip) else 1)
    sys.exit(0 if run_random(args.bursts, args.seed, args.dir, args.build) else 1)


if __name__ == "__main__":
    main()
