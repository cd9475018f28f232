"""The channel estimator's pilot update against a channel change that is linear in frequency."""
import numpy as np

from mchmodel.fixed import chest
from mchmodel.floating import chain as float_chain


def _symbol(nlog2, used, pspace, offset):
    n = 1 << nlog2
    bins = np.arange(n)
    signed = np.where(bins < n // 2, bins, bins - n)
    is_used = (signed != 0) & (np.abs(signed) <= used // 2)
    classes = np.where(is_used, np.where(bins % pspace == offset, 2, 1), 0)
    return bins, signed, classes


def check_linear_change_is_followed_between_pilots():
    """A ramp of +0.6 LSB per bin on the stored H: every updated bin between two pilots lands on the ramp."""
    nlog2, used, boost = 9, 400, 0x4000
    for pspace, offset in ((8, 3), (9, 0), (12, 5), (32, 17)):
        bins, signed, classes = _symbol(nlog2, used, pspace, offset)
        n = 1 << nlog2
        pn = np.zeros(n, dtype=np.int64)
        stored = np.zeros((1, n, 2), dtype=np.int64)
        stored[0, :, 0] = 1000
        target = 1000 + np.round(0.6 * signed * 16).astype(np.int64)
        # pilots at unit level carry the new channel exactly, so each pilot's delta is target - 1000
        corrected = np.zeros((1, n, 2), dtype=np.int64)
        corrected[0, :, 0] = target
        updated = chest.output_pass(stored, corrected, classes, pn, nlog2, 0, boost, pspace)
        assert np.array_equal(updated, stored)
        updated = chest.output_pass(stored, corrected, classes, pn, nlog2, 1, boost, pspace)
        pilots = np.flatnonzero(classes == 2)
        for half in (signed >= 0, signed < 0):
            inside = half & (classes != 0)
            mine = pilots[half[pilots]]
            between = inside & (bins >= mine.min()) & (bins <= mine.max())
            # s = 1 moves H half way: 1000 + (target - 1000) / 2, rounded twice
            expected = 1000 + (target - 1000) / 2.0
            error = np.abs(updated[0, between, 0] - expected[between])
            assert error.max() <= 1.0, (pspace, error.max())
            # bins after the last pilot of the half keep its delta, and bins below the first keep H
            above = inside & (bins > mine.max())
            assert np.all(updated[0, above, 0] == updated[0, mine.max(), 0])
            below = inside & (bins < mine.min())
            assert np.all(updated[0, below, 0] == 1000)


def check_twin_interpolates_like_the_bit_true_update():
    rng = np.random.default_rng(3)
    nlog2, used, pspace = 10, 800, 12
    bins, _signed, classes = _symbol(nlog2, used, pspace, 7)
    n = 1 << nlog2
    pn = rng.integers(0, 2, n)
    stored = rng.integers(-3000, 3000, (2, n, 2))
    corrected = rng.integers(-3000, 3000, (2, n, 2))
    fixed = chest.output_pass(stored, corrected, classes, pn, nlog2, 2, 0x5A82, pspace)
    floating = float_chain.output_pass(stored[..., 0] + 1j * stored[..., 1], corrected[..., 0] + 1j * corrected[..., 1],
                                       classes, pn, nlog2, 2, 0x5A82 / 16384.0, pspace)
    difference = np.abs((fixed[..., 0] + 1j * fixed[..., 1]) - floating)
    assert difference.max() < 2.0, difference.max()
