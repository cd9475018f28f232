"""Binding region of a window, the own-term check and the older DC estimate of an early snapshot."""
import numpy as np

from mchmodel import defs, timing_sweep
from mchmodel.desc import Descriptor
from mchmodel.fixed import cond, ctrl, dcor


def _inside_cp(t, cp):
    return t is not None and 1 <= t <= cp


def check_peak_in_left_allowance_found():
    # on time with lead 300 at N = 1,024, CP = 128: the burst 40 positions before the opening peaks left of
    # the window proper, and both chains bind it inside its CP
    for twin in (False, True):
        decision, t, _first = timing_sweep.bind_decision("ontime", 10, 128, 1, -40, 5, 3.0, twin=twin)
        span = 1024 // 2 + 128
        assert decision["found"] and decision["refused"] is None, decision["refused"]
        assert span - 128 <= decision["ip"] < span, decision["ip"]
        assert _inside_cp(t, 128), t
        # the lag record starts g = CP positions before the opening, so the lags are read at j itself
        assert -128 <= decision["lag_index"] < 0 and decision["lag_entry"] == decision["lag_index"] + 128
        if not twin:
            assert not decision["flags"] & (1 << 9)


def check_burst_refused_by_lag_index():
    # a late window: a burst 150 positions before the earliest opening decides below -(a + CP/2)
    decision, _t, _first = timing_sweep.bind_decision("late", 10, 128, 1, -128 - 150, 7, -5.0)
    early = min(64, 0 + defs.MCH_REACH_EARLY)
    assert not decision["found"] and decision["refused"] == "region"
    assert decision["lag_index"] < -(early + 64), decision["lag_index"]
    # an on-time window: a burst a CP and 60 positions past the window decides past W' - 1
    decision, _t, _first = timing_sweep.bind_decision("ontime", 10, 128, 1, 256 + 128 + 60, 7, -5.0)
    assert not decision["found"] and decision["refused"] == "region"
    assert decision["lag_index"] > 255, decision["lag_index"]
    # the same burst at the opening is bound
    decision, t, _first = timing_sweep.bind_decision("ontime", 10, 128, 1, 0, 7, -5.0)
    assert decision["found"] and _inside_cp(t, 128)


def check_three_pairs_one_spacing_off_refused_by_own_terms():
    # K = 3, S = 2, 256-QAM: the summed curve peaks inside the window through a neighbouring pair, and only
    # the own terms of the first and last passes tell that the burst lies a spacing away
    n, cp = 1024, 128
    spacing = timing_sweep.SPACE * (n + cp)
    for twin in (False, True):
        for shift in (-spacing, spacing):
            decision, _t, _first = timing_sweep.bind_decision("ontime", 10, cp, 3, shift, 11, 12.5, mod=3,
                                                              twin=twin)
            assert not decision["found"] and decision["refused"] == "passes", (twin, shift, decision["refused"])
            assert abs(decision["e0"] - decision["el"]) > defs.MCH_PASS_SPREAD
            early = min(cp // 2, 300 + defs.MCH_REACH_EARLY)
            assert -(early + cp // 2) <= decision["lag_index"] <= 255
        decision, t, _first = timing_sweep.bind_decision("ontime", 10, cp, 3, 0, 11, 12.5, mod=3, twin=twin)
        assert decision["found"] and _inside_cp(t, cp)
        assert abs(decision["e0"] - decision["el"]) <= defs.MCH_PASS_SPREAD


def check_own_term_bit_length():
    assert [dcor.own_bits(value) for value in (0, 1, 2, 3, 4, (1 << 29) + 5, (1 << 30) - 1)] == [0, 1, 2, 2, 3, 30,
                                                                                                30]
    # a position that pass 0 never delivered reads e0 = 0: a window whose pass 0 starts before the first beat
    # (base 2,240, pass 1 from 2,816), with a plateau that only pass 1 sees
    metric = np.zeros(3000, dtype=np.int64)
    metric[250:330] = int(1.5 * 65536)
    decision = dcor.decide(metric, np.zeros((3000, 3, 2), dtype=np.int64), 2700, 2400, 8, 32, 64, 2, 2, 160,
                           0xD000, 0xF333, 0, 0x2000, lead=0)
    assert decision["e0"] == 0 and decision["el"] > 20 and decision["refused"] == "passes", decision["refused"]


def _bump_window(centre, span, z, cp=32, win=64, open_time=1000, twin=False):
    """A window at N = 256 on one wide metric bump, whose curve stays above 0.25 of its peak for more than
    the span on both sides, with the lag of each position set to the position itself."""
    count = 1600
    positions = np.arange(count)
    metric = np.round(1.5 * 65536 * np.exp(-((positions - centre) / 60.0) ** 2)).astype(np.int64)
    lags = np.zeros((count, 3, 2), dtype=np.int64)
    lags[:, 0, 0] = positions
    backoff = (512 * z) << 16
    assert dcor.backoff_samples(backoff, 8, cp) == z
    if twin:
        from mchmodel.floating import chain as float_chain
        return float_chain.decide(metric / 65536.0, lags[:, :, 0].astype(complex), 0, open_time, 8, cp, win, 1, 2,
                                  span, 0.25, 0.15, z, 0.5, lead=1000)
    return dcor.decide(metric, lags, 0, open_time, 8, cp, win, 1, 2, span, 0x4000, 0x2666, backoff, 0x8000,
                       lead=1000)


def check_cut_span_found_on_peak():
    # SPAN = 48 > CP: g = 32. Both searches end at their span limits, the midpoint is the peak, and the lags
    # are read at O + j
    for twin in (False, True):
        decision = _bump_window(1000 + 20 - 15, 48, 0, twin=twin)
        ip = decision["ip"]
        assert decision["found"] and 48 <= ip <= 48 + 63, (ip, decision["refused"])
        assert (decision["left"], decision["right"]) == (ip - 48, ip + 48)
        assert decision["lag_index"] == ip - 48
        lag = decision["lags"][0, 0] if not twin else decision["lags"][0].real
        assert lag == 1000 + decision["lag_index"]


def check_clamped_or_cut_search_refused():
    # a peak in the left allowance whose scan reaches index 0 without an edge, and one in the right allowance
    # whose search stops at the last position short of ip + span, are refused; a peak on the opening is found
    for twin in (False, True):
        early = _bump_window(1000 - 20 - 15, 48, 0, twin=twin)
        assert early["ip"] < 48 and not early["found"] and early["refused"] == "edge", (early["ip"], early["refused"])
        late = _bump_window(1000 + 64 + 20 - 15, 48, 0, twin=twin)
        assert late["ip"] > 48 + 63 and not late["found"] and late["refused"] == "edge", (late["ip"], late["refused"])
    for centre in range(1000 - 20, 1000 + 20):
        decision = _bump_window(centre - 15, 48, 0)
        if decision["ip"] == 48:
            assert decision["found"] and decision["left"] == 0
            break
    else:
        raise AssertionError("no bump puts the peak on the opening")


def check_lag_record_before_opening():
    # SPAN = 16 <= CP = 32: g = 15. With a back-off of 25 and the midpoint on the peak, j runs from -25 up, so
    # j >= -15 reads its own lag and j < -15 reads O - 15 with window_clamp set
    seen = set()
    for centre in range(1000 - 15, 1000 + 15):
        decision = _bump_window(centre, 16, 25)
        if not decision["found"]:
            assert decision["refused"] == "edge" and decision["ip"] < 16, (decision["ip"], decision["refused"])
            continue
        j = decision["lag_index"]
        clamp = j < -15
        assert bool(decision["flags"] & (1 << 9)) == clamp, j
        assert decision["lags"][0, 0] == 1000 + max(j, -15), (j, decision["lags"][0, 0])
        seen.add(clamp)
    assert seen == {False, True}, seen


def check_snapshot_old_flag():
    descriptor = Descriptor(nlog2=10, cp=128, win=256, start=20000)
    # the first term governs well ahead of the window
    assert ctrl.dc_snapshot(20000, descriptor, 10000) == (20000 - 2 * 1152 - 32, False)
    # the second term governs when armed late or just in time, a tie included
    arm = 20000 - 2 * 1152 - 64
    assert ctrl.dc_snapshot(20000, descriptor, arm) == (arm + 32, True)
    assert ctrl.dc_snapshot(20000, descriptor, arm + 1) == (arm + 33, True)
    assert ctrl.dc_snapshot(20000, descriptor, arm - 1) == (arm + 32, False)
    # a negative first term
    assert ctrl.dc_snapshot(1000, descriptor, 0) == (32, True)


def _plain_accumulator(samples, shift, upto):
    """acc as it enters slot ``upto`` of a loop that learns every slot from zero."""
    _y, state = cond.dc_removal(samples[:upto], shift, np.zeros(upto, dtype=bool), (0, 0))
    return state


def _loaded(samples, shift, times, snapshot, hold_after=True, hold_at=False):
    hold = np.zeros(len(samples), dtype=bool)
    if hold_after:
        hold[snapshot + 1:] = True
    hold[snapshot] = hold_at
    load = np.zeros(len(samples), dtype=bool)
    load[snapshot] = True
    marks = cond.checkpoint_slots(times, len(samples))
    loops = [cond.DcLoop(), cond.DcLoop()]
    y = cond.dc_run(samples, shift, hold, loops, marks, load)
    return y, (loops[0].accumulator, loops[1].accumulator)


def check_dc_checkpoint_load():
    rng = np.random.default_rng(41)
    count = 3000
    shift = 6
    samples = np.stack([rng.integers(-300, 300, count) + 40, rng.integers(-300, 300, count) - 25], axis=-1)
    first_time = 100000 + 37
    times = first_time + np.arange(count)
    period = 1 << defs.MCH_DC_CKPT_LOG2
    on_boundary = period * (first_time // period + 4)
    for snapshot_time in (first_time + 1500, on_boundary, on_boundary - 1, on_boundary + 1):
        assert first_time + 2 * period <= snapshot_time < first_time + count - 1
        snapshot = snapshot_time - first_time
        boundary = period * (snapshot_time // period) - period
        y, state = _loaded(samples, shift, times, snapshot)
        # the load holds exactly the slots before b = P floor(s / P) - P
        assert state == _plain_accumulator(samples, shift, boundary - first_time), snapshot_time
        assert period <= snapshot_time - boundary < 2 * period
        # the snapshot slot's own output uses the estimate it entered with, the next one the loaded estimate
        live, _ = cond.dc_removal(samples, shift, np.zeros(count, dtype=bool), (0, 0))
        assert np.array_equal(y[:snapshot + 1], live[:snapshot + 1])
        assert tuple(y[snapshot + 1]) == (samples[snapshot + 1, 0] - (state[0] >> shift),
                                          samples[snapshot + 1, 1] - (state[1] >> shift))
        # a held snapshot slot keeps the estimate it entered with, and the freeze holds that
        _y, held_state = _loaded(samples, shift, times, snapshot, hold_at=True)
        assert held_state == _plain_accumulator(samples, shift, snapshot)
    # the same snapshot slot without the old bit keeps the estimate that learned through it
    snapshot = 1500
    hold = np.zeros(count, dtype=bool)
    hold[snapshot + 1:] = True
    _y, state = cond.dc_removal(samples, shift, hold, (0, 0), cond.checkpoint_slots(times, count), None)
    assert state == _plain_accumulator(samples, shift, snapshot + 1)


def check_dc_clear_drops_checkpoints():
    period = 1 << defs.MCH_DC_CKPT_LOG2
    loop = cond.DcLoop()

    def run(values, start, enabled=True, load_at=None):
        for index, x in enumerate(values):
            time = start + index
            if not enabled:
                loop.clear()
                continue
            loop.slot(x, 4, False, (time & (period - 1)) == 0, time == load_at)

    run([500] * (3 * period), 0)
    assert loop.older != 0 and loop.newer != 0 and loop.accumulator != 0
    # DC_EN low for a few slots clears acc and both checkpoints
    run([500] * 10, 3 * period, enabled=False)
    assert (loop.accumulator, loop.newer, loop.older) == (0, 0, 0)
    # one checkpoint after the clear leaves C0 cleared, so a load then gives the cleared estimate
    start = 3 * period + 10
    run([500] * (period + 11), start, load_at=start + period + 10)
    assert loop.accumulator == 0
    # a second checkpoint brings C0 the estimate of the first one after the clear
    loop.clear()
    run([500] * (2 * period), 0)
    reference = cond.DcLoop()
    for time in range(period):
        reference.slot(500, 4, False)
    run([500], 2 * period, load_at=2 * period)
    assert loop.accumulator == reference.accumulator
