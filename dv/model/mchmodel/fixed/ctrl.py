"""Burst controller outcomes: descriptor validity, statuses and report fields."""
from .. import defs


WARMUP_EXTRA = 64
ABORT_GUARD = 128
ARM_LATENCY = 5


def span_of(descriptor, span_register):
    """Effective span: SPAN[11:0], or N/2 + CP where that is zero or larger."""
    limit = descriptor.n // 2 + descriptor.cp
    value = span_register & 0xFFF
    return limit if value == 0 or value > limit else value


def backlog(descriptor, span):
    n = descriptor.n
    return n + descriptor.cp + descriptor.win + span + span // 2 + 192 + n // 2 + 256


def cp_low(n):
    """L(N), the smallest legal CP of an FFT size: MCH_CP_LOW_<N>, or the fixed bound where no size has one."""
    name = "MCH_CP_LOW_%d" % n
    if name in defs.DEFS:
        return defs.DEFS[name]
    # a table under another name must not fall back to the fixed bound unnoticed
    if any("CP_LOW" in key for key in defs.DEFS):
        raise KeyError("%s is missing from the include files" % name)
    return defs.MCH_CP_MIN


def invalid_reasons(descriptor, span_register=0):
    """Every descriptor rule of the controller document broken, as short names; empty when legal.

    Reserved bits, the modulation and the table set are not checked.
    """
    reasons = []
    nlog2 = descriptor.nlog2
    if not defs.MCH_NLOG2_MIN <= nlog2 <= defs.MCH_NLOG2_MAX:
        reasons.append("nlog2")
    n = 1 << min(max(nlog2, defs.MCH_NLOG2_MIN), defs.MCH_NLOG2_MAX)
    if descriptor.chains == 0:
        reasons.append("chains")
    if not 1 <= descriptor.pairs <= defs.MCH_PAIRS_MAX:
        reasons.append("pairs")
    cp = descriptor.cp
    if cp % 8 or cp < cp_low(n) or cp > n // 4:
        reasons.append("cp")
    if not 1 <= descriptor.win <= defs.MCH_WIN_MAX:
        reasons.append("win")
    if descriptor.pairs > 1 and descriptor.space < 2:
        reasons.append("space")
    if descriptor.ndata < 1:
        reasons.append("ndata")
    if descriptor.used % 2 or not 2 <= descriptor.used <= n - 2:
        reasons.append("used")
    if not defs.MCH_DESC_PSPACE_MIN <= descriptor.pspace <= defs.MCH_DESC_PSPACE_MAX:
        reasons.append("pspace")
    if not defs.MCH_DESC_PPERIOD_MIN <= descriptor.pper <= defs.MCH_DESC_PPERIOD_MAX:
        reasons.append("pper")
    if reasons:
        return reasons
    span = span_of(descriptor, span_register)
    n = descriptor.n
    if descriptor.pairs > 1 and descriptor.win + 2 * span > descriptor.space * (n + cp):
        reasons.append("pass_overlap")
    if backlog(descriptor, span) > defs.MCH_BACKLOG_LIMIT:
        reasons.append("backlog")
    return reasons


def reserved_mask():
    """Bits of the 256-bit descriptor that no field covers; they must be zero."""
    from ..desc import DESC_FIELDS
    covered = 0
    for lsb, width, _signed in DESC_FIELDS.values():
        covered |= ((1 << width) - 1) << lsb
    return ((1 << defs.MCH_DESC_W) - 1) & ~covered


def opening(arm_time, descriptor):
    """(late, open time, nothing left) from the arm time T, as the arming pipeline forms them."""
    mask = (1 << 64) - 1
    ready = (arm_time + descriptor.n + descriptor.cp + WARMUP_EXTRA) & mask
    late = ready > descriptor.start
    open_time = ready if late else descriptor.start
    nothing_left = late and ready >= ((descriptor.start + descriptor.win) & mask)
    return late, open_time, nothing_left


def lead(arm_time, descriptor):
    """Positions from the earliest opening T + N + CP + 64 to the opening, saturated, zero when late."""
    late, open_time, _nothing = opening(arm_time, descriptor)
    if late:
        return 0
    ready = arm_time + descriptor.n + descriptor.cp + WARMUP_EXTRA
    return min(open_time - ready, (1 << defs.MCH_ARM_LEAD_W) - 1)


def searched(descriptor, open_time):
    """W', the positions a window searches: O .. start + W - 1, so a late window searches what is left."""
    return descriptor.start + descriptor.win - open_time if open_time > descriptor.start else descriptor.win


# samples from a window's DC snapshot time back to open - 2(N + CP) (burst controller document, DC snapshot
# time and hold)
DC_SNAP_AHEAD = defs.MCH_DC_SNAP_AHEAD


def dc_snapshot_time(open_time, descriptor):
    """The snapshot time s = open - 2(N + CP) - 32 of an armed window, or 0 where that is negative."""
    return max(open_time - 2 * (descriptor.n + descriptor.cp) - DC_SNAP_AHEAD, 0)


def dc_snapshot(open_time, descriptor, arm_time):
    """(s, old) of an armed window: s = max(open - 2(N + CP) - 32, T + 32), and ctrl_dc_snap_old, set when
    the second term governs (it is at least the first, or the first is negative)."""
    first = open_time - 2 * (descriptor.n + descriptor.cp) - DC_SNAP_AHEAD
    second = arm_time + DC_SNAP_AHEAD
    return max(first, second), second >= first or first < 0
