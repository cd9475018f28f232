#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the simulation suites, measured by Verilator."""
import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402  (one parser of the suites and the pass rule)

GOAL = 90.0
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
COMPILE_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user", "-Wno-fatal",
                   "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
                   # the tracking bench calls a task that has no timing control from a function
                   "-Wno-FUNCTIMECTL",
                   # the top-level models are large, so their C++ is compiled at -O1 rather than the default
                   "-CFLAGS", "-O1"]


def uses_all_checkers(test):
    return "{out}/checkers.f" in " ".join(test["plusargs"])


def compile_key(test):
    return (test["filelist"], test["top"], uses_all_checkers(test))


def compile_build(key, folder, threads):
    filelist, top, all_checkers = key
    os.makedirs(folder, exist_ok=True)
    command = ["verilator"] + COMPILE_OPTIONS + ["-f", filelist]
    if all_checkers:
        checkers = os.path.join(folder, "checkers.f")
        with open(checkers, "w") as handle:
            for path in sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv"))):
                handle.write(os.path.relpath(path, ROOT) + "\n")
        command += ["-f", checkers]
    command += ["--top-module", top, "-Mdir", os.path.join(folder, "obj"), "-o", "vtb", "-j", str(threads)]
    with open(os.path.join(folder, "build.log"), "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    binary = os.path.join(folder, "obj", "vtb")
    return binary if result.returncode == 0 and os.path.exists(binary) else None


def run_test(test, binary, folder):
    out = os.path.join(folder, test["name"])
    os.makedirs(out, exist_ok=True)
    data = os.path.join(out, "coverage.dat")
    passed = os.path.join(out, "passed")
    for stale in (data, passed):
        if os.path.exists(stale):
            os.remove(stale)
    log_path = os.path.join(out, "run.log")
    with open(log_path, "w") as log:
        if test["gen"] != "-":
            gen = subprocess.run(test["gen"].replace("{out}", out), shell=True, cwd=ROOT, stdout=log,
                                 stderr=subprocess.STDOUT)
            if gen.returncode != 0:
                return False, "vector generation failed", log_path, None
        # the checkers are compiled in, so the test's own list of them is dropped
        plusargs = []
        arguments = iter(test["plusargs"])
        for argument in arguments:
            if argument == "-f":
                next(arguments, None)
                continue
            plusargs.append(argument.replace("{out}", out))
        command = [binary, f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
                   f"+verilator+coverage+file+{data}"] + plusargs
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=1800)
        except subprocess.TimeoutExpired:
            return False, "wall-clock time-out", log_path, None
        log.write(result.stdout)
    text = open(log_path).read()
    if result.returncode != 0:
        return False, f"exit {result.returncode}", log_path, None
    if run_tests.PASS_LINE not in text:
        return False, "no pass line", log_path, None
    for word in run_tests.FAIL_WORDS:
        if word in text:
            return False, f"log contains '{word}'", log_path, None
    if not os.path.exists(data):
        return False, "no coverage file", log_path, None
    open(passed, "w").close()
    return True, "", log_path, data


def read_exclusions():
    """Each line: path | text found on the excluded line | reason."""
    rules = []
    for number, line in enumerate(open(EXCLUSIONS), 1):
        line = line.rstrip("\n")
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{EXCLUSIONS}:{number}: expected 'path | text on the line | reason'")
        rules.append(dict(path=fields[0], text=fields[1], reason=fields[2], where=number, lines=set()))
    for rule in rules:
        path = os.path.join(ROOT, rule["path"])
        if not os.path.exists(path):
            sys.exit(f"{EXCLUSIONS}:{rule['where']}: no file {rule['path']}")
        for number, line in enumerate(open(path), 1):
            if rule["text"] in line:
                rule["lines"].add(number)
        if len(rule["lines"]) != 1:
            sys.exit(f"{EXCLUSIONS}:{rule['where']}: the text is found on {len(rule['lines'])} lines of "
                     f"{rule['path']}, not on exactly one")
    return rules


def read_points(paths):
    """Coverage points of Verilator's data files, keyed by source position and kind, counts summed
    over instances and files. Kinds are line (a statement block), branch (an arm of an if, case or
    ?:) and user (a cover property, keyed by its label)."""
    points = {"line": collections.Counter(), "branch": collections.Counter(), "user": collections.Counter()}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in paths:
        for line in open(path, errors="replace"):
            line = line.rstrip("\n")
            if not line.startswith("C '"):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"{path}: unparsed line: {line[:80]}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            kind = fields.get("page", "").split("/")[0][2:]
            if kind not in points:
                sys.exit(f"{path}: coverage point of unknown kind '{fields.get('page')}'")
            if not fields.get("f") or not fields.get("l"):
                sys.exit(f"{path}: coverage point without a source position: {line[:80]}")
            if kind == "user" and not fields.get("o"):
                sys.exit(f"{path}: cover point without a name in {fields['f']}:{fields['l']}")
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            points[kind][key] += int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--suites", choices=("all", "unit", "top"), default="all",
                        help="unit: the suites under dv/unit; top: the top-level suites under dv/tb")
    parser.add_argument("--merge", nargs="+", metavar="FOLDER",
                        help="run nothing: report the passed tests' coverage files under these build folders")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    start = time.time()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    rules = read_exclusions()
    if args.merge:
        data_files = sorted(path for folder in args.merge
                            for path in glob.glob(os.path.join(os.path.abspath(folder), "*", "*", "coverage.dat"))
                            if os.path.exists(os.path.join(os.path.dirname(path), "passed")))
        print(f"{len(data_files)} coverage files of passed tests")
        report(build, rules, data_files, 0, start, start, start)
        return
    tests = run_tests.read_suites(set(args.names))
    if args.suites != "all":
        tests = [test for test in tests if test["filelist"].startswith("dv/tb/") == (args.suites == "top")]
    if not tests:
        sys.exit("no tests found")
    known = run_tests.read_known_failures()

    # one model per file list and top, built two at a time
    keys = sorted({compile_key(test) for test in tests})
    folders = {key: os.path.join(build, f"{key[1]}_{os.path.basename(key[0]).replace('.f', '')}") for key in keys}
    threads = max(1, args.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        binaries = dict(zip(keys, pool.map(lambda key: compile_build(key, folders[key], threads), keys)))
    built = time.time()

    def one(test):
        key = compile_key(test)
        if binaries[key] is None:
            return test, False, f"build failed, log {folders[key]}/build.log", None, None
        ok, why, log_path, data = run_test(test, binaries[key], folders[key])
        return test, ok, why, log_path, data

    failed = 0
    data_files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, why, log_path, data in pool.map(one, tests):
            if ok:
                data_files.append(data)
                print(f"PASS  {test['name']}")
            elif test["name"] in known:
                print(f"KNOWN {test['name']} ({why}; listed: {known[test['name']]}) log {log_path}")
            else:
                failed += 1
                print(f"FAIL  {test['name']} ({why}) log {log_path}")
    ran = time.time()
    report(build, rules, data_files, failed, start, built, ran)


def report(build, rules, data_files, failed, start, built, ran):
    if not data_files:
        sys.exit("no coverage data")

    # merge, and keep the RTL's lines and branches
    merged = os.path.join(build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True, stdout=subprocess.DEVNULL)
    points = read_points([merged])
    excluded = {(rule["path"], number) for rule in rules for number in rule["lines"]}
    for rule in rules:
        number = next(iter(rule["lines"]))
        if not any(key[0] == rule["path"] and key[1] == number
                   for kind in ("line", "branch") for key in points[kind]):
            sys.exit(f"{EXCLUSIONS}:{rule['where']}: {rule['path']}:{number} has no coverage point")

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = {"line": [], "branch": []}
    for slot, kind in ((0, "line"), (2, "branch")):
        for key, count in sorted(points[kind].items()):
            source, number = key[0], key[1]
            if not source.startswith("rtl/") or (source, number) in excluded:
                continue
            unit = source.split("/")[1]
            units[unit][slot + 1] += 1
            units[unit][slot] += count > 0
            if count == 0:
                missed[kind].append(f"{source}:{number} column {key[2]} {key[3]}")
    with open(os.path.join(build, "missed.txt"), "w") as handle:
        handle.write("\n".join(["lines:"] + missed["line"] + ["branches:"] + missed["branch"]) + "\n")

    print(f"\n{'unit':10} {'line points':>20} {'branch points':>20}")
    totals = [0, 0, 0, 0]
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(units.items()):
        print(f"{unit:10} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all):5.1f} % "
              f"{branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all):5.1f} %")
        totals = [total + value for total, value in zip(totals, units[unit])]
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    print(f"{'all':10} {totals[0]:6}/{totals[1]:<6} {line_figure:5.1f} % "
          f"{totals[2]:6}/{totals[3]:<6} {branch_figure:5.1f} %")
    print(f"excluded lines: {len(excluded)} ({EXCLUSIONS}); missed points in {build}/missed.txt")

    # cover points, by checker file and label
    covers = collections.Counter()
    for key, count in points["user"].items():
        covers[(key[0], key[3])] += count
    unhit = sorted(key for key, count in covers.items() if count == 0)
    print(f"\ncover points: {len(covers) - len(unhit)} of {len(covers)} hit")
    for (source, name), count in sorted(covers.items()):
        print(f"{'HIT ' if count else 'MISS'}  {name:28} {count:9}  {source}")

    print(f"\nbuild {built - start:.0f} s, runs {ran - built:.0f} s, total {time.time() - start:.0f} s")
    problems = []
    if failed:
        problems.append(f"{failed} tests failed")
    if line_figure < GOAL:
        problems.append(f"line coverage {line_figure:.1f} % below {GOAL:.0f} %")
    if branch_figure < GOAL:
        problems.append(f"branch coverage {branch_figure:.1f} % below {GOAL:.0f} %")
    if unhit:
        problems.append(f"{len(unhit)} cover points not hit: " + " ".join(name for _, name in unhit))
    if not covers:
        problems.append("no cover points found")
    print("COVERAGE FAILED: " + "; ".join(problems) if problems else "COVERAGE PASSED")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
