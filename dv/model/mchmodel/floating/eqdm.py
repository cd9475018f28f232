"""MMSE combining and max-log LLRs in floating point."""
import numpy as np

from .. import constellation


def equalize(spectra, estimates, noise_variances):
    """x = sum_c conj(H_c) Y_c / s_c / (sum_c |H_c|^2 / s_c + 1), and the post-combining SINR."""
    noise = np.asarray(noise_variances, dtype=float)[:, None]
    numerator = np.sum(np.conj(estimates) * spectra / noise, axis=0)
    gain = np.sum(np.abs(estimates) ** 2 / noise, axis=0)
    return numerator / (gain + 1), gain


def llrs(points, sinr, mod):
    """Max-log LLR per bit, positive for bit 0, scaled by the SINR: (n, bits)."""
    reference, bits = constellation.all_points(mod)
    distance = np.abs(points[:, None] - reference[None, :]) ** 2
    result = np.zeros((len(points), bits.shape[1]))
    for bit in range(bits.shape[1]):
        zero = np.min(np.where(bits[None, :, bit] == 0, distance, np.inf), axis=1)
        one = np.min(np.where(bits[None, :, bit] == 1, distance, np.inf), axis=1)
        result[:, bit] = (one - zero) * sinr
    return result


def llrs_linear(points, sinr, mod):
    """The piecewise-linear max-log form of the demapper document, in floating point."""
    kmod = (2, 10, 42, 170)[mod]
    per_axis = mod + 1
    result = []
    for axis in (points.real, points.imag):
        u = axis * np.sqrt(kmod) * 256
        metrics = [u]
        t = u
        for order in range(1, per_axis):
            t = 256 * 2 ** (per_axis - order) - np.abs(t)
            metrics.append(t if order == 1 else -t)
        result.extend(metrics)
    return 4 * np.stack(result, axis=-1) * np.asarray(sinr)[:, None] / (256 * kmod)
