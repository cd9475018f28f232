#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that should catch it."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import table  # noqa: E402

EQUIV = os.path.join(ROOT, "dv", "mutants", "equiv")
KNOWN_SURVIVORS = os.path.join(ROOT, "dv", "mutants", "known_survivors.txt")
MAX_WAIVERS = 2
ACCEPTED = ("killed", "equivalent", "waived")


def read_known_survivors():
    """Ids listed in known_survivors.txt with their reasons; a line without a reason is an error."""
    known = {}
    if not os.path.exists(KNOWN_SURVIVORS):
        return known
    for number, line in enumerate(open(KNOWN_SURVIVORS), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit("%s:%d: a known survivor needs its reason" % (KNOWN_SURVIVORS, number))
        known[name] = reason.strip()
    return known


def rewrite_filelist(source, copy_root, folder, rtl_only=False):
    """Copy a file list into folder with every rtl/ path pointing into the copy; return its path.

    With rtl_only the testbench and checkers (.sv) are left out, which is what the build check reads.
    """
    lines = []
    for raw in open(os.path.join(ROOT, source)):
        line = raw.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("-f "):
            nested = rewrite_filelist(line[3:].strip(), copy_root, folder, rtl_only)
            lines.append("-f " + nested)
        elif line.startswith("+incdir+"):
            path = line[len("+incdir+"):]
            if path.startswith("rtl/"):
                lines.append("+incdir+" + os.path.join(copy_root, path))
            elif not rtl_only:
                lines.append("+incdir+" + os.path.join(ROOT, path))
        elif line.startswith("rtl/"):
            lines.append(os.path.join(copy_root, line))
        elif line.startswith(("+", "-")):
            lines.append(line)
        elif not rtl_only or line.endswith(".v"):
            lines.append(os.path.join(ROOT, line))
    name = ("rtl_" if rtl_only else "") + os.path.basename(source)
    path = os.path.join(folder, name)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def prepare(folder, row=None):
    """Copy the RTL tree into folder and apply the row's change; return an error text or None."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    copy_root = os.path.join(folder, "tree")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy_root, "rtl"))
    if row is None:
        return None
    path = os.path.join(copy_root, row["file"])
    if not os.path.exists(path):
        return "line gone (no file %s)" % row["file"]
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        moved = [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(moved) == 1:
            return "line gone (the old text moved to line %d: draw.py --relocate follows it)" % moved[0]
        return ("line gone (line %s no longer reads as the table's old text: draw.py --retire takes the row "
                "out)" % row["line"])
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def builds(folder, test):
    """Elaborate the Verilog part of the test's file list with slang; return (ok, log path)."""
    copy_root = os.path.join(folder, "tree")
    filelist = rewrite_filelist(test["filelist"], copy_root, folder, rtl_only=True)
    log_path = os.path.join(folder, "build.log")
    with open(log_path, "w") as log:
        result = subprocess.run(["slang", "--quiet", "-f", filelist], cwd=ROOT, stdout=log,
                                stderr=subprocess.STDOUT)
    return result.returncode == 0, log_path


def simulate(folder, test, sim, timeout):
    """Run one test against the copy; return (verdict, detail) with verdict pass, fail or error."""
    copy_root = os.path.join(folder, "tree")
    filelist = rewrite_filelist(test["filelist"], copy_root, folder)
    out = os.path.join(folder, test["name"])
    os.makedirs(out, exist_ok=True)
    log_path = os.path.join(out, "run.log")
    with open(log_path, "w") as log:
        if test["gen"] != "-":
            command = test["gen"].replace("{out}", out)
            gen = subprocess.run(command, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            if gen.returncode != 0:
                return "error", "vector generation failed, log %s" % log_path
        plusargs = [arg.replace("{out}", out) for arg in test["plusargs"]]
        command = [sim, out, filelist, test["top"], test["seed"]] + plusargs
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "error", "wall-clock time-out after %d s" % timeout
        log.write(result.stdout)
    text = open(log_path).read()
    words = [word for word in run_tests.FAIL_WORDS if word in text]
    if result.returncode == 0 and run_tests.PASS_LINE in text and not words:
        return "pass", "log %s" % log_path
    # A failure counts only when the testbench, a checker or an assertion said so. A run that stops
    # without any of these (a build error in the simulator, a crash) decides nothing.
    if words:
        return "fail", "'%s', log %s" % (words[0], log_path)
    return "error", "simulator exit %d without a verdict, log %s" % (result.returncode, log_path)


def prove(row, folder, jobs, timeout):
    """Run the row's equivalence proof between rtl/ and the mutated copy; return (proved, detail)."""
    source = os.path.join(EQUIV, row["id"] + ".eqy")
    if not os.path.exists(source):
        return False, "no proof in dv/mutants/equiv"
    work = os.path.join(folder, "equiv")
    os.makedirs(work, exist_ok=True)
    config = open(source).read().replace("{gold}", ROOT).replace("{gate}", os.path.join(folder, "tree"))
    with open(os.path.join(work, "proof.eqy"), "w") as handle:
        handle.write(config)
    log_path = os.path.join(work, "proof.log")
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(["eqy", "-f", "-j", str(jobs), "proof.eqy"], cwd=work, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, "proof ran past %d s, log %s" % (timeout, log_path)
    if result.returncode != 0:
        return False, "proof failed (exit %d), log %s" % (result.returncode, log_path)
    return True, "proved equivalent, log %s" % log_path


def tidy(folder, keep):
    """Drop the simulator's compiled images under folder, which a full run would otherwise leave at
    several gigabytes; the copy, vectors and logs stay."""
    if keep:
        return
    for parent, names, _ in os.walk(folder):
        if "cache" in names:
            shutil.rmtree(os.path.join(parent, "cache"), ignore_errors=True)
            names.remove("cache")


def run_baseline(test, build, sim, timeout, keep):
    folder = os.path.join(build, "base", test["name"])
    prepare(folder)
    ok, log_path = builds(folder, test)
    if not ok:
        return "unmutated RTL does not elaborate, log %s" % log_path
    verdict, detail = simulate(folder, test, sim, timeout)
    tidy(folder, keep)
    if verdict != "pass":
        return "test fails on the unmutated RTL (%s)" % detail
    return None


def run_mutant(row, test, build, sim, timeout, proof_timeout, jobs, keep):
    folder = os.path.join(build, row["id"])
    start = time.time()
    problem = prepare(folder, row)
    if problem:
        return "line gone", problem, time.time() - start
    ok, log_path = builds(folder, test)
    if not ok:
        return "does not build", "log %s" % log_path, time.time() - start
    verdict, detail = simulate(folder, test, sim, timeout)
    tidy(folder, keep)
    took = time.time() - start
    if verdict == "fail":
        return "killed", detail, took
    if verdict == "pass":
        # a survivor passes only through a proof that it cannot be told apart from the design
        proved, proof = prove(row, folder, jobs, proof_timeout)
        return ("equivalent" if proved else "survived"), proof, time.time() - start
    return "no verdict", detail, took


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units whose rows run")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per simulation")
    # eqy starts one yosys run per partition, so a proof takes far longer than a simulation (M41 needs
    # about 220 s on one job)
    parser.add_argument("--proof-timeout", type=int, default=900, help="wall-clock seconds per equivalence proof")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--record", action="store_true", help="write the results into the status column")
    parser.add_argument("--test", default="", help="run the selected rows against this test instead")
    parser.add_argument("--keep", action="store_true", help="keep the simulator's compiled images")
    args = parser.parse_args()
    if args.test and args.record:
        sys.exit("--record keeps the table's own tests: it cannot go with --test")

    rows = table.read()
    known = read_known_survivors()
    strays = sorted(set(known) - {row["id"] for row in rows})
    if strays:
        sys.exit("known_survivors.txt names rows that are not in the table: " + ", ".join(strays))
    waivers = [row for row in rows if row["status"] == "waived"]
    selected = rows
    if args.units:
        units = set(args.units.split(","))
        selected = [row for row in selected if row["unit"] in units]
    if args.ids:
        ids = set(args.ids.split(","))
        selected = [row for row in selected if row["id"] in ids]
    if not selected:
        sys.exit("no mutant rows selected")
    if args.test:
        selected = [dict(row, test=args.test) for row in selected]

    sim = os.path.join(ROOT, os.environ.get("MCH_SIM", "tools/sim.sh"))
    build = os.path.abspath(args.build)
    tests = {test["name"]: test for test in run_tests.read_suites({row["test"] for row in selected})}
    start = time.time()

    # unmutated copies first: a test that fails there decides nothing about a mutant
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {name: pool.submit(run_baseline, test, build, sim, args.timeout, args.keep)
                   for name, test in tests.items()}
        baseline = {name: future.result() for name, future in futures.items()}

        results = {}
        futures = {}
        for row in selected:
            test = tests.get(row["test"])
            if test is None:
                results[row["id"]] = ("no verdict", "no test named '%s' in dv/**/*.tests" % row["test"], 0.0)
            elif baseline[row["test"]]:
                results[row["id"]] = ("no verdict", baseline[row["test"]], 0.0)
            else:
                futures[row["id"]] = pool.submit(run_mutant, row, test, build, sim, args.timeout,
                                                 args.proof_timeout, max(1, args.jobs // 2), args.keep)
        for key, future in futures.items():
            results[key] = future.result()

    counts = {}
    passed = failed = 0
    for row in selected:
        result, detail, took = results[row["id"]]
        if result == "survived" and row["status"] == "waived":
            result, detail = "waived", row["note"]
        # a listed survivor is reported as one and leaves the verdict alone; it is not a pass
        listed = result == "survived" and row["id"] in known
        counts["known survivor" if listed else result] = counts.get("known survivor" if listed else result, 0) + 1
        if listed:
            verdict = "KNOWN"
            detail = "known survivor: " + known[row["id"]]
        elif result in ACCEPTED:
            verdict = "PASS"
            passed += 1
        else:
            verdict = "FAIL"
            failed += 1
        print("%-5s %-10s %-6s %-8s %-26s %-8s %s" % (
            verdict, result, row["id"], row["unit"], row["test"], "(%.0f s)" % took, detail))
        if row["id"] in known and result != "survived":
            print("note  %s is listed in %s but ended %s" % (row["id"], os.path.relpath(KNOWN_SURVIVORS, ROOT),
                                                           result))
        if args.record and row["status"] != "waived":
            row["status"] = result
    if args.record:
        table.write(rows)

    if len(waivers) > MAX_WAIVERS:
        print("FAIL the table waives %d mutants, at most %d are allowed" % (len(waivers), MAX_WAIVERS))
        failed += 1
    print("mutants: " + ", ".join("%s %d" % item for item in sorted(counts.items())) +
          " in %.0f s" % (time.time() - start))
    print("%d passed, %d failed, %d known survivors" % (passed, failed, counts.get("known survivor", 0)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
