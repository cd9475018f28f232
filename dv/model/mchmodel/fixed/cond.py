"""Input conditioner datapath, bit-true to the conditioner document (AGC loop not modelled)."""
import numpy as np

from .arith import saturate, wrap


def datapath(samples, ctrl_word, dc_word, iq_a, iq_b, hold=None):
    """DC removal and IQ correction of one chain's slots.

    samples: int (T, 2) 12-bit {I, Q}; hold: bool (T,) sampled at each
    sample's DC stage, or None. Returns int (T, 2) before blanking.
    """
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[0]
    if ctrl_word & 1:
        shift = dc_word & 0xF
        out = np.zeros_like(samples)
        accumulator = [0, 0]
        hold = np.zeros(count, dtype=bool) if hold is None else np.asarray(hold, dtype=bool)
        for index in range(count):
            for part in range(2):
                y = int(samples[index, part]) - (accumulator[part] >> shift)
                out[index, part] = y
                if not hold[index]:
                    accumulator[part] = int(wrap(accumulator[part] + y, 28))
    else:
        out = samples.copy()
    if ctrl_word & 2:
        a11 = int(wrap(iq_a & 0xFFFF, 16))
        a12 = int(wrap(iq_a >> 16, 16))
        a21 = int(wrap(iq_b & 0xFFFF, 16))
        a22 = int(wrap(iq_b >> 16, 16))
        i_out = saturate((a11 * out[:, 0] + a12 * out[:, 1] + 8192) >> 14, 12)
        q_out = saturate((a21 * out[:, 0] + a22 * out[:, 1] + 8192) >> 14, 12)
        return np.stack([i_out, q_out], axis=-1)
    return saturate(out, 12)


def condition(samples, registers, chain, hold=None):
    """One chain through the datapath with its conditioner words (registers.cond[chain])."""
    words = registers.cond[chain]
    return datapath(samples, words["CTRL"], words["DC"], words["IQ_A"], words["IQ_B"], hold)


def log2a(value):
    value = int(value)
    if value <= 0:
        return 0
    position = value.bit_length() - 1
    fraction = (value << 8 >> position) & 0xFF if position <= 8 else (value >> (position - 8)) & 0xFF
    return 256 * position + fraction


def agc_step(power_sum, count, target_word):
    """Gain step in codes of one AGC decision."""
    target = target_word & 0xFFFF
    deadband = (target_word >> 16) & 0xFF
    max_step = (target_word >> 24) & 0xFF
    if count == 0:
        return 0
    error = target - (log2a(power_sum) - log2a(count))
    if abs(error) <= 8 * deadband:
        return 0
    step = (6 * error + (error >> 6) + 128) >> 8
    return max(-max_step, min(max_step, step))
