#!/usr/bin/env python3
"""Check that a scenario's AGC loop steps once in the intended quarter of a burst's short preamble.

Usage: agc_quarter.py VECTORS TAG QUARTER [--chains MASK]

A change of a chain's ``agc_gain`` in cycle c is the step of the slot
presented in cycle c - 5, and the front end applies the new word from the
sample presented in cycle c + latency (conditioner document, Hold and timing
at the ports). We call that sample the step sample. The check passes when,
inside the last pair's short preamble of burst TAG (its CP and N samples),
exactly the chains of MASK step, each of them once, and every step sample
lies in quarter QUARTER of the N samples after the CP. MASK defaults to the
burst's own chains.
"""
import argparse
import json
import os
import sys

# conditioner latency from the slot's input cycle to its gain change
COND_LATENCY = 5


def data_lines(path):
    if not os.path.exists(path):
        sys.exit(f"agc_quarter: {path} is missing")
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def gain_changes(path):
    changes = []
    for fields in data_lines(path):
        if len(fields) != 4:
            sys.exit(f"agc_quarter: unparsed line in {path}: {' '.join(fields)}")
        if fields[2] == "gain":
            changes.append((int(fields[0]), int(fields[1]), int(fields[3])))
    return changes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("vectors")
    parser.add_argument("tag", type=int)
    parser.add_argument("quarter", type=int, choices=range(4))
    parser.add_argument("--chains", type=lambda text: int(text, 0), default=None)
    args = parser.parse_args()

    meta = dict(fields[0].split("=", 1) for fields in data_lines(os.path.join(args.vectors, "meta.txt")))
    first_time = int(meta["first_time"])
    samples = int(meta["samples"])
    # a cycle is a sample only without idle cycles
    if len(data_lines(os.path.join(args.vectors, "adc.txt"))) != samples:
        sys.exit("agc_quarter: the scenario has idle cycles, which this check does not place")
    frontend = data_lines(os.path.join(args.vectors, "frontend.txt"))
    latency = int(frontend[0][0])

    truth = json.load(open(os.path.join(args.vectors, "truth.json")))
    entry = next((item for item in truth if item["tag"] == args.tag), None)
    if entry is None:
        sys.exit(f"agc_quarter: no burst with tag {args.tag}")
    descriptors = data_lines(os.path.join(args.vectors, "desc.txt"))
    word = int(descriptors[truth.index(entry)][1], 16)
    burst_chains = (word >> 20) & 0xF
    wanted = burst_chains if args.chains is None else args.chains
    cp = entry["cp"]
    n = entry["position"] - entry["arrival"] - cp + 1
    body = entry["last_short_window"]
    quarter_length = n // 4
    print(f"agc_quarter: tag {args.tag}, N {n}, CP {cp}, short preamble {body - cp} to {body + n - 1}, quarters "
          + ", ".join(f"{body + q * quarter_length}" for q in range(4)))

    stepped = {}
    for cycle, chain, gain in gain_changes(os.path.join(args.vectors, "agc.txt")):
        if not (burst_chains >> chain) & 1:
            continue
        sample = first_time + cycle + latency
        if body - cp <= sample < body + n:
            offset = sample - body
            quarter = offset // quarter_length if offset >= 0 else None
            slot = first_time + cycle - COND_LATENCY
            where = "the CP" if quarter is None else f"quarter {quarter}"
            print(f"agc_quarter: chain {chain} steps to word {gain} at slot {slot}, step sample {sample} "
                  f"(CP end + {offset}), {where}")
            stepped.setdefault(chain, []).append(quarter)

    failures = []
    mask = sum(1 << chain for chain in stepped)
    if mask != wanted:
        failures.append(f"chains 0x{mask:x} step in the short preamble, 0x{wanted:x} expected")
    for chain, quarters in sorted(stepped.items()):
        if len(quarters) != 1:
            failures.append(f"chain {chain} steps {len(quarters)} times in the short preamble")
        elif quarters[0] != args.quarter:
            failures.append(f"chain {chain} steps in quarter {quarters[0]}, quarter {args.quarter} expected")
    if failures:
        sys.exit("agc_quarter: " + "; ".join(failures) + "; the scenario no longer reaches its case")


if __name__ == "__main__":
    main()
