"""Conditioner checks: the scene conditioner against the unit bench's cycle-by-cycle rules."""
import importlib.util
import os
import random

import numpy as np

from mchmodel import registers as registers_module, vectors
from mchmodel.fixed import cond

UNIT_GENERATOR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "unit", "cond", "gen_cond.py")


def _unit_rules():
    spec = importlib.util.spec_from_file_location("gen_cond", UNIT_GENERATOR)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def _stimulus(rng, count, chains):
    """One slot per cycle on every chain, with holds on chains 0 and 1, presets on chains 0 and 1 and a DC hold.

    A row is valid, data, time, hold, preset, preset gain, manual gain, snapshot pulse, snapshot time,
    close, DC_EN per chain and DC hold, as the unit bench's generator takes it.
    """
    cycles = []
    amplitude = 300
    for cycle in range(count):
        if cycle % 1500 == 0:
            amplitude = rng.randint(20, 1500)
        data = 0
        for chain in range(4):
            i_part = max(-2048, min(2047, rng.randint(-amplitude, amplitude) + 40 * chain - 50))
            q_part = max(-2048, min(2047, rng.randint(-amplitude, amplitude) + 17 - 30 * chain))
            data |= ((i_part & 0xFFF) | ((q_part & 0xFFF) << 12)) << (24 * chain)
        hold = (0b0001 if (cycle // 1300) % 3 == 1 else 0) | (0b0010 if (cycle // 37) % 2 else 0)
        preset = 0b0011 if rng.random() < 0.001 else 0
        preset_gain = rng.getrandbits(8) if preset else 0
        dc_hold = int((cycle // 700) % 3 == 1)
        cycles.append([chains, data, cycle, hold, preset, preset_gain, 0x40, 0, 0, 0, 0xF, dc_hold])
    return cycles


def check_scene_follows_unit_rules():
    rules = _unit_rules()
    rng = random.Random(3)
    count = 12000
    chain_mask = rules.CHAIN_EN
    words = rules.config("agc")
    words[3][0] = (words[3][0] & ~0xFF00) | 0x4000   # fixed manual gain on the chain without AGC
    cycles = _stimulus(rng, count, chain_mask)
    expected, _chains, events = rules.expected(words, cycles)
    # no snapshot pulse, so the scene conditioner never loads an older estimate
    loads = ("load_on_checkpoint", "load_off_checkpoint", "old_held_by_dc_hold", "old_held_by_freeze")
    assert not any(events[name] for name in loads), events

    registers = registers_module.Registers()
    registers.ctrl = (registers.ctrl & ~0xF0) | (chain_mask << 4)
    names = registers_module.COND_NAMES
    for chain in range(4):
        for index, name in enumerate(names):
            registers.cond[chain][name] = words[chain][index]
    adc = np.zeros((4, count, 2), dtype=np.int64)
    hold = np.zeros((4, count + cond.LATENCY), dtype=bool)
    dc_hold = np.zeros(count + cond.LATENCY, dtype=bool)
    presets = []
    for t, (_valid, data, _time, hold_bits, preset, preset_gain, _manual, *_dc, dc_hold_bit) in enumerate(cycles):
        dc_hold[t] = bool(dc_hold_bit)
        for chain in range(4):
            word = (data >> (24 * chain)) & 0xFFFFFF
            adc[chain, t] = ((word & 0xFFF) - ((word & 0x800) << 1), (word >> 12) - ((word & 0x800000) >> 11))
            hold[chain, t] = bool((hold_bits >> chain) & 1)
        if preset:
            presets.append((t, preset, preset_gain))
    scene = cond.condition_scene(adc, registers, hold, presets, None, dc_hold=dc_hold)

    checked = 0
    for t in range(count - cond.LATENCY):
        record = expected[t + cond.LATENCY]
        assert record["valid"] == 1, t
        for chain in range(4):
            if not (chain_mask >> chain) & 1:
                continue
            word = (record["data"] >> (24 * chain)) & 0xFFFFFF
            i_part = (word & 0xFFF) - ((word & 0x800) << 1)
            q_part = (word >> 12) - ((word & 0x800000) >> 11)
            assert (i_part, q_part) == tuple(scene["out"][chain, t]), (t, chain)
            assert bool((record["blank"] >> chain) & 1) == bool(scene["blank"][chain, t]), (t, chain)
            assert (record["gain"] >> (8 * chain)) & 0xFF == scene["gain"][chain, t], (t, chain)
            checked += 1
    assert checked > 30000
    assert len(scene["steps"]) > 10, scene["steps"]


def check_front_end_settles_in_integers():
    front = cond.FrontEnd(latency=8, settle=4)
    old, new = front.table[64], front.table[60]
    factors = [cond.FrontEnd.settling(old, new, j, 4) for j in range(6)]
    assert factors[0] == new + (old - new) * 3 // 4 and factors[3:] == [new] * 3, factors
    assert cond.FrontEnd.apply(1000, front.table[64]) == 1000
    assert cond.FrontEnd.apply(2047, front.table[76]) == 2047
    assert cond.FrontEnd.apply(-2048, front.table[76]) == -2048


def _frozen_estimates(gap):
    """Twelve bursts ``gap`` samples apart after a DC offset of (120, -90) LSB: each burst's estimate error.

    The estimate subtracted while the DC estimate is frozen is x - y, constant over the frozen slots.
    """
    offset = complex(120.0, -90.0)
    offsets = np.random.default_rng(11).uniform(-34.0, 34.0, 12)
    scenario = dict(seed=11, tables_seed=7, impairments=dict(dc=[offset.real, offset.imag]),
                    bursts=[dict(nlog2=10, cp=128, used=800, chains=1, snr_db=30.0, ndata=1, mod=0, gap=gap,
                                 offset=round(float(value), 3)) for value in offsets])
    built = vectors.build(scenario)
    outcomes = vectors.run_model(built, "fixed", "sync")
    assert all(outcome.result.status == 0 for outcome in outcomes)
    x = built.adc_i[0] + 1j * built.adc_q[0]
    y = built.scene["out"][0, :, 0] + 1j * built.scene["out"][0, :, 1]
    errors = []
    for outcome in outcomes:
        first = outcome.placement["arrival"] - built.first_time
        estimate = x[first:first + 64] - y[first:first + 64]
        assert np.all(estimate == estimate[0]), first
        errors.append(abs(estimate[0] - offset))
    return errors


def check_dc_estimate_converges_across_close_bursts():
    # Every burst gets the estimate of its window's snapshot slot, and no sample of a burst enters the
    # estimate. Bursts 6,000 samples apart leave the loop about 3,600 slots between them, so the
    # estimate converges across the bursts. The first burst's estimate is learned over the 1,900
    # slots or so from reset to its snapshot slot, short of the offset.
    errors = _frozen_estimates(6000)
    assert errors[0] > 15.0, errors
    assert np.mean(errors[-6:]) < 12.0, errors
    # 1,024 samples apart, each window's snapshot slot lies inside the burst before it, so the loop
    # learns nothing between them and every burst gets the estimate frozen before the first one
    errors = _frozen_estimates(1024)
    assert max(errors) - min(errors) < 1e-9 and errors[0] > 15.0, errors
