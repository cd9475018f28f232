#!/usr/bin/env python3
"""Read the layout and equivalence reports of each unit and print one line per unit."""
import os
import re
import sys

CORNERS = ("WC", "BC")
UNTIMED = 1e29


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def check_unit(root, unit):
    problems = []
    fields = [unit]
    base = os.path.join(root, unit)

    summary = read(os.path.join(base, "synth", "summary.txt"))
    match = re.search(r"cells (\d+)", summary or "")
    if match:
        fields.append(f"cells {int(match.group(1)):,}")
    else:
        problems.append("no synthesis summary")

    # detailed route: the last count of the router's violations
    route_log = read(os.path.join(base, "flow", "logs", "asap7", unit, "base", "5_2_route.log"))
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", route_log or "")
    if counts:
        fields.append(f"drc {counts[-1]}")
        if int(counts[-1]) != 0:
            problems.append(f"{counts[-1]} router DRC violations")
    else:
        problems.append("no router violation count")

    # hold repair on the routed wires: slacks before it, and the cells it added
    routed_hold = read(os.path.join(base, "flow", "reports", "asap7", unit, "base", "5_2_route_hold.rpt"))
    if routed_hold is None:
        problems.append("no routed hold repair report")
    else:
        before = []
        for corner in CORNERS:
            match = re.search(rf"^before corner {corner} setup (\S+) hold (\S+)$", routed_hold, re.M)
            if match:
                before.append(f"{corner} {float(match.group(2)):+.1f}")
            else:
                problems.append(f"no {corner} line before the routed hold repair")
        match = re.search(r"^inserted (-?\d+) instances (\d+)$", routed_hold, re.M)
        if match:
            before.append(f"{int(match.group(1)):+,} cells")
        else:
            problems.append("no cell count of the routed hold repair")
        fields.append("routed hold before repair " + " ".join(before))

    # routed nets and slacks at both corners
    signoff = read(os.path.join(base, "flow", "reports", "asap7", unit, "base", "6_signoff.rpt"))
    if signoff is None:
        problems.append("no sign-off report")
        signoff = ""
    match = re.search(r"^routed (yes|no)$", signoff, re.M)
    if match:
        fields.append(f"routed {match.group(1)}")
        if match.group(1) != "yes":
            problems.append("unrouted nets")
    elif signoff:
        problems.append("no routing line")
    for corner in CORNERS:
        match = re.search(rf"^corner {corner} setup (\S+) hold (\S+)$", signoff, re.M)
        if not match:
            if signoff:
                problems.append(f"no {corner} slack line")
            continue
        setup, hold = float(match.group(1)), float(match.group(2))
        fields.append(f"{corner} setup {setup:+.1f} hold {hold:+.1f} ps")
        for kind, slack in (("setup", setup), ("hold", hold)):
            if abs(slack) >= UNTIMED:
                problems.append(f"no timed {kind} path at {corner}")
            elif slack < 0:
                problems.append(f"negative {kind} slack at {corner}")

    # recovery and removal of every asynchronous reset pin, at both corners
    match = re.search(r"^reset_pins (\d+) timed (\d+)$", signoff, re.M)
    no_reset = re.search(r"^reset_pins none$", signoff, re.M) is not None
    if no_reset:
        fields.append("no reset port")
    elif match:
        total, timed = int(match.group(1)), int(match.group(2))
        fields.append(f"reset pins {timed:,}/{total:,} timed")
        if total == 0:
            problems.append("no asynchronous reset pin")
        elif timed != total:
            problems.append(f"{total - timed} reset pins untimed")
    elif signoff:
        problems.append("no reset pin line")
    for corner in CORNERS:
        match = re.search(rf"^reset corner {corner} recovery (\S+) removal (\S+)$", signoff, re.M)
        if not match:
            if signoff:
                problems.append(f"no {corner} recovery line")
            continue
        if no_reset:
            if match.group(1) != "none" or match.group(2) != "none":
                problems.append(f"reset slack at {corner} without a reset port")
            continue
        figures = []
        for kind, text in (("recovery", match.group(1)), ("removal", match.group(2))):
            try:
                slack = float(text)
            except ValueError:
                problems.append(f"no timed {kind} path at {corner}")
                continue
            figures.append(f"{kind} {slack:+.1f}")
            if abs(slack) >= UNTIMED:
                problems.append(f"no timed {kind} path at {corner}")
            elif slack < 0:
                problems.append(f"negative {kind} slack at {corner}")
        fields.append(f"{corner} " + " ".join(figures) + " ps")
    match = re.search(r"^reset_tree buffers (\d+) area (\S+) depth (\d+)$", signoff, re.M)
    if match:
        fields.append(f"reset tree {int(match.group(1)):,} buffers {float(match.group(2)):.1f} um2 depth {match.group(3)}")
    elif signoff:
        problems.append("no reset tree line")

    # every port delay counts from the clock tree of the unit
    match = re.search(r"^port_delays (\d+) on_tree (\d+)$", signoff, re.M)
    if match:
        total, on_tree = int(match.group(1)), int(match.group(2))
        fields.append(f"port delays {on_tree}/{total} on tree")
        if total == 0 or on_tree != total:
            problems.append("port delays not counted from the clock tree")
    elif signoff:
        problems.append("no port delay line")

    # equivalence: only exit 0 with its verdict line is a proof
    exit_text = read(os.path.join(base, "eq", "exit.txt"))
    output = read(os.path.join(base, "eq", "eqcheck.out")) or ""
    verdict = re.search(r"Verdict: (\S+) \(exit (\d+)\)", output)
    if exit_text is None or not verdict:
        problems.append("no equivalence verdict")
    elif exit_text.strip() != "0" or verdict.group(1) != "EQUIVALENT" or verdict.group(2) != "0":
        problems.append(f"equivalence {verdict.group(1).lower()} (exit {exit_text.strip()})")
    else:
        golden_x = "golden_x: dont_care" in output
        fields.append("equivalent" + (" (x as don't-care)" if golden_x else ""))

    return fields, problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py OUTROOT UNIT...")
    root, units = sys.argv[1], sys.argv[2:]
    failed = 0
    for unit in units:
        fields, problems = check_unit(root, unit)
        status = "PASS" if not problems else "FAIL: " + ", ".join(problems)
        print("  ".join(fields + [status]))
        failed += bool(problems)
    print(f"{len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
