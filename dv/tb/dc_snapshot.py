#!/usr/bin/env python3
"""Check that a scenario's holds reach the DC snapshot case it was written for.

Usage: dc_snapshot.py VECTORS

The DC stage of slot i samples ``agc_hold`` of cycle i + 1, and the
snapshot count advances only in unheld slots (conditioner document, DC
estimate of a burst). The check passes when some chain's hold rises with
the count at 1,023 after at least four snapshots, so that every held slot
of that burst carries the count at which a snapshot is due, and the same
chain's hold rises again later. A design that took snapshots in held slots
then loads a different estimate at the second rise than the model does.
"""
import os
import sys

PERIOD = 1024
SNAPSHOTS = 4


def hold_changes(path):
    changes = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 4:
                sys.exit(f"dc_snapshot: unparsed line in {path}: {line.strip()}")
            cycle, chain, kind, value = int(fields[0]), int(fields[1]), fields[2], int(fields[3])
            if kind == "hold":
                changes.setdefault(chain, []).append((cycle, value))
    return changes


def rises(changes):
    """(first held slot, unheld slots before it) for every rise of one chain."""
    found = []
    held_total = 0
    level, since = 0, 0
    for cycle, value in sorted(changes):
        slot = cycle - 1
        if value and not level:
            found.append((slot, slot - held_total))
            since = slot
        elif level and not value:
            held_total += slot - since
        level = value
    return found


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    path = os.path.join(sys.argv[1], "agc.txt")
    if not os.path.exists(path):
        sys.exit(f"dc_snapshot: {path} is missing")
    for chain, changes in sorted(hold_changes(path).items()):
        found = rises(changes)
        for index, (slot, unheld) in enumerate(found):
            due = unheld % PERIOD == PERIOD - 1 and unheld >= SNAPSHOTS * PERIOD
            if due and index + 1 < len(found):
                later_slot, later_unheld = found[index + 1]
                print(f"dc_snapshot: chain {chain} rises at slot {slot} with {unheld} unheld slots before it "
                      f"(count {unheld % PERIOD}), and again at slot {later_slot} ({later_unheld} unheld)")
                return
    sys.exit("dc_snapshot: no hold rises with the snapshot count at 1,023 and rises again later; "
             "the scenario no longer reaches its case")


if __name__ == "__main__":
    main()
