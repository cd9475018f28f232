#!/usr/bin/env python3
"""Check that a scenario reaches the DC snapshot's older estimate, and that the load shows.

Usage: dc_old.py SCENARIO VECTORS BUILD [--none]

A window armed within 2(N + CP) + 64 samples of its opening takes its snapshot
at T + 32 with the old bit set, and its snapshot slot loads the older
checkpoint C0 (conditioner document, DC estimate of a burst). The check runs
the reference model on the scenario again, once as it is and once with every
load dropped. It passes when some snapshot slot loads C0, no load falls in a
held slot (where the slot keeps its estimate instead), and the expected
outputs of the two runs differ, so a design that kept the live estimate fails
against the vectors. With --none it passes only when no snapshot slot loads
C0, the premise of a scenario whose snapshots all take the first term.
"""
import filecmp
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from mchmodel import vectors  # noqa: E402

COMPARED = ("sym.txt", "llr.txt", "rpt.txt")


def run(scenario, out, build, keep_loads, seen):
    original = vectors.dc_load_levels

    def levels(built):
        loads = original(built)
        if not keep_loads:
            return np.zeros_like(loads)
        held = vectors.dc_hold_levels(built)
        for cycle in np.flatnonzero(loads):
            seen[int(cycle)] = bool(held[cycle]) if cycle < len(held) else False
        return loads

    vectors.dc_load_levels = levels
    try:
        vectors.main([scenario, "--out", out, "--build", build, "--arith", "fixed"])
    finally:
        vectors.dc_load_levels = original


def main():
    if len(sys.argv) not in (4, 5) or sys.argv[4:] not in ([], ["--none"]):
        sys.exit(__doc__)
    scenario, folder, build = sys.argv[1:4]
    seen = {}
    loaded = os.path.join(folder, "dc_old", "loaded")
    dropped = os.path.join(folder, "dc_old", "dropped")
    run(scenario, loaded, build, True, seen)
    if sys.argv[4:] == ["--none"]:
        if seen:
            sys.exit(f"dc_old: snapshot slots in cycles {sorted(seen)} load the older checkpoint")
        print("dc_old: no snapshot slot loads the older checkpoint")
        return
    run(scenario, dropped, build, False, {})
    if not seen:
        sys.exit("dc_old: no snapshot slot loads the older checkpoint; the scenario no longer reaches its case")
    held = sorted(cycle for cycle, value in seen.items() if value)
    if held:
        sys.exit(f"dc_old: the load in cycles {held} falls in a held slot, which keeps its estimate")
    names = [name for name in COMPARED if os.path.exists(os.path.join(loaded, name))]
    if not names:
        sys.exit(f"dc_old: none of {', '.join(COMPARED)} was written")
    differing = [name for name in names if not filecmp.cmp(os.path.join(loaded, name), os.path.join(dropped, name),
                                                           shallow=False)]
    if not differing:
        sys.exit("dc_old: the expected outputs are the same without the load; the scenario does not show it")
    print(f"dc_old: loads in cycles {sorted(seen)}, outputs that differ without them: {', '.join(differing)}")


if __name__ == "__main__":
    main()
