#!/usr/bin/env python3
"""Prepare one top-level test folder: the checker file list and, for model tests, the vectors."""
import argparse
import glob
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def write_checker_list(out):
    # every bound checker is compiled with the design, including ones added after this list was written
    checkers = sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv")))
    with open(os.path.join(out, "checkers.f"), "w") as handle:
        for path in checkers:
            handle.write(os.path.relpath(path, ROOT) + "\n")
    print(f"{len(checkers)} checker files listed")


def write_vectors(out, scenario, build, arith, folder):
    env = dict(os.environ)
    env["PYTHONPATH"] = os.path.join(ROOT, "dv", "model") + os.pathsep + env.get("PYTHONPATH", "")
    target = os.path.join(out, folder)
    os.makedirs(target, exist_ok=True)
    command = [sys.executable, "-m", "mchmodel.vectors", scenario, "--out", target, "--build", build,
               "--arith", arith]
    print(" ".join(command))
    result = subprocess.run(command, cwd=ROOT, env=env)
    if result.returncode != 0:
        sys.exit(f"vector generation for {scenario} failed with exit {result.returncode}")


def write_truth(out, float_reference):
    # flat ground truth for the bench: tag present window_start cp offset model_frac float_frac
    truth = json.load(open(os.path.join(out, "vectors", "truth.json")))
    floating = {}
    if float_reference:
        for entry in json.load(open(os.path.join(out, "float", "truth.json"))):
            floating[entry["tag"]] = entry["model_frac"]
    with open(os.path.join(out, "vectors", "truth.txt"), "w") as handle:
        handle.write("# tag present window_start cp offset model_frac float_frac\n")
        for entry in truth:
            model_frac = entry.get("model_frac")
            float_frac = floating.get(entry["tag"])
            handle.write("%d %d %d %d %.6f %.6f %.6f\n" % (
                entry["tag"], int(entry["present"]), entry["last_short_window"], entry["cp"], entry["offset"],
                0.0 if model_frac is None else model_frac, 0.0 if float_frac is None else float_frac))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("scenario", nargs="?")
    parser.add_argument("--build", choices=("rx", "sync"), default="rx")
    parser.add_argument("--arith", choices=("fixed", "float"), default="fixed")
    parser.add_argument("--float-reference", action="store_true",
                        help="also run the floating-point twin, for the fractional error target")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    write_checker_list(args.out)
    if args.scenario:
        if not os.path.exists(args.scenario):
            sys.exit(f"scenario {args.scenario} does not exist")
        write_vectors(args.out, os.path.abspath(args.scenario), args.build, args.arith, "vectors")
        if args.float_reference:
            write_vectors(args.out, os.path.abspath(args.scenario), args.build, "float", "float")
        write_truth(args.out, args.float_reference)


if __name__ == "__main__":
    main()
