"""The conditioner's loop offset and the coarse detector's gain compensation against their documents."""
import numpy as np

from mchmodel.fixed import cdet, cond
from mchmodel.registers import Registers


def _one_chain(count, latency, settle, period=64, presets=(), amplitude=1500):
    """Chain 0 alone with the AGC on, a constant loud input, so the loop steps down by MAXSTEP."""
    registers = Registers()
    registers.ctrl = (registers.ctrl & ~0xF0) | (1 << 4)
    words = registers.cond[0]
    words["CTRL"] = 0x400D
    words["AGC_TIMING"] = (latency << 16) | period
    words["AGC_SETTLE"] = settle
    adc = np.zeros((4, count, 2), dtype=np.int64)
    adc[0, :, 0] = amplitude
    return cond.condition_scene(adc, registers, presets=presets)


def check_offset_follows_the_loop_steps():
    # the document's example: a step down at the update slot of a period moves o after the blanking
    scene = _one_chain(400, latency=5, settle=10)
    steps = [t for chain, t, _word in scene["steps"] if chain == 0]
    gains = scene["gain"][0]
    offsets = scene["offset"][0]
    assert steps and steps[0] == 64 + 16, steps
    first = steps[0]
    assert gains[first] == 60
    assert np.all(offsets[:first + 15] == 0)
    assert offsets[first + 15] == (-4) % 1024
    assert np.array_equal(scene["blank"][0][first + 5:first + 15], np.ones(10, dtype=bool))
    # raw keeps the blanked slots' values, and equals the output elsewhere
    assert np.any(scene["raw"][0][first + 5:first + 15] != 0)
    clear = ~scene["blank"][0]
    assert np.array_equal(scene["raw"][0][clear], scene["out"][0][clear])
    # o sums every loop step in gain codes
    for t in steps:
        assert offsets[t + 15] == (int(gains[t + 15]) - 64) % 1024, t

    # a step up moves o where its blanking starts
    scene = _one_chain(400, latency=5, settle=10, amplitude=20)
    first = [t for chain, t, _word in scene["steps"] if chain == 0][0]
    assert scene["gain"][0][first] == 68
    assert scene["offset"][0][first + 4] == 0 and scene["offset"][0][first + 5] == 4

    # with L = 0 and S = 0 the step moves o in its own slot
    scene = _one_chain(200, latency=0, settle=0)
    first = [t for chain, t, _word in scene["steps"] if chain == 0][0]
    assert scene["offset"][0][first - 1] == 0 and scene["offset"][0][first] == (-4) % 1024


def check_preset_drops_the_pending_sum():
    # a preset applied between the loop's step and the slot n = L leaves o where it was
    latency = 20
    probe = _one_chain(200, latency=latency, settle=0)
    first = [t for chain, t, _word in probe["steps"] if chain == 0][0]
    # a pulse in cycle p lands at the first slot whose event cycle (t + 4) is p + 1 or later
    pulse = first + 4 + 5
    scene = _one_chain(400, latency=latency, settle=0, presets=[(pulse, 1, 90)])
    gains = scene["gain"][0]
    preset_slot = first + 6
    assert gains[first] == 60 and gains[preset_slot] == 90 and gains[preset_slot - 1] == 60
    assert np.all(scene["offset"][0][:preset_slot + latency + 1] == 0)
    # the next loop steps count from the preset's word
    later = [t for chain, t, _word in scene["steps"] if chain == 0 and t > preset_slot]
    assert later
    assert scene["offset"][0][later[0] + latency] == (int(gains[later[0]]) - 90) % 1024


def check_compensation_table_and_limits():
    assert list(cdet.COMP) == [16384, 17355, 18383, 19472, 20626, 21848, 23143, 24514, 25967, 27506, 29135,
                               30862]
    samples = np.full((1, 6, 2), 1000, dtype=np.int64)
    samples[0, :, 1] = -1000
    # o_ref = 70, then the loop steps to 66 (k = 4), wraps below zero, and runs past the limits
    offsets = np.array([[70, 66, 70, (70 + 100) % 1024, (70 - 300) % 1024, (70 + 700) % 1024]])
    out = cdet.compensate(samples, offsets)
    assert out[0, 0, 0] == 1000 and out[0, 2, 0] == 1000
    assert out[0, 1, 0] == (1000 * 20626 * 256 + (1 << 21)) >> 22 == 1259
    assert out[0, 1, 1] == (-1000 * 20626 * 256 + (1 << 21)) >> 22
    # k = -100 is limited to -96: a factor of 2^-8
    assert out[0, 3, 0] == (1000 * 16384 + (1 << 21)) >> 22 == 4
    # k = 300 is limited to 96 and the 12-bit limit holds the result
    assert out[0, 4, 0] == 2047 and out[0, 4, 1] == -2048
    # k = -700 wraps modulo 1,024 to 324 and is limited to 96
    assert out[0, 5, 0] == 2047
    e, j = cdet.compensation(np.array([[0, 1023, 1000, 13]]))
    assert list(12 * e[0] + j[0]) == [0, 1, 24, -13] and np.all((j >= 0) & (j < 12))


def check_compensation_cancels_a_loop_step_in_the_metric():
    # a periodic input whose level falls by 6 dB at a loop step reads as one level once compensated
    rng = np.random.default_rng(41)
    n = 256
    quarter = rng.integers(-300, 300, (n // 4, 2))
    stream = np.tile(quarter, (12, 1))
    samples = stream[None].copy()
    samples[0, 500:] = samples[0, 500:] // 2
    offsets = np.zeros((1, len(stream)), dtype=np.int64)
    offsets[0, 500:] = (-12) % 1024
    flat, _, _ = cdet.correlations(stream[None], 8, 1)
    stepped, _, _ = cdet.correlations(samples, 8, 1)
    compensated, _, _ = cdet.correlations(samples, 8, 1, None, 0, offsets)
    window = slice(520, 700)
    assert np.max(np.abs(compensated[window] - flat[window])) < np.max(np.abs(stepped[window] - flat[window]))
    assert np.max(np.abs(compensated[window] - flat[window])) < 0.01 * 65536


def check_reference_is_the_offset_where_the_window_can_arm():
    from mchmodel import vectors

    class Scene:
        pass
    built = Scene()
    built.first_time = 1000
    built.length = 4000
    built.slot_cycle = None
    offsets = np.zeros((4, 4000), dtype=np.int64)
    offsets[1, 2000:] = 1020
    built.scene = dict(raw=np.zeros((4, 4000, 2), dtype=np.int64), offset=offsets)
    # a capture in cycle 1,981 arms the detector on a sample presented 6 to 14 cycles later
    assert vectors.first_samples(built, (1981, 1981), None) == (1987, 1995)
    built.detector_window = (1, 0b0011, 0, *vectors.first_samples(built, (1981, 1981), None))
    _raw, _offsets, reference = vectors.detector_input(built)
    assert list(reference) == [0, 0, 0, 0]
    # chain 1 moves inside the range: refused, unless chain 1 is outside the mask
    built.detector_window = (1, 0b0011, 0, *vectors.first_samples(built, (1991, 1991), None))
    try:
        vectors.detector_input(built)
    except ValueError:
        pass
    else:
        raise AssertionError("an offset that moves where the window can arm must be refused")
    built.detector_window = (1, 0b1101, 0, *vectors.first_samples(built, (1991, 1991), None))
    assert vectors.detector_input(built)[2][0] == 0
    # a relatch sample past the range takes its own offset, whatever the arming saw
    built.detector_window = (1, 0b0011, 2500, *vectors.first_samples(built, (1991, 1991), None))
    assert list(vectors.detector_input(built)[2]) == [0, 1020, 0, 0]


def check_reference_relatches_ahead_of_pass_zero():
    # O = 5,000, N = 256, CP = 32: R = 5,000 - 432 = 4,568, index 568 for a configuration from 4,000
    assert cdet.relatch_index(4000, 5000, 8, 32) == 568
    assert cdet.relatch_index(4800, 5000, 8, 32) == 0
    offsets = np.zeros((2, 1000), dtype=np.int64)
    offsets[0, 300:] = 1016
    offsets[0, 800:] = 1012
    offsets[1, 900:] = 8
    reference = cdet.references(offsets, 568)
    assert np.all(reference[:, :568] == 0)
    assert np.all(reference[0, 568:] == 1016) and np.all(reference[1, 568:] == 0)
    e, j = cdet.compensation(offsets, reference)
    k = 12 * e + j
    assert k[0, 299] == 0 and k[0, 300] == 8 and k[0, 568] == 0 and k[0, 800] == 4 and k[1, 950] == -8
