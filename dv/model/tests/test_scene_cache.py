"""The vector writer's scene cache against conditioning the whole scene for every change."""
import numpy as np

from mchmodel import registers as registers_module, vectors
from mchmodel.fixed import cond

COUNT = 18000


def _registers():
    registers = registers_module.Registers()
    registers.ctrl = (registers.ctrl & ~0xF0) | (0b0111 << 4)
    words = dict(AGC_TARGET=68160686, AGC_TIMING=1048704, AGC_SETTLE=24)
    # DC removal alone, DC removal with the AGC, the AGC alone; chain 3 is disabled
    for chain, ctrl_word in enumerate((0x4009, 0x400D, 0x400C)):
        registers.cond[chain].update(words)
        registers.cond[chain]["CTRL"] = ctrl_word
    return registers


def _compare(cache_scene, whole, upto):
    for key in ("out", "blank", "gain", "applied", "raw", "offset"):
        assert cache_scene[key].shape[1] == upto, (key, cache_scene[key].shape)
        assert np.array_equal(cache_scene[key], whole[key][:, :upto]), (key, upto)
    assert sorted(cache_scene["steps"]) == sorted(step for step in whole["steps"] if step[1] < upto), upto


def check_scene_cache_matches_whole_scene():
    rng = np.random.default_rng(19)
    levels = rng.integers(20, 900, COUNT // 2000 + 1).repeat(2000)[:COUNT]
    adc = np.stack([rng.integers(-levels, levels + 1) + 23, rng.integers(-levels, levels + 1) - 17], axis=-1)
    adc = np.broadcast_to(adc, (4, COUNT, 2)).copy()
    adc[1] //= 2
    # idle cycles, so the holds and presets are placed in cycles and the slots in samples
    cycles = np.cumsum(rng.geometric(0.8, COUNT)) - 1
    total = int(cycles[-1]) + 1
    registers = _registers()
    frontend = cond.FrontEnd(latency=16, settle=16)
    cache = cond.SceneCache(adc, registers, frontend, cycles)

    # the DC freezes come with the holds, as the vector writer adds them
    holds, presets, freezes = [], [], []
    steps = [("freeze", None, 1500, 2100), ("hold", 0b0011, 2000, 3600), ("preset", 0b0110, 5000, 52),
             ("freeze", None, 5600, None), ("hold", 0b0111, 6100, None), ("fall", None, 8500, None),
             ("hold", 0b0101, 11000, 11900), ("freeze", None, 10200, 12000), ("preset", 0b0010, 9800, 70),
             ("hold", 0b0010, 4400, 4500), ("freeze", None, 14000, 14100), ("hold", 0b0111, 15000, 17000)]
    for kind, mask, cycle, value in steps:
        if kind == "hold":
            holds.append([mask, cycle, value])
        elif kind == "fall":
            holds[-1][2] = cycle
            freezes[-1][2] = cycle
        elif kind == "freeze":
            freezes.append([1, cycle, value])
        else:
            presets.append((cycle, mask, value))
        hold = vectors.hold_levels(holds, total)
        dc_hold = vectors.hold_levels(freezes, total)[0]
        upto = int(np.searchsorted(cycles, cycle)) + 5000
        whole = cond.condition_scene(adc, registers, hold, presets, frontend, cycles, dc_hold=dc_hold)
        _compare(cache.run(hold, presets, upto, dc_hold), whole, min(upto, COUNT))
    whole = cond.condition_scene(adc, registers, hold, presets, frontend, cycles, dc_hold=dc_hold)
    _compare(cache.run(hold, presets, None, dc_hold), whole, COUNT)
    assert len(whole["steps"]) > 10 and whole["blank"].any(), len(whole["steps"])
    # the freezes must have moved the DC estimate
    plain = cond.condition_scene(adc, registers, hold, presets, frontend, cycles)
    assert not np.array_equal(plain["out"][0], whole["out"][0])
