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
HERE = os.path.join(ROOT, "dv", "coverage")
EXCLUSIONS = os.path.join(HERE, "exclusions.txt")
TEST_LIST = os.path.join(HERE, "tests.txt")
SHIPPED = ("rtl/mch_ofdm_rx.f", "rtl/mch_ofdm_sync.f")
COMPILE_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user", "-Wno-fatal",
                   "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
                   # the tracking bench calls a task that has no timing control from a function
                   "-Wno-FUNCTIMECTL",
                   # The cold code holds one function with a call per coverage point (about 30,000 in a
                   # top-level bench), and at -O1 its file was still compiling after 15 minutes, so the
                   # cold code is compiled without optimization. The evaluation code keeps -O1.
                   "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
SIM_TIMEOUT = 1800


def execute(command, timeout=None, **options):
    """Run a command to its end; return its exit code (None on a time-out) and the CPU seconds that
    it and its children used."""
    process = subprocess.Popen(command, **options)
    deadline = time.time() + timeout if timeout else None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline and time.time() > deadline:
            process.kill()
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = -9
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.05)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def uses_all_checkers(test):
    return "{out}/checkers.f" in " ".join(test["plusargs"])


def compile_key(test):
    return (test["filelist"], test["top"], uses_all_checkers(test))


def is_top(test):
    return test["filelist"].startswith("dv/tb/")


def read_test_list():
    """Names of the tests that coverage runs, one a line; a line may be a suite file (dv/...tests)."""
    names = []
    for number, line in enumerate(open(TEST_LIST), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        if line.endswith(".tests"):
            path = os.path.join(ROOT, line)
            if not os.path.exists(path):
                sys.exit(f"{TEST_LIST}:{number}: no suite {line}")
            names += [test["name"] for test in run_tests.read_suites(set(), [path])]
        else:
            names.append(line)
    return names


class Pool:
    """Runs tasks on a budget of job slots. A build may take several slots; the waiting task with the
    lowest rank that fits starts first."""

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.waiting = []
        self.running = {}
        self.executor = concurrent.futures.ThreadPoolExecutor(max_workers=slots)

    def add(self, rank, want, work, done):
        self.waiting.append((rank, len(self.waiting), want, work, done))

    def run(self):
        while self.waiting or self.running:
            self.waiting.sort(key=lambda item: item[:2])
            for item in list(self.waiting):
                if self.free == 0:
                    break
                rank, order, want, work, done = item
                given = min(want, self.free)
                self.free -= given
                self.waiting.remove(item)
                self.running[self.executor.submit(work, given)] = (given, done)
            finished, _ = concurrent.futures.wait(self.running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                given, done = self.running.pop(future)
                self.free += given
                done(future.result())
        self.executor.shutdown()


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
    start = time.time()
    with open(os.path.join(folder, "build.log"), "w") as log:
        code, cpu = execute(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    binary = os.path.join(folder, "obj", "vtb")
    ok = code == 0 and os.path.exists(binary)
    return (binary if ok else None), time.time() - start, threads, cpu


def generate(test, folder):
    out = os.path.join(folder, test["name"])
    os.makedirs(out, exist_ok=True)
    for stale in ("coverage.dat", "passed", "run.log", "gen.log"):
        if os.path.exists(os.path.join(out, stale)):
            os.remove(os.path.join(out, stale))
    start = time.time()
    if test["gen"] == "-":
        return True, 0.0, 0.0
    # one thread per job slot for the model's NumPy
    env = dict(os.environ, OMP_NUM_THREADS="1", OPENBLAS_NUM_THREADS="1", MKL_NUM_THREADS="1")
    with open(os.path.join(out, "gen.log"), "w") as log:
        code, cpu = execute(test["gen"].replace("{out}", out), shell=True, cwd=ROOT, stdout=log,
                            stderr=subprocess.STDOUT, env=env)
    return code == 0, time.time() - start, cpu


def simulate(test, binary, folder, listed):
    out = os.path.join(folder, test["name"])
    data = os.path.join(out, "coverage.dat")
    log_path = os.path.join(out, "run.log")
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
    # A listed known failure runs on past its first error to the testbench's verdict, so that every
    # failing line of its log can be held against the list.
    if listed:
        command.append("+verilator+error+limit+1000000")
    start = time.time()
    with open(log_path, "w") as log:
        code, cpu = execute(command, timeout=SIM_TIMEOUT, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    took = time.time() - start
    if code is None:
        return False, "wall-clock time-out", took, cpu, code
    text = open(log_path, errors="replace").read()
    if code != 0:
        return False, f"exit {code}", took, cpu, code
    if run_tests.PASS_LINE not in text:
        return False, "no pass line", took, cpu, code
    for word in run_tests.FAIL_WORDS:
        if word in text:
            return False, f"log contains '{word}'", took, cpu, code
    if not os.path.exists(data):
        return False, "no coverage file", took, cpu, code
    open(os.path.join(out, "passed"), "w").close()
    return True, "", took, cpu, code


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


def shipped_sources():
    """RTL source files of both builds, from their file lists."""
    sources = set()

    def walk(listing):
        for line in open(os.path.join(ROOT, listing)):
            line = line.split("//", 1)[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-f "):
                walk(line[3:].strip())
            elif line.endswith(".v") or line.endswith(".sv"):
                sources.add(line)

    for listing in SHIPPED:
        walk(listing)
    return sources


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
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--suites", choices=("list", "all", "unit", "top"), default="list",
                        help="list: the tests of dv/coverage/tests.txt (make coverage); all: every suite; "
                             "unit, top: the suites of the unit benches or of the top-level bench")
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
        report(build, rules, data_files, [], None, True)
        return

    # the model's own checks simulate nothing, so they have no coverage
    tests = [test for test in run_tests.read_suites(set()) if run_tests.simulates(test)]
    names = [test["name"] for test in tests]
    doubled = sorted({name for name in names if names.count(name) > 1})
    if doubled:
        sys.exit("tests named more than once: " + " ".join(doubled))
    wanted = list(args.names)
    if not wanted and args.suites == "list":
        wanted = read_test_list()
    missing = sorted(set(wanted) - set(names))
    if missing:
        sys.exit("no such tests: " + " ".join(missing))
    if wanted:
        tests = [test for test in tests if test["name"] in set(wanted)]
    if args.suites in ("unit", "top"):
        tests = [test for test in tests if is_top(test) == (args.suites == "top")]
    if not tests:
        sys.exit("no tests found")
    known = run_tests.read_known_failures()

    # one model per file list and top, each test's vectors written while the models build
    keys = sorted({compile_key(test) for test in tests}, key=lambda key: (not key[0].startswith("dv/tb/"), key))
    folders = {key: os.path.join(build, f"{key[1]}_{os.path.basename(key[0]).replace('.f', '')}") for key in keys}
    state = {key: dict(binary=None, built=False, waiting=[]) for key in keys}
    generated = {}
    outcome = {}
    times = []
    cpu_used = collections.Counter()
    pool = Pool(args.jobs)

    def start_sim(test):
        key = compile_key(test)
        binary = state[key]["binary"]
        if binary is None:
            outcome[test["name"]] = (False, f"build failed, log {folders[key]}/build.log", None)
            return
        pool.add(1, 1, lambda _given: simulate(test, binary, folders[key], test["name"] in known),
                 lambda result: sim_done(test, result))

    def sim_done(test, result):
        ok, why, took, cpu, code = result
        outcome[test["name"]] = (ok, why, code)
        _, gen_took, gen_cpu = generated[test["name"]]
        cpu_used["vectors"] += gen_cpu
        cpu_used["simulations"] += cpu
        times.append((took + gen_took, f"test  {test['name']}: vectors {gen_took:.0f} s ({gen_cpu:.0f} s CPU), "
                      f"simulation {took:.0f} s ({cpu:.0f} s CPU)"))

    def gen_done(test, result):
        generated[test["name"]] = result
        if not result[0]:
            outcome[test["name"]] = (False, "vector generation failed", None)
            return
        key = compile_key(test)
        if state[key]["built"]:
            start_sim(test)
        else:
            state[key]["waiting"].append(test)

    def build_done(key, result):
        binary, took, threads, cpu = result
        state[key]["binary"] = binary
        state[key]["built"] = True
        cpu_used["builds"] += cpu
        times.append((took * threads, f"build {os.path.basename(folders[key])}: {took:.0f} s on {threads} "
                      f"job slots ({cpu:.0f} s CPU){'' if binary else ', FAILED'}"))
        for test in state[key]["waiting"]:
            start_sim(test)
        state[key]["waiting"] = []

    # The two top-level builds and their tests are the longest chain, so they go first: the builds
    # on half the slots each, then simulations as soon as they can run, then the vectors of the
    # top-level tests, and the unit benches fill the gaps.
    for key in keys:
        top = key[0].startswith("dv/tb/")
        pool.add(0 if top else 3, max(1, args.jobs // 2) if top else 1,
                 lambda given, key=key: compile_build(key, folders[key], given),
                 lambda result, key=key: build_done(key, result))
    for test in tests:
        pool.add(2 if is_top(test) else 4, 1, lambda _given, test=test: generate(test, build_folder(test)),
                 lambda result, test=test: gen_done(test, result))

    def build_folder(test):
        return folders[compile_key(test)]

    pool.run()
    ran = time.time()

    failed = []
    expected = 0
    data_files = []
    lines = []
    for test in tests:
        ok, why, code = outcome[test["name"]]
        folder = os.path.join(build_folder(test), test["name"])
        if ok:
            data_files.append(os.path.join(folder, "coverage.dat"))
        verdict, note = run_tests.judge(test["name"], ok, code, os.path.join(folder, "run.log"), known)
        if verdict == "PASS":
            lines.append(f"PASS  {test['name']}")
        elif verdict == "KNOWN":
            expected += 1
            lines.append(f"KNOWN {test['name']} ({why}; listed: {note})")
        else:
            failed.append(test["name"])
            lines.append(f"FAIL  {test['name']} ({'; '.join(filter(None, (why, note)))}) log {folder}")
    with open(os.path.join(build, "tests.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(build, "times.txt"), "w") as handle:
        handle.write("\n".join(text for _, text in sorted(times, reverse=True)) + "\n")
    for line in lines:
        if not line.startswith("PASS"):
            print(line)
    print(f"{len(data_files)} of {len(tests)} tests passed, {len(failed)} failed, "
          f"{expected} known failures (list in {build}/tests.txt, "
          f"times in {build}/times.txt)")
    print(f"CPU time: builds {cpu_used['builds']:.0f} s, vectors {cpu_used['vectors']:.0f} s, "
          f"simulations {cpu_used['simulations']:.0f} s; wall {ran - start:.0f} s at -j {args.jobs}")
    report(build, rules, data_files, failed, (start, ran), not args.names and args.suites in ("list", "all"))


def report(build, rules, data_files, failed, clock, whole):
    problems = []
    if not data_files:
        sys.exit("COVERAGE FAILED: no coverage data")

    # merge, and keep the RTL's lines and branches
    merged = os.path.join(build, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        sys.exit(f"COVERAGE FAILED: verilator_coverage exit {result.returncode}\n{result.stdout[-2000:]}")
    points = read_points([merged])
    for kind in ("line", "branch", "user"):
        if not points[kind]:
            problems.append(f"no {kind} points in the merged data")
    excluded = {(rule["path"], number) for rule in rules for number in rule["lines"]}
    for rule in rules:
        number = next(iter(rule["lines"]))
        if not any(key[0] == rule["path"] and key[1] == number
                   for kind in ("line", "branch") for key in points[kind]):
            problems.append(f"exclusion {rule['path']}:{number} has no coverage point")

    # every file of the shipped builds that holds a process must be in the data of a full run
    if whole:
        measured = {key[0] for kind in ("line", "branch") for key in points[kind]}
        for source in sorted(shipped_sources() - measured):
            if re.search(r"\balways\b", open(os.path.join(ROOT, source)).read()):
                problems.append(f"no coverage points in {source}")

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
                missed[kind].append(f"{source}:{number} {key[2]} {key[3]}")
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
    print(f"excluded lines: {len(excluded)} ({os.path.relpath(EXCLUSIONS, ROOT)}); "
          f"missed points in {build}/missed.txt")

    # cover points, by checker file and label
    covers = collections.Counter()
    for key, count in points["user"].items():
        covers[(key[0], key[3])] += count
    unhit = sorted(key for key, count in covers.items() if count == 0)
    with open(os.path.join(build, "covers.txt"), "w") as handle:
        for (source, name), count in sorted(covers.items()):
            handle.write(f"{'HIT ' if count else 'MISS'}  {name:28} {count:9}  {source}\n")
    print(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit (counts in {build}/covers.txt)")
    for source, name in unhit:
        print(f"MISS  {name}  {source}")

    if clock:
        print(f"time: {time.time() - clock[0]:.0f} s")
    if failed:
        problems.append(f"{len(failed)} tests failed: " + " ".join(failed))
    if line_figure < GOAL:
        problems.append(f"line coverage {line_figure:.1f} % below {GOAL:.0f} %")
    if branch_figure < GOAL:
        problems.append(f"branch coverage {branch_figure:.1f} % below {GOAL:.0f} %")
    if unhit:
        problems.append(f"{len(unhit)} cover points not hit: " + " ".join(name for _, name in unhit))
    print("COVERAGE FAILED: " + "; ".join(problems) if problems else "COVERAGE PASSED")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
