#!/usr/bin/env python3
"""Check that a scenario's windows reach the DC snapshot case it was written for.

Usage: dc_snapshot.py VECTORS

A window that opens on time freezes the DC estimate after its snapshot
sample start - 2(N + CP) - 32 (conditioner document, DC estimate of a
burst), which the scenario's windows keep later than their arm time plus 32
(dc_old.py --none checks that no snapshot takes the older estimate).
A bound burst's DC hold ends with its ``agc_hold``, and the DC stage of the
slot presented in cycle i samples the holds of cycle i + 1. The check passes
when every burst arrives after its window's snapshot sample, and some
window's snapshot slot comes after the hold of an earlier burst has fallen
and before its own burst's hold rises. The frozen estimate then carries what
the loop learned in the gap and nothing of either burst, which a design that
froze at the crossing or kept an older snapshot gets wrong against the
model.
"""
import json
import os
import sys

AHEAD = 32


def read_meta(path):
    meta = {}
    with open(path) as handle:
        for line in handle:
            if "=" in line:
                key, value = line.strip().split("=", 1)
                meta[key] = value
    if "first_time" not in meta:
        sys.exit(f"dc_snapshot: no first_time in {path}")
    return meta


def read_windows(path):
    windows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 2:
                sys.exit(f"dc_snapshot: unparsed line in {path}: {line.strip()}")
            desc = int(fields[1], 16)
            n = 1 << ((desc >> 16) & 0xF)
            cp = (desc >> 32) & 0x7FF
            start = (desc >> 64) & ((1 << 64) - 1)
            windows.append({"tag": desc & 0xFFFF, "snap": start - 2 * (n + cp) - AHEAD})
    return windows


def read_holds(path):
    """Cycles in which any chain's hold changes, with the OR over chains after the change."""
    level = {}
    changes = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 4:
                sys.exit(f"dc_snapshot: unparsed line in {path}: {line.strip()}")
            cycle, chain, kind, value = int(fields[0]), int(fields[1]), fields[2], int(fields[3])
            if kind == "hold":
                level[chain] = value
                changes.append((cycle, int(any(level.values()))))
    return changes


def held_spans(changes):
    """(first held slot, first unheld slot) of every stretch in which any chain is held."""
    last = {}
    for cycle, value in changes:
        last[cycle] = value
    spans = []
    rise = None
    for cycle, value in sorted(last.items()):
        slot = cycle - 1
        if value and rise is None:
            rise = slot
        elif not value and rise is not None:
            spans.append((rise, slot))
            rise = None
    if rise is not None:
        spans.append((rise, None))
    return spans


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    vectors = sys.argv[1]
    for name in ("meta.txt", "desc.txt", "agc.txt", "truth.json"):
        if not os.path.exists(os.path.join(vectors, name)):
            sys.exit(f"dc_snapshot: {name} is missing in {vectors}")
    first_time = int(read_meta(os.path.join(vectors, "meta.txt"))["first_time"])
    windows = {w["tag"]: w for w in read_windows(os.path.join(vectors, "desc.txt"))}
    spans = held_spans(read_holds(os.path.join(vectors, "agc.txt")))
    with open(os.path.join(vectors, "truth.json")) as handle:
        bursts = [b for b in json.load(handle) if b.get("present")]

    for burst in bursts:
        window = windows.get(burst["tag"])
        if window is None:
            sys.exit(f"dc_snapshot: no descriptor for burst {burst['tag']}")
        if burst["arrival"] <= window["snap"]:
            sys.exit(f"dc_snapshot: burst {burst['tag']} arrives at {burst['arrival']}, not after its "
                     f"snapshot sample {window['snap']}")

    for burst in bursts:
        snap_slot = windows[burst["tag"]]["snap"] - first_time
        before = [span for span in spans if span[1] is not None and span[1] <= snap_slot]
        inside = [span for span in spans if span[0] <= snap_slot and (span[1] is None or snap_slot < span[1])]
        after = [span for span in spans if span[0] > snap_slot]
        if before and not inside and after:
            print(f"dc_snapshot: burst {burst['tag']} snapshot slot {snap_slot} lies between the fall at slot "
                  f"{before[-1][1]} and its own hold from slot {after[0][0]}")
            return
    sys.exit("dc_snapshot: no snapshot slot lies in a gap after an earlier burst's hold; "
             "the scenario no longer reaches its case")


if __name__ == "__main__":
    main()
