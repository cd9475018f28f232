#!/usr/bin/env python3
"""Run the top-level suites in Verilator, for line and branch coverage.

  verilator_run.py [--build DIR] [--coverage] [NAME ...]

Each build is compiled once with every bound checker, then each test of dv/tb/*.tests runs with its own
preparation command and plusargs. The pass rule is the one of dv/run_tests.py.
"""
import argparse
import glob
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FAIL_WORDS = ("TEST FAILED", "Error", "ERROR", "Assertion failed", "assertion failed")


def read_tests(names):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tb", "*.tests"))):
        for line in open(path):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            name, filelist, top, seed, gen = fields[:5]
            plusargs = fields[5].split() if len(fields) > 5 else []
            if names and name not in names:
                continue
            tests.append(dict(name=name, filelist=filelist, top=top, seed=seed, gen=gen, plusargs=plusargs))
    return tests


def compile_build(filelist, top, out, coverage):
    binary = os.path.join(out, "obj", "vtb")
    checkers = os.path.join(out, "checkers.f")
    with open(checkers, "w") as handle:
        for path in sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv"))):
            handle.write(os.path.relpath(path, ROOT) + "\n")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-Wno-MULTIDRIVEN", "-f", filelist, "-f", checkers, "--top-module", top, "-Mdir",
               os.path.join(out, "obj"), "-o", "vtb", "-j", str(os.cpu_count() or 2)]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    with open(os.path.join(out, "build.log"), "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return binary if result.returncode == 0 else None


def run_test(test, binary, out):
    folder = os.path.join(out, test["name"])
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "run.log")
    with open(log_path, "w") as log:
        if test["gen"] != "-":
            gen = subprocess.run(test["gen"].replace("{out}", folder), shell=True, cwd=ROOT, stdout=log,
                                 stderr=subprocess.STDOUT)
            if gen.returncode != 0:
                return False, "vector generation failed", log_path
        # the checkers are compiled in, so the per-test list is dropped
        plusargs = []
        skip = False
        for arg in test["plusargs"]:
            if skip:
                skip = False
                continue
            if arg == "-f":
                skip = True
                continue
            plusargs.append(arg.replace("{out}", folder))
        command = [binary, f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
                   "+verilator+error+limit+100", f"+verilator+coverage+file+{folder}/coverage.dat"] + plusargs
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                    timeout=1800)
        except subprocess.TimeoutExpired:
            return False, "wall-clock time-out", log_path
        log.write(result.stdout)
    text = open(log_path).read()
    if result.returncode != 0:
        return False, f"exit {result.returncode}", log_path
    if "TEST PASSED" not in text:
        return False, "no pass line", log_path
    for word in FAIL_WORDS:
        if word in text:
            return False, f"log contains '{word}'", log_path
    return True, "", log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "verilator"))
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    tests = read_tests(set(args.names))
    if not tests:
        sys.exit("no tests found")
    binaries = {}
    failed = 0
    for test in tests:
        key = (test["filelist"], test["top"])
        if key not in binaries:
            out = os.path.join(os.path.abspath(args.build), test["top"])
            os.makedirs(out, exist_ok=True)
            binaries[key] = compile_build(test["filelist"], test["top"], out, args.coverage)
            if binaries[key] is None:
                print(f"FAIL  build of {test['top']}, log {out}/build.log")
        binary = binaries[key]
        if binary is None:
            failed += 1
            print(f"FAIL  {test['name']} (no build)")
            continue
        ok, why, log_path = run_test(test, binary, os.path.join(os.path.abspath(args.build), test["top"]))
        failed += not ok
        print(f"{'PASS ' if ok else 'FAIL '} {test['name']}" + ("" if ok else f" ({why}) log {log_path}"), flush=True)
    print(f"{len(tests) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
