"""Target measurements on model or RTL results against the generator's ground truth."""
import numpy as np


def timing_inside_cp(decided_window_start, true_window_start, cp, delay_spread=0):
    """A decided FFT window start is inside the CP when it is less than CP - delay spread early and never late."""
    error = decided_window_start - true_window_start
    return -(cp - delay_spread) < error <= 0


def timing_rate(decided, truth, cp, delay_spread=0):
    hits = [timing_inside_cp(d, t, cp, delay_spread) for d, t in zip(decided, truth)]
    return float(np.mean(hits)) if hits else 0.0


def integer_offset_correct(g, true_offset_spacings, frac):
    """The step is right when frac + 4g lands within two spacings of the true offset, so g picked the right step."""
    return abs(frac + 4 * g - true_offset_spacings) < 2.0


def fractional_rms_error(estimates, truths):
    """RMS of (estimate - truth) in spacings, with both reduced to the same integer step."""
    errors = np.asarray(estimates, dtype=float) - np.asarray(truths, dtype=float)
    errors = (errors + 2.0) % 4.0 - 2.0
    return float(np.sqrt(np.mean(errors ** 2)))


def evm_db(points, references):
    """EVM in dB: error power over reference power, over every point given."""
    points = np.concatenate([np.ravel(p) for p in points])
    references = np.concatenate([np.ravel(r) for r in references])
    error = np.mean(np.abs(points - references) ** 2)
    return float(10 * np.log10(error / np.mean(np.abs(references) ** 2)))


def llr_sign_errors(llrs, bits):
    """Count of LLRs whose sign disagrees with the bit (positive LLR means bit 0); zeros count as errors."""
    llrs = np.concatenate([np.asarray(l).reshape(-1) for l in llrs])
    bits = np.concatenate([np.asarray(b).reshape(-1) for b in bits])
    return int(np.sum((llrs > 0) != (bits == 0)))
