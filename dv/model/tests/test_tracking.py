"""Drift loop of tracking and long bursts with a clock offset at the reset registers."""
import numpy as np

from mchmodel import metrics, targets
from mchmodel.fixed import eqdm, track
from mchmodel.fixed.arith import wrap
from mchmodel.registers import Registers


def _run_loop(loop_word, drift, nlog2=10):
    """Feed the loop exact drift measurements; returns (P used by each symbol, D after each update)."""
    n = 1 << nlog2
    state = track.LoopState()
    predictions = []
    used, after = [], []
    for j, target in enumerate(drift):
        drift_used = predictions[j - 2] if j >= 2 else 0
        # r_m chosen so that the measured drift is exactly the target
        r_m = (drift_used - target) * (1 << 16) // n
        track.loop_update(state, 0, r_m, drift_used, 0, 0, nlog2, n // 8, 0, loop_word, 0x20)
        predictions.append(state.predicted)
        used.append(drift_used)
        after.append(state.drift)
    return np.array(used), np.array(after)


def check_first_order_when_rate_gain_is_zero():
    rng = np.random.default_rng(5)
    drift = np.cumsum(rng.integers(-40, 41, 200))
    for kt in (0, 2, 3, 6):
        used, after = _run_loop(kt << 8 | 4, drift)
        expected = 0
        history = []
        for j, target in enumerate(drift):
            expected = int(wrap(expected + ((int(target) - expected) >> kt), 16))
            history.append(expected)
            assert after[j] == expected, (kt, j, after[j], expected)
            assert used[j] == (history[j - 2] if j >= 2 else 0)


def check_reset_loop_follows_a_constant_rate():
    loop_word = Registers().shadow["TRK_LOOP"]
    assert (loop_word >> 12) & 0xF, "the reset loop must track the drift rate"
    # 20 ppm at N = 1,024, CP = 128 and 100 ppm at N = 256, CP = 32, in 2^-8 samples per symbol
    for rate in (256 * 20e-6 * 1152, -256 * 100e-6 * 288, 256 * 250e-6 * 1152):
        drift = np.round(rate * np.arange(300)).astype(np.int64)
        used, _after = _run_loop(loop_word, drift)
        residual = np.abs(drift - used)
        assert residual.max() <= 4.3 * abs(rate) + 4, (rate, residual.max())
        assert residual[90:].max() <= 3, (rate, residual[90:].max())
    # the first-order loop at the old reset gain lags by 2^kt + 1 symbols of drift
    rate = 256 * 20e-6 * 1152
    used, _after = _run_loop(0x0604, np.round(rate * np.arange(300)).astype(np.int64))
    assert abs(rate * 299 - used[-1]) > 60 * rate


def _long_bursts(count, ndata):
    targets.KINDS["evm_long_check"] = dict(targets.KINDS["evm"], ndata=ndata)
    rows = []
    for index in range(count):
        registers = Registers()
        for chain in range(4):
            registers.cond[chain]["CTRL"] = 0x4008
        draw = 700000 + index
        rows.append(targets.one_burst("evm_long_check", np.random.default_rng(draw), draw, registers))
    return rows


def check_long_burst_evm_holds_at_reset_registers():
    """90 data symbols at 20 ppm: the EVM of the last ten symbols stays near the first ten's, in both chains."""
    ndata = 90
    rows = _long_bursts(2, ndata)
    fixed_points = {j: [] for j in range(ndata)}
    float_points = {j: [] for j in range(ndata)}
    references = {j: [] for j in range(ndata)}
    for fixed, floating, truth in rows:
        assert fixed.status == 0 and floating["status"] == 0
        signal = truth["signal"]
        for j, entry in enumerate(fixed.symbols):
            points, _gain, _lmax = eqdm.equalize(entry["y"], entry["h"], fixed.noise, 1)
            fixed_points[j].append((points[:, 0] + 1j * points[:, 1]) / 8192.0)
            float_points[j].append(floating["symbols"][j]["points"])
            references[j].append(signal.spectra[signal.numerology.first_data_symbol() + j, signal.data_bins[j]])

    def evm(points, symbols):
        return metrics.evm_db([p for j in symbols for p in points[j]], [r for j in symbols for r in references[j]])

    for name, points in (("fixed", fixed_points), ("float", float_points)):
        first = evm(points, range(10))
        last = evm(points, range(ndata - 10, ndata))
        whole = evm(points, range(ndata))
        assert whole < -22.0, (name, whole)
        assert last < first + 2.0, (name, first, last)
