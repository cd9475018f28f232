"""Every scenario of dv/tests/cases through the bit-true model: the model must meet its own truth checks."""
import glob
import os
import tempfile

import numpy as np

from mchmodel import vectors

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))), "tests", "cases")


def _read(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                rows.append(line.split())
    return rows


def check_top_cases_meet_truth():
    failures = []
    paths = sorted(glob.glob(os.path.join(CASES, "top_*.json")))
    assert paths, "no scenarios"
    for path in paths:
        scenario = vectors.load_scenario(path)
        built = vectors.build(scenario)
        outcomes = vectors.run_model(built, "fixed", scenario.get("build", "rx"))
        with tempfile.TemporaryDirectory() as folder:
            vectors.write(built, outcomes, folder, "fixed", scenario.get("build", "rx"))
            checks = _read(os.path.join(folder, "rpt_check.txt"))
        for outcome, check in zip(outcomes, checks):
            result = outcome.result
            tag, status, step, nsym, low, high, frac_low, frac_high = check
            name = "%s tag %s" % (os.path.basename(path), tag)
            if int(status) == 1 and result.status == 0:
                failures.append("%s: a burst found in a window without one" % name)
            if int(status) != 0 or result.status != 0:
                continue
            if not int(low) <= result.timing <= int(high):
                failures.append("%s: timing %d outside [%s, %s]" % (name, result.timing, low, high))
            if result.g != int(step):
                failures.append("%s: g %d, truth %s" % (name, result.g, step))
            fraction = result.frac / 8192.0
            if not float(frac_low) <= fraction <= float(frac_high):
                failures.append("%s: frac %.4f outside [%s, %s]" % (name, fraction, frac_low, frac_high))
            if scenario.get("quiet_check"):
                failures += _quiet_failures(name, outcome)
    assert not failures, "\n".join(failures)


def _quiet_failures(name, outcome):
    """A noiseless burst keeps nv at its floor and decides every data bit right (a zero LLR decides none)."""
    failures = []
    result = outcome.result
    descriptor = outcome.placement["descriptor"]
    signal = outcome.placement["burst"]
    for chain in range(len(result.noise)):
        if (descriptor.chains >> chain) & 1 and result.noise[chain] > vectors.QUIET_NV_MAX:
            failures.append("%s: chain %d nv %d above %d" % (name, chain, result.noise[chain], vectors.QUIET_NV_MAX))
    wrong = 0
    for symbol, entry in enumerate(result.symbols[:len(signal.data_bits)]):
        bits = np.asarray(signal.data_bits[symbol], dtype=np.int64)
        llrs = np.asarray(entry["llrs"])[:, :bits.shape[1]]
        wrong += int(np.sum(np.any((llrs > 0) != (bits == 0), axis=1)))
    if wrong:
        failures.append("%s: %d wrong decisions" % (name, wrong))
    return failures
