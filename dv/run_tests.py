#!/usr/bin/env python3
"""Run the simulation suites listed in dv/**/*.tests and print a pass/fail summary."""
import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
FAIL_WORDS = (FAIL_LINE, "Error", "ERROR", "Assertion failed", "assertion failed")
KNOWN_FAILURES = os.path.join(ROOT, "dv", "known_failures.txt")


def read_suites(selected, suites=None):
    tests = []
    paths = suites or sorted(glob.glob(os.path.join(ROOT, "dv", "**", "*.tests"), recursive=True))
    for path in paths:
        for number, line in enumerate(open(path), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) < 5:
                sys.exit(f"{path}:{number}: expected 'name | filelist | top | seed | gen [| plusargs]'")
            name, filelist, top, seed, gen = fields[:5]
            plusargs = fields[5].split() if len(fields) > 5 else []
            if selected and name not in selected:
                continue
            tests.append(dict(name=name, filelist=filelist, top=top, seed=seed, gen=gen, plusargs=plusargs))
    return tests


def read_known_failures():
    """Each line: test | text of the failing line that it waives | reason. A test may have several lines."""
    known = {}
    if not os.path.exists(KNOWN_FAILURES):
        return known
    for number, line in enumerate(open(KNOWN_FAILURES), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{KNOWN_FAILURES}:{number}: expected 'test | text of the failing line | reason'")
        known.setdefault(fields[0], []).append(dict(text=fields[1], reason=fields[2]))
    return known


def judge(name, ok, code, log_path, known):
    """Verdict of one result under the known failures: PASS, KNOWN or FAIL, and a note.

    A listed test is KNOWN only when its testbench ran to its own verdict, the simulator ended with 0
    or 1 (the status of a run with errors), and every failing line of its log holds a listed text.
    A listed test that passes fails the run until its entry comes off the list."""
    entries = known.get(name)
    if not entries:
        return ("PASS" if ok else "FAIL"), ""
    if ok:
        return "FAIL", "passes, so its entry in dv/known_failures.txt must come off"
    text = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
    if FAIL_LINE not in text or code not in (0, 1):
        return "FAIL", "listed, but it did not run to its verdict"
    reasons = []
    for line in text.splitlines():
        if line.strip() == FAIL_LINE or not any(word in line for word in FAIL_WORDS):
            continue
        matched = [entry["reason"] for entry in entries if entry["text"] in line]
        if not matched:
            return "FAIL", f"listed, but also fails with: {line.strip()}"
        reasons += [reason for reason in matched if reason not in reasons]
    if not reasons:
        return "FAIL", "listed, but none of its listed failures is in the log"
    return "KNOWN", " ".join(reasons)


def simulates(test):
    """A test whose file list is '-' runs no simulation: its command is the whole test."""
    return test["filelist"] != "-"


def run_one(test, build, sim):
    out = os.path.join(build, test["name"])
    os.makedirs(out, exist_ok=True)
    log_path = os.path.join(out, "run.log")
    if not simulates(test):
        return run_command(test, out, log_path)
    with open(log_path, "w") as log:
        if test["gen"] != "-":
            command = test["gen"].replace("{out}", out)
            gen = subprocess.run(command, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            if gen.returncode != 0:
                return False, log_path, "vector generation failed", None
        plusargs = [arg.replace("{out}", out) for arg in test["plusargs"]]
        command = [sim, out, test["filelist"], test["top"], test["seed"]] + plusargs
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=1800)
        except subprocess.TimeoutExpired:
            return False, log_path, "wall-clock time-out", None
        log.write(result.stdout)
    text = open(log_path).read()
    if result.returncode != 0:
        return False, log_path, f"simulator exit {result.returncode}", result.returncode
    if PASS_LINE not in text:
        return False, log_path, "no pass line", result.returncode
    for word in FAIL_WORDS:
        if word in text:
            return False, log_path, f"log contains '{word}'", result.returncode
    # a passing test's compiled model is not needed again and can be large
    shutil.rmtree(os.path.join(out, "cache"), ignore_errors=True)
    return True, log_path, "", 0


def run_command(test, out, log_path):
    if test["gen"] == "-":
        return False, log_path, "no command", None
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(test["gen"].replace("{out}", out), shell=True, cwd=ROOT, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=1800)
        except subprocess.TimeoutExpired:
            return False, log_path, "wall-clock time-out", None
    text = open(log_path).read()
    if result.returncode != 0:
        return False, log_path, f"exit {result.returncode}", result.returncode
    if PASS_LINE not in text:
        return False, log_path, "no pass line", result.returncode
    for word in FAIL_WORDS:
        if word in text:
            return False, log_path, f"log contains '{word}'", result.returncode
    return True, log_path, "", 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--suite", action="append", help="a suite file outside the CI set (for example *.suite)")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    sim = os.path.join(ROOT, os.environ.get("MCH_SIM", "tools/sim.sh"))
    suites = [os.path.abspath(path) for path in args.suite] if args.suite else None
    tests = read_suites(set(args.names), suites)
    if not tests:
        sys.exit("no tests found")
    names = [test["name"] for test in tests]
    doubled = sorted({name for name in names if names.count(name) > 1})
    if doubled:
        sys.exit("tests named more than once: " + " ".join(doubled))
    missing = sorted(set(args.names) - set(names))
    if missing:
        sys.exit("no such tests: " + " ".join(missing))
    known = read_known_failures()
    passed = failed = expected = 0
    build = os.path.abspath(args.build)

    def timed(test):
        start = time.time()
        ok, log_path, why, code = run_one(test, build, sim)
        return test, ok, log_path, why, code, time.time() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(timed, tests))
    for test, ok, log_path, why, code, took in results:
        verdict, note = judge(test["name"], ok, code, log_path, known)
        if verdict == "PASS":
            passed += 1
            print(f"PASS  {test['name']} ({took:.0f} s)")
        elif verdict == "KNOWN":
            expected += 1
            print(f"KNOWN {test['name']} ({why}; listed: {note}) log {log_path}")
        else:
            failed += 1
            print(f"FAIL  {test['name']} ({'; '.join(filter(None, (why, note)))}) log {log_path}")
    print(f"known failures, each failing only as listed in dv/known_failures.txt: {expected}")
    print(f"{passed} passed, {failed + expected} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
