"""Vector files for the testbenches, from a scenario file.

Usage: python3 -m mchmodel.vectors SCENARIO --out DIR [--arith fixed|float] [--build rx|sync]
"""
import argparse
import copy
import json
import os
import sys

import numpy as np

from . import burst as burst_module
from . import channel, constellation, defs, receiver_fixed, tables as tables_module
from .desc import Descriptor, Report, to_hex
from .fixed import cond, ctrl, dcor
from .floating import chain as float_chain, eqdm as float_eqdm
from .registers import Registers
from .tablewrites import table_writes

BURST_DEFAULTS = dict(tag=None, nlog2=8, cp=32, used=200, pairs=1, space=2, ndata=4, mod=0, pspace=8, pper=1,
                      chains=1, tset=0, preset=0, gain=0, dopp=0, ramp=0, win=256, early=96, gap=1024,
                      offset=0.0, snr_db=None, level=256.0, taps=None, ppm=0.0, ramp_error=0.0,
                      present=True, overrides={}, agc_steps=[], registers={}, abort_after_slip=None, offer=None,
                      abort_window=None, abort_exact=False, abort_after_end=None, arming_free=False,
                      just_in_time=False)
FRAC_TOLERANCE = 0.05


def load_scenario(path):
    """A scenario file; ``base`` names another one, in the same folder, whose keys this file replaces."""
    with open(path) as handle:
        scenario = json.load(handle)
    if "base" in scenario:
        merged = load_scenario(os.path.join(os.path.dirname(path), scenario.pop("base")))
        merged.update(scenario)
        scenario = merged
    return scenario


class Built:
    pass


def _taps(spec, rng):
    if spec is None:
        return [(0, 1.0)]
    if spec == "3tap":
        return channel.three_tap(rng)
    return [(int(delay), complex(gain[0], gain[1]) if isinstance(gain, list) else complex(gain))
            for delay, gain in spec]


COND_CTRL_DEFAULT = 0x4009
# a demodulator's DC offset and IQ imbalance per chain, for every scenario that gives none
IMPAIRMENTS_DEFAULT = dict(dc=[[23.0, -17.0], [-12.0, 29.0], [8.0, 14.0], [-31.0, -6.0]],
                           iq_gain_db=[0.3, -0.2, 0.25, -0.35], iq_phase_deg=[1.5, -2.0, 2.5, -1.0])


def impairments_of(spec):
    """Per chain (DC offset, IQ gain in dB, IQ phase in degrees); each key a value or a list of four."""
    def per_chain(key, default):
        value = spec.get(key, default)
        return list(value) if isinstance(value, list) and len(value) == defs.MCH_CHAINS and \
            not (key == "dc" and isinstance(value[0], (int, float))) else [value] * defs.MCH_CHAINS
    dc = [complex(value[0], value[1]) for value in per_chain("dc", [0.0, 0.0])]
    return list(zip(dc, per_chain("iq_gain_db", 0.0), per_chain("iq_phase_deg", 0.0)))


def per_chain_word(value, chain):
    """A conditioner word given once for every chain, or as a list of one per chain."""
    if isinstance(value, list):
        if len(value) != defs.MCH_CHAINS:
            raise ValueError("a conditioner word per chain needs %d values" % defs.MCH_CHAINS)
        return int(value[chain])
    return int(value)


def build(scenario):
    """Place every burst, draw the tables and samples, and return the inputs and ground truth."""
    rng = np.random.default_rng(scenario.get("seed", 1))
    built = Built()
    built.scenario = scenario
    built.first_time = int(scenario.get("first_time", 1000))
    built.registers = Registers()
    for name, value in scenario.get("registers", {}).items():
        built.registers.shadow[name] = int(value)
    built.registers.ctrl = int(scenario.get("ctrl", defs.MCH_CTRL_RESET))
    for chain in range(defs.MCH_CHAINS):
        built.registers.cond[chain]["CTRL"] = per_chain_word(scenario.get("cond_ctrl", COND_CTRL_DEFAULT), chain)
        for name, value in scenario.get("cond", {}).items():
            built.registers.cond[chain][name] = per_chain_word(value, chain)
    frontend = scenario.get("frontend", {})
    built.frontend = cond.FrontEnd(int(frontend.get("latency", 64)), int(frontend.get("settle", 0)))
    # without DC removal a DC offset correlates with itself at every lag and looks like a preamble
    dc_on = all(built.registers.cond[chain]["CTRL"] & 1 for chain in range(defs.MCH_CHAINS))
    # reset: the first slot after it (absolute time) and the cycles rst_n is low
    built.reset = None
    if "reset" in scenario:
        release = int(scenario["reset"]["release"]) - built.first_time
        cycles = int(scenario["reset"]["cycles"])
        built.reset = {"release": release, "cycles": cycles, "assert": release - cycles - 2}
    built.impairments = impairments_of(scenario.get("impairments", IMPAIRMENTS_DEFAULT if dc_on else {}))
    for chain, (dc, gain_db, phase_deg) in enumerate(built.impairments):
        if scenario.get("impairments", {}).get("iq_correct", False):
            iq_a, iq_b = channel.iq_correction(gain_db, phase_deg)
            built.registers.cond[chain]["IQ_A"] = iq_a
            built.registers.cond[chain]["IQ_B"] = iq_b
            built.registers.cond[chain]["CTRL"] |= 2

    pattern_max = int(scenario.get("pattern_max", 8))
    largest = [8, 8]
    for spec in scenario["bursts"]:
        tset = int(spec.get("tset", 0))
        largest[tset] = max(largest[tset], int(spec.get("nlog2", BURST_DEFAULTS["nlog2"])))
    built.table_nlog2 = [int(value) for value in scenario.get("table_nlog2", largest)]
    built.tables = [tables_module.random_tables(scenario.get("tables_seed", 7) + tset, pattern_max)
                    for tset in range(2)]
    for tset in range(2):
        built.tables[tset].v_nlog2 = built.table_nlog2[tset]
    for tset, entries in scenario.get("patterns", {}).items():
        built.tables[int(tset)].pattern[:len(entries)] = entries

    time = built.first_time + int(scenario.get("lead", 2048))
    placements = []
    for index, spec in enumerate(scenario["bursts"]):
        spec = dict(BURST_DEFAULTS, **spec)
        numerology = burst_module.Numerology(
            nlog2=spec["nlog2"], cp=spec["cp"], used=spec["used"], pairs=spec["pairs"], space=spec["space"],
            ndata=spec["ndata"], mod=spec["mod"], pspace=spec["pspace"], pper=spec["pper"],
            pilot_boost=built.registers.shadow["PILOT_BOOST"] / 16384.0)
        signal = burst_module.generate(numerology, built.tables[spec["tset"]], rng)
        if index:
            time += spec["gap"]
        arrival = time
        position = arrival + signal.window_position()
        descriptor = Descriptor(
            tag=spec["tag"] if spec["tag"] is not None else index + 1, nlog2=spec["nlog2"],
            chains=spec["chains"], mod=spec["mod"], tset=spec["tset"], preset=spec["preset"],
            pairs=spec["pairs"], cp=spec["cp"], win=spec["win"], space=spec["space"] if spec["pairs"] > 1 else 0,
            start=position - spec["early"], ndata=spec["ndata"], used=spec["used"], pspace=spec["pspace"],
            pper=spec["pper"], gain=spec["gain"], dopp=spec["dopp"], ramp=spec["ramp"])
        for name, value in spec["overrides"].items():
            setattr(descriptor, name, value)
        path = channel.Path(offset_spacings=spec["offset"], dopp=spec["dopp"], ramp=spec["ramp"],
                            ramp_error=spec["ramp_error"], clock_ppm=spec["ppm"], taps=_taps(spec["taps"], rng),
                            level=spec["level"])
        if spec["taps"] == "3tap":
            path.chain_taps = {chain: channel.three_tap(rng) for chain in range(1, defs.MCH_CHAINS)}
        placements.append(dict(spec=spec, burst=signal, arrival=arrival, descriptor=descriptor, path=path))
        time = arrival + signal.length

    built.length = time + int(scenario.get("tail", 4096)) - built.first_time
    # one noise floor for the scene, set by the weakest burst, and each noisy burst scaled to its own SNR
    noisy = [p for p in placements if p["spec"]["snr_db"] is not None]
    noise_rms = 0.0
    if noisy:
        weakest = min(noisy, key=lambda p: p["spec"]["snr_db"])
        noise_rms = weakest["spec"]["level"] / 10 ** (weakest["spec"]["snr_db"] / 20)
        for placement in noisy:
            placement["path"].level = noise_rms * 10 ** (placement["spec"]["snr_db"] / 20)
    # chain_noise_db raises each chain's noise above the floor, so the chains see different SNRs
    raised = np.asarray(scenario.get("chain_noise_db", [0.0] * defs.MCH_CHAINS), dtype=float)
    built.noise_rms = noise_rms * 10 ** (raised / 20)
    scene = channel.Scene(built.length, built.first_time, defs.MCH_CHAINS, built.noise_rms, scenario.get("seed", 1))
    for chain, (dc, gain_db, phase_deg) in enumerate(built.impairments):
        scene.set_impairments(chain, dc, gain_db, phase_deg)
    for placement in placements:
        if placement["spec"]["present"]:
            scene.add_burst(placement["burst"], placement["arrival"], placement["path"],
                            placement["descriptor"].start, placement["spec"]["chains"])
        for offset, gain_db in placement["spec"]["agc_steps"]:
            scene.add_gain_step(placement["arrival"] + offset, gain_db)
    built.adc_i, built.adc_q = scene.digitize()
    built.drops = apply_drops(built, scenario.get("drops", []))
    built.jump = None
    if "time_jump" in scenario:
        jump = scenario["time_jump"]
        built.jump = (int(jump["time"]), int(jump["by"]))
        if built.jump[1] <= 0 or not built.first_time < built.jump[0] < built.first_time + built.length:
            raise ValueError("time_jump: a forward jump inside the scene is expected")
    built.placements = placements
    built.slot_cycle = idle_schedule(built, scenario.get("idle"))
    # the sample time of every slot as the testbench presents it, which places the DC checkpoints
    built.times = built.first_time + np.arange(built.length, dtype=np.int64)
    if built.jump is not None:
        built.times[built.times >= built.jump[0]] += built.jump[1]
    return built


def idle_schedule(built, spec):
    """The input cycle of every sample when the scene has idle cycles, in which no chain is valid.

    spec: {"percent": chance that a cycle has no sample, "seed": ...}, or None for one sample per
    cycle. The first sample is presented in cycle 0. The hold, the presets and the front end run in
    cycles, so the conditioner follows them through the schedule.
    """
    if not spec:
        return None
    percent = float(spec["percent"])
    if not 0 < percent < 100:
        raise ValueError("idle: the percentage of idle cycles must lie between 0 and 100")
    if built.reset is not None or built.scenario.get("gain_check"):
        raise ValueError("idle: a reset or gain_check is not modelled with idle cycles")
    rng = np.random.default_rng(int(spec.get("seed", 1)))
    idle = rng.geometric(1.0 - percent / 100.0, built.length) - 1
    idle[0] = 0
    return np.cumsum(idle + 1) - 1


def cycle_of(built, index):
    """The input cycle that presents the sample at ``index`` from the first one (past the end: one a cycle)."""
    index = int(index)
    schedule = getattr(built, "slot_cycle", None)
    if schedule is None or index < 0:
        return index
    if index >= len(schedule):
        return int(schedule[-1]) + index - len(schedule) + 1
    return int(schedule[index])


def cycle_count(built):
    return cycle_of(built, built.length - 1) + 1


ARM_LATENCY = ctrl.ARM_LATENCY + 1
FRAC_LATENCY = 33
OUTPUT_LATENCY = 4144 + 600
SLOT_MARGIN = 2000


def decision_time(descriptor, registers, open_time):
    """Sample time from which the schedule takes the window as decided.

    Captures, armings and register writes are placed from it with margins of 64 samples or more, so it
    stays an estimate in samples. ``decision_cycles`` gives the cycles the documents allow.
    """
    end, span = range_end(descriptor, registers, open_time)
    return end + max(span // 2 + 60, 74) + FRAC_LATENCY + 2


def range_end(descriptor, registers, open_time):
    """The sample of index L-1 in the window's last pass, and the edge-search span."""
    span = ctrl.span_of(descriptor, registers.shadow["SPAN"])
    shape = dcor.geometry(open_time, descriptor.nlog2, descriptor.cp, ctrl.searched(descriptor, open_time),
                          descriptor.pairs, descriptor.space, span)
    return shape["base"] + (shape["pairs"] - 1) * shape["delta"] + shape["length"] - 1, span


# The conditioner and the coarse detector take a fixed number of cycles whatever the gaps in the input, so
# the decision is counted from the cycle that presents the range's last sample at the detector's input.
DECISION_EARLIEST = 74
DECISION_SPAN_TERM = 59
# A found window's left edge scan reads its first curve word 20 cycles after the pass end's beat reaches the
# double correlator, one word of two positions a cycle, and the decision leaves 15 cycles after the last
# read's result, so 35 + reads cycles after that beat, or 23 more from the detector's input.
DECISION_SCAN = 58


def scan_reads(decision):
    """Curve words that the left edge scan reads, from the one holding ip - 1 to the one holding the edge."""
    return ((decision["ip"] - 1) >> 1) - (decision["left"] >> 1) + 1


def decision_cycles(built, descriptor, registers, open_time, found, decision=None):
    """First and last cycle in which the controller can see the window's decision.

    A window without a detection decides exactly at the first. A found window decides between the two,
    depending on where its left edge scan stops, and exactly when its bit-true ``decision`` is given. So
    does a window whose peak passed the threshold but failed the reach, because its left scan runs to the
    edge all the same.
    """
    end, span = range_end(descriptor, registers, open_time)
    presented = cycle_of(built, end - built.first_time) + cond.LATENCY
    low = presented + DECISION_EARLIEST + FRAC_LATENCY
    scanned = decision is not None and decision["left"] is not None
    if not found and not scanned:
        return low, low
    if scanned:
        exact = presented + max(DECISION_SCAN + scan_reads(decision), DECISION_EARLIEST) + FRAC_LATENCY
        return exact, exact
    return low, presented + max(span // 2 + DECISION_SPAN_TERM, DECISION_EARLIEST) + FRAC_LATENCY


def reach(built, descriptor):
    """Samples from the first one that the model reads for a window, with room to spare.

    That is its range in the last pass, a decision up to the largest back-off past it, and the burst from
    there with its shifts. The scene is conditioned only that far while the window is received.
    """
    symbol = descriptor.n + descriptor.cp
    pairs = min(max(descriptor.pairs, 1), 5)
    passes = (pairs - 1) * descriptor.space * symbol
    window_range = 2 * descriptor.win + 2 * (descriptor.n // 2 + descriptor.cp)
    burst = (3 + descriptor.ndata) * symbol
    return descriptor.start - built.first_time + passes + window_range + REACH_MARGIN + burst


# the back-off reaches 6,144 samples at most, and the rest covers fine shifts, slips and stuffs
REACH_MARGIN = 16384


class Outcome:
    """One descriptor's model result with the controller's timing estimates."""

    def __init__(self, placement, result, capture, ready):
        self.placement = placement
        self.result = result
        self.capture = capture
        self.ready = ready          # estimated time the report is complete
        self.accepted = None
        self.ctx = None
        self.ctx_certain = True


# The detector's first configured sample after a capture in cycle c: the commit six cycles later, the record
# 4 to 10 cycles after the commit and the sample whose conditioned beat arrives two cycles after it
# (controller and coarse detector documents), one cycle more on either side
FIRST_AFTER_CAPTURE = (defs.MCH_ARM_LAT, defs.MCH_ARM_LAT + 8)
# a window's capture follows its predecessor's decision by one cycle, and an abort's acceptance by the two
# cycles to ctrl_abort_valid and the guard
CAPTURE_AFTER_DECISION = 1
CAPTURE_AFTER_ABORT = 2 + defs.MCH_ABORT_GUARD
# without a capture cycle to count from, the schedule's estimate of the arming, within its margins
FIRST_MARGIN = 64


def later_capture(capture_cycles):
    """The capture after an INVALID or LATE window, whose commit frees the next capture a cycle later."""
    if capture_cycles is None:
        return None
    return capture_cycles[0] + defs.MCH_ARM_LAT + 1, capture_cycles[1] + defs.MCH_ARM_LAT + 1


def first_samples(built, capture_cycles, metric_from):
    """(first, last) sample index that can be the detector's first configured sample of a window.

    capture_cycles: (earliest, latest) cycle of the window's capture, or None where only the schedule's
    estimate in samples (metric_from) is known.
    """
    if capture_cycles is None:
        nominal = metric_from - built.first_time
        return max(nominal - FIRST_MARGIN, 0), min(nominal + FIRST_MARGIN, built.length - 1)
    low, high = capture_cycles[0] + FIRST_AFTER_CAPTURE[0], capture_cycles[1] + FIRST_AFTER_CAPTURE[1]
    schedule = getattr(built, "slot_cycle", None)
    if schedule is None:
        return low, high
    return int(np.searchsorted(schedule, low)), int(np.searchsorted(schedule, high, side="right")) - 1


def detector_input(built):
    """The coarse detector's input of the scene as conditioned last: unblanked samples, loop offsets and
    each chain's offset at the relatch sample.

    The relatch sample is the first configured sample at or after R = O - (3N + 3CP)/2, and the first
    configured sample is known only to within ``built.detector_window``, so every chain of the mask must
    keep one offset over the samples that can be the relatch sample. The reference before it reaches no
    beat that the double correlator reads.
    """
    raw, offsets = built.scene["raw"], built.scene["offset"]
    window = getattr(built, "detector_window", None)
    if window is None:
        return raw, offsets
    tag, mask, relatch, first, last = window
    first, last = max(first, relatch), max(last, relatch)
    values = offsets[:, first:last + 1]
    for chain in range(offsets.shape[0]):
        if (mask >> chain) & 1 and values[chain].min() != values[chain].max():
            raise ValueError("tag %d: chain %d's loop offset moves between samples %d and %d, where the window's "
                             "detector may take its reference; move the burst against the AGC period"
                             % (tag, chain, built.first_time + first, built.first_time + last))
    return raw, offsets, values[:, 0].copy()


def run_model(built, arith, build_name="rx"):
    """Receive every descriptor in order, the way the controller serves them."""
    registers = copy.deepcopy(built.registers)
    adc = np.stack([built.adc_i, built.adc_q], axis=-1)
    built.holds = []
    built.dc_freezes = []
    built.dc_loads = []
    built.hold_free = []
    built.gain_free = []
    built.presets = []

    # each burst adds holds and presets from its own cycles on, so the scene is conditioned once, a burst
    # at a time, and only as far as the burst at hand can read
    cache = cond.SceneCache(adc, built.registers, built.frontend, getattr(built, "slot_cycle", None), built.times)

    def condition(upto=None):
        levels = hold_levels(built.holds, cycle_count(built), built.reset)
        dc_hold = dc_hold_levels(built)
        dc_load = dc_load_levels(built)
        if built.reset is None:
            built.scene = cache.run(levels, built.presets, upto, dc_hold, dc_load)
        else:
            # a reset clears every conditioner state, so the scene restarts at the first slot after it
            release = built.reset["release"]
            parts = [cond.condition_scene(adc[:, :release], built.registers, levels[:, :release + cond.LATENCY],
                                          [p for p in built.presets if p[0] < release], built.frontend,
                                          dc_hold=dc_hold[:release + cond.LATENCY],
                                          dc_load=dc_load[:release + cond.LATENCY], times=built.times[:release]),
                     cond.condition_scene(adc[:, release:], built.registers, levels[:, release:],
                                          [(p[0] - release, p[1], p[2]) for p in built.presets if p[0] >= release],
                                          built.frontend, dc_hold=dc_hold[release:], dc_load=dc_load[release:],
                                          times=built.times[release:])]
            built.scene = {key: np.concatenate([part[key] for part in parts], axis=1)
                           for key in ("out", "blank", "gain", "applied", "raw", "offset")}
            built.scene["steps"] = parts[0]["steps"] + [(c, t + release, w) for c, t, w in parts[1]["steps"]]
        return built.scene["out"], built.scene["blank"]

    outcomes = []
    capture = built.first_time
    previous_capture = None
    built.timed_writes = []
    built.cycle_writes = []
    built.preset_ranges = []
    previous_decision = None
    capture_cycles = None
    pending_abort = None
    for placement in built.placements:
        descriptor = placement["descriptor"]
        horizon = reach(built, descriptor)
        samples, blank = condition(horizon)
        updates = placement["spec"]["registers"]
        if updates:
            if previous_capture is None:
                raise ValueError("tag %d: put the first window's registers at the top level" % descriptor.tag)
            registers = copy.deepcopy(registers)
            when = previous_capture + TIMED_WRITE_DELAY
            if capture - when < TIMED_WRITE_DELAY:
                raise ValueError("tag %d: no safe time for its register writes" % descriptor.tag)
            for name, value in updates.items():
                registers.shadow[name] = int(value)
                built.timed_writes.append((when, registers.shadow_address(name), int(value)))
        previous_capture = capture
        tables = built.tables[descriptor.tset]
        offered = placement["spec"]["offer"]
        if offered is not None:
            # the testbench offers the descriptor once this sample has been presented
            offered = descriptor.start - int(offered)
            placement["offered"] = offered
            # the offer governs the capture when the window before is decided well ahead of it
            offer_arms = None
            if offered >= capture + SAFE_ARMING:
                offer_arms = [offered + OFFER_ARM_RANGE[0], offered + OFFER_ARM_RANGE[-1]]
            capture = max(capture, offered)
            capture_cycles = None
        if pending_abort is not None:
            # captured before the write acts, the window could be armed by then and take the abort
            if offered is None or cycle_of(built, offered - built.first_time) <= pending_abort:
                raise ValueError("tag %d: offer the descriptor after the window abort of the window before "
                                 "acts in cycle %d" % (descriptor.tag, pending_abort))
            pending_abort = None
        arm = capture + ARM_LATENCY
        metric_from = arm
        if ctrl.invalid_reasons(descriptor, registers.shadow["SPAN"]):
            result = receiver_fixed.FixedResult(descriptor.tag, defs.MCH_STATUS_INVALID)
            outcomes.append(Outcome(placement, result, capture, capture + ARM_LATENCY))
            capture += ARM_LATENCY + 1
            previous_decision = None
            capture_cycles = later_capture(capture_cycles)
            continue
        late, open_time, nothing_left = ctrl.opening(arm, descriptor)
        span = ctrl.span_of(descriptor, registers.shadow["SPAN"])
        if nothing_left:
            result = receiver_fixed.FixedResult(descriptor.tag, defs.MCH_STATUS_LATE)
            outcomes.append(Outcome(placement, result, capture, capture + ARM_LATENCY))
            capture += ARM_LATENCY + 1
            previous_decision = None
            capture_cycles = later_capture(capture_cycles)
            continue
        just_in_time = bool(placement["spec"]["just_in_time"])
        if just_in_time and offered is None:
            raise ValueError("tag %d: just_in_time needs offer" % descriptor.tag)
        if offered is not None and (late or just_in_time):
            # a window offered late, or just in time, opens a warm-up after its arm time, and the arming
            # cycle is only known to a few cycles, so the result is taken at nominal values and must hold
            # for all of them
            arm = capture + OFFER_ARM
            metric_from = arm + OFFER_METRIC
            late, open_time, nothing_left = ctrl.opening(arm, descriptor)
            earliest = ctrl.opening(arm - OFFER_ARM + min(OFFER_ARM_RANGE), descriptor)[0]
            latest = ctrl.opening(arm - OFFER_ARM + max(OFFER_ARM_RANGE), descriptor)[0]
            if nothing_left or earliest != latest or late == just_in_time:
                raise ValueError("tag %d: offered so close to the opening that it may open late or not"
                                 % descriptor.tag)
        elif late or arm + descriptor.n + descriptor.cp + ctrl.WARMUP_EXTRA + SAFE_ARMING > descriptor.start - span:
            raise ValueError("tag %d: window start %d is too close to its arming near %d; add gap or lead"
                             % (descriptor.tag, descriptor.start, arm))
        # the window freezes the DC estimate of every chain from the slot after its snapshot slot
        freeze = dc_freeze(built, descriptor, open_time, capture, capture_cycles,
                           offer_arms if offered is not None else None)
        if dc_matters(built.registers):
            samples, blank = condition(horizon)
        # the detector sees no beat past the conditioned samples, so a range beyond them would change the curve
        if range_end(descriptor, registers, open_time)[0] - built.first_time + REACH_MARGIN > horizon:
            raise ValueError("tag %d: the window's range reaches past the conditioned samples" % descriptor.tag)
        # a late window's arming is checked over its own range below
        relatch = open_time - (3 * descriptor.n + 3 * descriptor.cp) // 2 - built.first_time
        built.detector_window = None if late else (descriptor.tag, descriptor.chains, relatch,
                                                   *first_samples(built, capture_cycles, metric_from))
        if placement["spec"]["abort_window"] is not None:
            # ABORT.WINDOW written while the window is armed, either before any of its positions is searched
            # or between the crossing's hold and the decision; the next capture waits for the abort guard
            when = descriptor.start - int(placement["spec"]["abort_window"])
            if when < arm + WINDOW_ABORT_MARGIN:
                raise ValueError("tag %d: the window abort at %d must come after the arming near %d"
                                 % (descriptor.tag, when, arm))
            exact_write = bool(placement["spec"]["abort_exact"])
            if when + WINDOW_ABORT_MARGIN > descriptor.start - span:
                held_abort(built, placement, samples, blank, registers, tables, arm, open_time, when, build_name,
                           exact_write)
                if holds_matter(built.registers, descriptor.chains):
                    samples, blank = condition(horizon)
            capture_cycles = None
            if exact_write:
                written = cycle_of(built, when - built.first_time)
                built.cycle_writes.append((written, defs.MCH_REG_ABORT, 1))
                capture_cycles = (written + CAPTURE_AFTER_ABORT, written + CAPTURE_AFTER_ABORT)
                freeze[1] = written + ABORT_ACCEPTED_FALL + 1
            else:
                built.timed_writes.append((when, defs.MCH_REG_ABORT, 1))
                # the close is known only to the write's latency, which matters once the freeze has begun
                if dc_matters(built.registers) and \
                        cycle_of(built, when - built.first_time) + WINDOW_ABORT_MARGIN > freeze[0]:
                    raise ValueError("tag %d: a window abort after the DC snapshot slot needs DC removal off or "
                                     "abort_exact" % descriptor.tag)
                freeze[1] = freeze[0]
            if dc_matters(built.registers):
                samples, blank = condition(horizon)
            result = receiver_fixed.FixedResult(descriptor.tag, defs.MCH_STATUS_ABORT)
            outcomes.append(Outcome(placement, result, capture, when + WINDOW_ABORT_MARGIN))
            capture = when + WINDOW_ABORT_CAPTURE
            previous_decision = None
            continue
        # the bit-true chain places the holds, which the floating twin's samples carry as well
        own_hold = None
        if descriptor.preset:
            if offered is not None:
                own_hold = offered_preset(built, descriptor, cycle_of(built, capture - built.first_time))
            elif previous_decision is not None and (
                    preset_chains_free(built, descriptor, *queued_commit(previous_decision))
                    or preset_released(built, descriptor, queued_commit(previous_decision))):
                own_hold = preset_over(built, descriptor, *queued_commit(previous_decision),
                                       queued_commit(previous_decision)[1])
            else:
                own_hold = preset_window(built, descriptor, cycle_of(built, arm - built.first_time))
            samples, blank = condition(horizon)
        result = receiver_fixed.receive(samples, built.first_time, descriptor, registers, tables, arm,
                                        build_name, blank, metric_from, detector_input(built))
        crossing = result.decision["hold_index"] if result.decision else None
        matter = holds_matter(built.registers, descriptor.chains)
        if crossing is not None or own_hold is not None:
            # the burst's own hold changes its samples from the crossing on, and its end time its fall
            if own_hold is None:
                shape = result.decision
                beat = shape["base"] + (descriptor.pairs - 1) * shape["delta"] + crossing - built.first_time
                own_hold = [descriptor.chains, cycle_of(built, beat) + cond.HOLD_RISE_AFTER_BEAT, None]
                built.holds.append(own_hold)
                if matter:
                    samples, blank = condition(horizon)
                    result = receiver_fixed.receive(samples, built.first_time, descriptor, registers, tables,
                                                    arm, build_name, blank, metric_from, detector_input(built))
            if result.status == defs.MCH_STATUS_OK:
                own_hold[2] = (cycle_of(built, hold_end(result, descriptor) - built.first_time)
                               + cond.HOLD_FALL_AFTER_END)
                if placement["spec"]["abort_after_slip"] is not None:
                    if getattr(built, "slot_cycle", None) is not None:
                        raise ValueError("tag %d: abort_after_slip is not modelled with idle cycles" % descriptor.tag)
                    placement["abort"] = burst_abort(result, descriptor, placement["spec"]["abort_after_slip"],
                                                     built.first_time)
                    # the slot is freed by the report's acceptance, and the hold falls two cycles after it
                    release = placement["abort"]["report_release"]
                    own_hold[2] = min(own_hold[2], release + REPORT_HOLD_FALL)
            else:
                decided, _latest = decision_cycles(built, descriptor, registers, open_time, found=False,
                                                   decision=result.decision)
                own_hold[2] = decided + DECISION_HOLD_FALL
            if matter:
                samples, blank = condition(horizon)
                # windows shifted later than the end time reach past the fall, which the DC stage sees
                # one cycle after the slot, so the burst's last samples change and it is received again
                if result.status == defs.MCH_STATUS_OK and \
                        cycle_of(built, result.ends - built.first_time) > own_hold[2] - 2:
                    result = receiver_fixed.receive(samples, built.first_time, descriptor, registers, tables,
                                                    arm, build_name, blank, metric_from, detector_input(built))
        if placement["spec"]["abort_after_end"] is not None:
            if late or arith != "fixed":
                raise ValueError("tag %d: abort_after_end needs a window that opens on time and the bit-true "
                                 "chain" % descriptor.tag)
            written, counted = range_abort(built, descriptor, registers, open_time, result,
                                           int(placement["spec"]["abort_after_end"]))
            built.cycle_writes.append((written, defs.MCH_REG_ABORT, 1))
            if counted:
                pending_abort = written + 1
            else:
                if own_hold is not None:
                    own_hold[2] = written + ABORT_ACCEPTED_FALL
                    if matter:
                        condition(horizon)
                # the abort closes the window and ends its DC freeze
                freeze[1] = written + ABORT_ACCEPTED_FALL + 1
                if dc_matters(built.registers):
                    condition(horizon)
                result = receiver_fixed.FixedResult(descriptor.tag, defs.MCH_STATUS_ABORT)
                when = built.first_time + written
                outcomes.append(Outcome(placement, result, capture, when + WINDOW_ABORT_MARGIN))
                capture = when + WINDOW_ABORT_CAPTURE
                capture_cycles = (written + CAPTURE_AFTER_ABORT, written + CAPTURE_AFTER_ABORT)
                previous_decision = None
                built.detector_window = None
                continue
        # the freeze ends at the close, two cycles after the decision, and a bound burst's DC hold takes over
        # there until its hold falls
        if result.status == defs.MCH_STATUS_OK:
            freeze[1] = (cycle_of(built, hold_end(result, descriptor) - built.first_time + DC_TAIL)
                         + cond.HOLD_FALL_AFTER_END)
        else:
            low, high = decision_cycles(built, descriptor, registers, open_time, found=False,
                                        decision=result.decision)
            freeze[1] = low + DECISION_DC_CLOSE + 1
        if dc_matters(built.registers):
            samples, blank = condition(horizon)
            if result.status == defs.MCH_STATUS_OK and \
                    cycle_of(built, result.ends - built.first_time) > own_hold[2] - 2:
                result = receiver_fixed.receive(samples, built.first_time, descriptor, registers, tables,
                                                arm, build_name, blank, metric_from, detector_input(built))
        if late or just_in_time:
            others = check_late_window(result, samples, blank, built.first_time, descriptor, registers, tables,
                                       arm, metric_from, build_name, detector_input(built),
                                       placement["spec"]["arming_free"])
            if others:
                free_arming_hold(built, placement, descriptor, registers, open_time, [result] + others)
        fixed_decision = result.decision
        if arith != "fixed":
            complex_samples = samples[..., 0] + 1j * samples[..., 1]
            result = float_result(float_chain.receive(complex_samples, built.first_time, descriptor, registers,
                                                      tables, arm, detector_input(built)), descriptor)
        built.detector_window = None
        decided = decision_time(descriptor, registers, open_time)
        if result.status == defs.MCH_STATUS_OK:
            ready = result.ends + OUTPUT_LATENCY + descriptor.n
        else:
            ready = decided
        outcomes.append(Outcome(placement, result, capture, ready))
        capture = decided + 1
        previous_decision = decision_cycles(built, descriptor, registers, open_time,
                                            found=result.status == defs.MCH_STATUS_OK, decision=fixed_decision)
        capture_cycles = tuple(cycle + CAPTURE_AFTER_DECISION for cycle in previous_decision)
    condition()
    for entry in built.preset_ranges:
        check_preset_range(built, entry)
    flag_drops(built, outcomes)
    flag_jump(built, outcomes)
    assign_slots(outcomes)
    return outcomes


# samples kept between a dropped slot and the arming or read-done of a window, which the model only estimates
DROP_MARGIN = 1500
READ_DONE_LAG = 2500


def apply_drops(built, drops):
    """Enabled chains that miss a slot: the conditioner takes a zero sample for them (conditioner
    document, Input checks). Each entry is [absolute sample time, chain mask]."""
    result = []
    for when, mask in drops:
        index = int(when) - built.first_time
        enabled = (built.registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
        if mask & enabled == enabled:
            raise ValueError("drops: a slot needs one enabled chain that stays valid")
        if not 0 <= index < built.length:
            raise ValueError("drops: sample %d lies outside the scene" % when)
        for chain in range(defs.MCH_CHAINS):
            if not (mask >> chain) & 1:
                continue
            words = built.registers.cond[chain]
            if words["CTRL"] & 4 or (words["CTRL"] >> 8) & 0xFF != cond.GAIN_RESET:
                # the zero is taken after the front end's gain stage, which is unity only at the reset word
                raise ValueError("drops: chain %d must keep its gain at the reset word" % chain)
            built.adc_i[chain, index] = 0
            built.adc_q[chain, index] = 0
        result.append((index, int(mask)))
    return result


def flag_pulse(outcomes, when, flag, what):
    """Set a conditioner error flag on every detected burst whose window was armed, or whose burst was not
    yet read, at sample time ``when``.

    The error pulse hits a slot that is ARMED, or BOUND up to its read-done (burst controller document,
    Results). A pulse closer than the margins to an estimated arming or read-done is refused.
    """
    for outcome in outcomes:
        result = outcome.result
        if result.status in (defs.MCH_STATUS_INVALID, defs.MCH_STATUS_LATE):
            continue
        armed = outcome.capture + ARM_LATENCY
        done = result.ends if result.status == defs.MCH_STATUS_OK else outcome.ready
        if abs(when - armed) < DROP_MARGIN or done - DROP_MARGIN < when < done + READ_DONE_LAG:
            raise ValueError("tag %d: the %s at %d is too close to its arming near %d or read-done near %d"
                             % (result.tag, what, when, armed, done))
        if armed < when < done and result.status == defs.MCH_STATUS_OK:
            result.flags |= 1 << flag


def flag_drops(built, outcomes):
    for index, _mask in getattr(built, "drops", []):
        flag_pulse(outcomes, built.first_time + index, defs.MCH_FLAG_TVALID_ERR, "drop")


def flag_jump(built, outcomes):
    """time_err of the bursts a sample-time jump hits. Every time from the jump on is written later by
    the jump's size, and no burst may lie across it, so the model itself works in unbroken time."""
    if built.jump is None:
        return
    at, _by = built.jump
    for outcome in outcomes:
        placement = outcome.placement
        end = outcome.result.ends if outcome.result.status == defs.MCH_STATUS_OK else \
            placement["arrival"] + placement["burst"].length
        descriptor = placement["descriptor"]
        begin = min(placement["arrival"], descriptor.start - descriptor.n // 2 - descriptor.cp) - DROP_MARGIN
        if begin < at < end + READ_DONE_LAG:
            raise ValueError("tag %d: the time jump at %d falls inside its burst" % (descriptor.tag, at))
    flag_pulse(outcomes, at, defs.MCH_FLAG_TIME_ERR, "time jump")


def later(built, time):
    """An absolute sample time as the testbench presents it, after a time jump where there is one."""
    if built.jump is not None and time >= built.jump[0]:
        return time + built.jump[1]
    return time


REPORT_HOLD_FALL = 2
DECISION_HOLD_FALL = 2
# samples kept clear around a window abort's write, and from the write to the next capture, which is
# at least the write's latency plus the abort guard (burst controller document, Abort)
ABORT_GUARD = 128
WINDOW_ABORT_MARGIN = 128
WINDOW_ABORT_CAPTURE = ABORT_GUARD + 72
# A held window's abort lowers agc_hold two cycles after the cycle the write is acted on, which follows
# the write's issue by the register port's latency, so the fall is left unchecked for a while.
ABORT_HOLD_FALL = 10
ABORT_HOLD_FREE = 48
# A write accepted in cycle k is acted on in cycle k + 1, and the window's hold falls two cycles after that
# (burst controller document, Abort and AGC hold).
ABORT_ACCEPTED_FALL = 3


def held_abort(built, placement, samples, blank, registers, tables, arm, open_time, when, build_name,
               exact_write=False):
    """A window aborted after its crossing raised the hold and before its decision.

    With exact_write the testbench has the write accepted in the cycle that presents sample ``when``,
    so the hold's fall is exact. Otherwise it is only known to within the register write's latency, and
    the window's chains must have DC removal and the AGC off, where the hold does not change the samples.
    """
    descriptor = placement["descriptor"]
    if not exact_write and holds_matter(built.registers, descriptor.chains):
        raise ValueError("tag %d: a window aborted after its crossing needs DC removal and the AGC off, or "
                         "abort_exact" % descriptor.tag)
    result = receiver_fixed.receive(samples, built.first_time, descriptor, registers, tables, arm, build_name,
                                    blank, None, detector_input(built))
    decision = result.decision
    if decision is None or decision["hold_index"] is None:
        raise ValueError("tag %d: the window abort at %d comes after the search began, but the window has no "
                         "crossing" % (descriptor.tag, when))
    pairs = min(max(descriptor.pairs, 1), 5)
    beat = decision["base"] + (pairs - 1) * decision["delta"] + decision["hold_index"] - built.first_time
    decided = decision_time(descriptor, registers, open_time)
    if not beat + cond.HOLD_RISE_AFTER_BEAT + WINDOW_ABORT_MARGIN < when - built.first_time < \
            decided - built.first_time - 2 * WINDOW_ABORT_MARGIN:
        raise ValueError("tag %d: the window abort at %d must fall between the hold's rise after %d and the "
                         "decision near %d" % (descriptor.tag, when, built.first_time + beat, decided))
    rise = cycle_of(built, beat) + cond.HOLD_RISE_AFTER_BEAT
    written = cycle_of(built, when - built.first_time)
    if exact_write:
        built.holds.append([descriptor.chains, rise, written + ABORT_ACCEPTED_FALL])
        return
    built.holds.append([descriptor.chains, rise, written + ABORT_HOLD_FALL])
    built.hold_free.append((descriptor.chains, written, None, ABORT_HOLD_FREE))
def range_abort(built, descriptor, registers, open_time, result, after):
    """ABORT.WINDOW accepted ``after`` cycles past the cycle that presents the sample at the end of the window's
    range at the block's input, around the decision.

    The write is acted on in the next cycle, and the window is aborted unless its decision is counted in that
    cycle or before (burst controller document, Abort and Meeting events). Returns the write's cycle and
    whether the decision was counted. A write within a cycle of the decision is refused, because the model's
    decision cycle is exact only as the documents give it.
    """
    end, _span = range_end(descriptor, registers, open_time)
    written = cycle_of(built, end - built.first_time) + after
    found = result.status == defs.MCH_STATUS_OK
    earliest, latest = decision_cycles(built, descriptor, registers, open_time, found, result.decision)
    if earliest != latest:
        raise ValueError("tag %d: the decision cycle is not known exactly" % descriptor.tag)
    if abs(earliest - (written + 1)) <= 1:
        raise ValueError("tag %d: the window abort acts in cycle %d, within a cycle of the decision in %d"
                         % (descriptor.tag, written + 1, earliest))
    return written, earliest <= written + 1


# A late window's arm time T against the offered sample, and the detector's first sample against T, as
# the controller document gives them: the capture comes a few cycles after the offer and T is the
# conditioner's output time then, and the detector's record arrives 9 to 16 cycles after the capture.
OFFER_ARM = -3
OFFER_METRIC = 14
OFFER_ARM_RANGE = (-10, -6, -3, 0, 4)
OFFER_METRIC_RANGE = (8, 11, 14, 17, 20)


def decided_fields(result, pairs):
    fields = (result.status, result.timing, result.frac, result.peak, result.flags, result.g, result.fine,
              tuple(result.noise), result.nsym, result.slips, result.stuffs)
    decision = result.decision
    if decision and decision["hold_index"] is not None:
        fields += (decision["base"] + (pairs - 1) * decision["delta"] + decision["hold_index"],)
    return fields


def check_late_window(result, samples, blank, first_time, descriptor, registers, tables, arm, metric_from,
                      build_name, detector, free=False):
    """Refuse a late window whose result depends on the arming cycle within its uncertainty.

    With ``free`` only the status must hold for every arming. The other fields are then left unchecked,
    and the results that differ are returned, so that the hold can be left unchecked where they place it.
    """
    pairs = min(max(descriptor.pairs, 1), 5)
    want = decided_fields(result, pairs)
    nominal = arm - OFFER_ARM
    others = []
    for arm_offset in OFFER_ARM_RANGE:
        for metric_offset in OFFER_METRIC_RANGE:
            other = receiver_fixed.receive(samples, first_time, descriptor, registers, tables,
                                           nominal + arm_offset, build_name, blank,
                                           nominal + arm_offset + metric_offset, detector)
            if free and other.status == result.status:
                if decided_fields(other, pairs) != want:
                    others.append(other)
                    result.exact = False
                continue
            if decided_fields(other, pairs) != want:
                raise ValueError("tag %d: the late window's result changes with the arming cycle (T at the "
                                 "offer %+d, first metric sample T + %d); move the burst further into its "
                                 "window" % (descriptor.tag, arm_offset, metric_offset))
    return others


# cycles from the latest decision or hold fall of an arming_free window to the next window's offer
ARMING_FREE_MARGIN = 256


def free_arming_hold(built, placement, descriptor, registers, open_time, results):
    """Leave the hold of a late window unchecked from its earliest rise to its latest fall over the armings.

    The decision cycle then moves with the arming as well, so the window must be the scenario's last, or
    the next window must be offered after the latest fall.
    """
    pairs = min(max(descriptor.pairs, 1), 5)
    rises, falls = [], []
    for result in results:
        shape = result.decision
        if shape and shape["hold_index"] is not None:
            beat = shape["base"] + (pairs - 1) * shape["delta"] + shape["hold_index"] - built.first_time
            rises.append(cycle_of(built, beat) + cond.HOLD_RISE_AFTER_BEAT)
        if result.status == defs.MCH_STATUS_OK:
            falls.append(cycle_of(built, hold_end(result, descriptor) - built.first_time) + cond.HOLD_FALL_AFTER_END)
        else:
            decided, _latest = decision_cycles(built, descriptor, registers, open_time, found=False,
                                               decision=result.decision)
            falls.append(decided + DECISION_HOLD_FALL)
    if rises:
        low = min(rises) - 1
        built.hold_free.append((descriptor.chains, low, None, max(falls) + 2 - low))
    # a later window must be captured from an offer after every decision the armings can give
    index = built.placements.index(placement)
    if index + 1 < len(built.placements):
        following = built.placements[index + 1]
        if following["spec"]["offer"] is None:
            raise ValueError("tag %d: arming_free needs the scenario's last window, or a next one with offer"
                             % descriptor.tag)
        offered = following["descriptor"].start - int(following["spec"]["offer"])
        if cycle_of(built, offered - built.first_time) <= max(falls) + ARMING_FREE_MARGIN:
            raise ValueError("tag %d: the next window is offered before this one's latest decision"
                             % descriptor.tag)


def burst_abort(result, descriptor, delay, first_time):
    """The burst abort of a test that cuts a burst right after its first slip or stuff.

    The abort is issued 1.5 N after the start of the first data window that a slip or stuff moved, at
    least four symbols before the burst's end, and the testbench holds the report sink until
    ``report_release``, in cycles from the one that presents the first sample, ``delay`` cycles later.
    With every sink ready the reader waits for the next window to be written, so the window after the
    moved one ends the burst.
    """
    moved = [a for a in result.applied if a[1] and a[4] == 1 and a[0] < result.nsym - 4]
    if not moved:
        raise ValueError("tag %d: no slip or stuff early enough to abort after" % descriptor.tag)
    symbol, shift, _step, start, _source = moved[0]
    abort_time = start + descriptor.n + descriptor.n // 2
    return dict(symbol=int(symbol), shift=int(shift), window_start=int(start), abort_time=int(abort_time),
                report_release=int(abort_time - first_time + delay))


def hold_end(result, descriptor):
    """The end time that releases a bound burst's hold, computed at the decision.

    The controller takes it from the bound timing and the numerology alone, so the window shifts
    that tracking and the fine timing make later do not move it, unlike ``result.ends``.
    """
    return result.timing + descriptor.n + (1 + descriptor.ndata) * (descriptor.n + descriptor.cp)


def hold_levels(holds, count, reset=None):
    """agc_hold per chain in each input cycle (sample index), from (chain mask, rise, fall) intervals.

    A reset drops agc_hold from the cycle in which it is asserted, and a hold that would rise while
    the block is in reset never does.
    """
    levels = np.zeros((defs.MCH_CHAINS, count + cond.LATENCY), dtype=bool)
    for mask, rise, fall in holds:
        end = count + cond.LATENCY if fall is None else max(fall, 0)
        if reset is not None and rise < reset["release"]:
            if rise >= reset["assert"]:
                continue
            end = min(end, reset["assert"])
        for chain in range(defs.MCH_CHAINS):
            if (mask >> chain) & 1:
                levels[chain, max(rise, 0):end] = True
    return levels


def preset_window(built, descriptor, commit):
    """A preset window armed while earlier bursts hold every chain of its mask.

    The controller sends the preset of a chain in the cycle in which the other
    holds of that chain fall at the ports, which the model knows, rather than
    two cycles after the commit, which it only estimates. The window's own
    hold starts at its commit, under the earlier holds, and is returned.
    """
    count = cycle_count(built)
    levels = hold_levels(built.holds, count, built.reset)
    for chain in range(defs.MCH_CHAINS):
        if not (descriptor.chains >> chain) & 1:
            continue
        if commit - PRESET_MARGIN < 0 or not levels[chain, commit - PRESET_MARGIN:commit + PRESET_MARGIN].all():
            raise ValueError("tag %d: a preset window must be armed while earlier bursts hold its chains"
                             % descriptor.tag)
        fall = commit + int(np.argmin(levels[chain, commit:]))
        built.presets.append((fall, 1 << chain, descriptor.gain))
    hold = [descriptor.chains, commit, None]
    built.holds.append(hold)
    return hold


# A descriptor offered once its sample has been presented is captured one to three cycles later and
# committed six cycles after that; the preset pulse and the window's own hold come two cycles after the
# commit (burst controller document, AGC hold).
OFFER_COMMIT = 8
OFFER_COMMIT_SPREAD = 4


def offered_preset(built, descriptor, capture):
    """A preset window that no other burst holds, armed from a descriptor offered at a known sample.

    The commit cycle is known only to within OFFER_COMMIT_SPREAD cycles (see ``preset_over``).
    """
    nominal = capture + OFFER_COMMIT
    if not preset_chains_free(built, descriptor, nominal - OFFER_COMMIT_SPREAD, nominal + OFFER_COMMIT_SPREAD):
        raise ValueError("tag %d: an offered preset window must be armed while no burst holds its chains"
                         % descriptor.tag)
    return preset_over(built, descriptor, nominal - OFFER_COMMIT_SPREAD, nominal + OFFER_COMMIT_SPREAD, nominal)


def queued_commit(decision):
    """Commit cycles of a descriptor that waits in the queue while the window before it is decided.

    The capture follows the decision by one cycle and the commit the capture by ``MCH_ARM_LAT`` cycles
    (burst controller document, Arming and Detection). The decision is exact after a window without a
    detection and after a found one whose bit-true decision ``decision_cycles`` was given.
    """
    low, high = decision
    return low + 1 + ARM_LATENCY, high + 1 + ARM_LATENCY


def preset_chains_free(built, descriptor, low, high):
    """No burst holds a chain of the window's mask near the commit cycles from low to high."""
    levels = hold_levels(built.holds, cycle_count(built), built.reset)
    return not any(levels[chain, max(low - PRESET_MARGIN, 0):high + PRESET_MARGIN].any()
                   for chain in range(defs.MCH_CHAINS) if (descriptor.chains >> chain) & 1)


def preset_released(built, descriptor, commits):
    """The commit is exact and no other hold covers a chain of the mask two cycles after it.

    The controller then releases the preset in the cycle after the commit and sends it in the next, so
    preset and own hold come two cycles after the commit, as for a window that no burst holds. This
    covers a window queued behind a TIMEOUT whose own hold falls at its decision.
    """
    low, high = commits
    if low != high:
        return False
    levels = hold_levels(built.holds, cycle_count(built), built.reset)
    return not any(levels[chain, low + 2] for chain in range(defs.MCH_CHAINS) if (descriptor.chains >> chain) & 1)


def condition_chains(built, mask, save_at=None, resume=None):
    """The conditioner's outputs of the chains of a mask alone, with the holds and presets as they stand.

    save_at and resume as for ``cond.condition_scene``.
    """
    registers = copy.deepcopy(built.registers)
    field = 0xF << defs.MCH_CTRL_CHAIN_EN_LSB
    registers.ctrl = (registers.ctrl & ~field) | (registers.ctrl & field & (mask << defs.MCH_CTRL_CHAIN_EN_LSB))
    levels = hold_levels(built.holds, cycle_count(built), built.reset)
    return cond.condition_scene(np.stack([built.adc_i, built.adc_q], axis=-1), registers, levels, built.presets,
                                built.frontend, getattr(built, "slot_cycle", None), save_at, resume,
                                dc_hold_levels(built), dc_load_levels(built), built.times)


# the conditioner's outputs that a later window can read: the burst buffer's samples, blanking and gain words,
# and the coarse detector's unblanked samples and loop offsets
SCENE_KEYS = ("out", "blank", "gain", "raw", "offset")
# slots this many cycles before the first one that a candidate can change are shared by all candidates
SHARED_MARGIN = 8


def shared_prefix(built, cycle):
    """The first sample presented in or after ``cycle`` less the margin, before which candidates agree."""
    first = cycle - SHARED_MARGIN
    schedule = getattr(built, "slot_cycle", None)
    if schedule is None:
        return min(max(first, 0), built.length)
    return int(np.searchsorted(schedule, max(first, 0)))


def preset_over(built, descriptor, low, high, nominal):
    """A preset window that no other burst holds, whose commit cycle lies anywhere from low to high.

    The preset and the window's own hold are placed at the nominal commit, and agc.txt leaves the gain
    word and the hold free over the range. Once every later hold is placed, ``check_preset_range``
    conditions the scene for every commit cycle in the range. A range of one cycle is exact and leaves
    nothing free.
    """
    chains = [chain for chain in range(defs.MCH_CHAINS) if (descriptor.chains >> chain) & 1]
    hold = [descriptor.chains, nominal + 2, None]
    presets = [(nominal + 2, 1 << chain, descriptor.gain) for chain in chains]
    built.holds.append(hold)
    built.presets.extend(presets)
    if low == high:
        return hold
    span = ctrl.span_of(descriptor, built.registers.shadow["SPAN"])
    needed = descriptor.start - span - descriptor.n - descriptor.cp - ctrl.WARMUP_EXTRA - built.first_time
    built.preset_ranges.append(dict(hold=hold, presets=presets, low=low, high=high, tag=descriptor.tag,
                                    needed=needed))
    width = high - low + 2
    built.hold_free.append((descriptor.chains, low + 2, None, width))
    built.gain_free.append((descriptor.chains, low + 2 - 3 + cond.LATENCY, width))
    return hold


def check_preset_range(built, entry):
    """Refuse a preset window whose samples depend on its commit cycle within the range.

    The chains of its mask are conditioned for every commit cycle, with every other hold as placed, and
    must come out the same from a sample on that lies ahead of everything the window's detector reads.
    The later bursts on those chains are covered too, because a chain that removes DC learns the samples
    around the preset's gain step, whose cycle moves with the commit.
    """
    hold = entry["hold"]
    nominal = hold[1]
    chains = [chain for chain in range(defs.MCH_CHAINS) if (hold[0] >> chain) & 1]
    scenes = []
    base = condition_chains(built, hold[0], save_at=shared_prefix(built, entry["low"]))
    for commit in range(entry["low"], entry["high"] + 1):
        hold[1] = commit + 2
        for preset in entry["presets"]:
            built.presets.remove(preset)
        entry["presets"] = [(commit + 2, mask, word) for _cycle, mask, word in entry["presets"]]
        built.presets.extend(entry["presets"])
        scene = condition_chains(built, hold[0], resume=base)
        scenes.append({key: scene[key][chains].copy() for key in SCENE_KEYS})
    hold[1] = nominal
    for preset in entry["presets"]:
        built.presets.remove(preset)
    entry["presets"] = [(nominal, mask, word) for _cycle, mask, word in entry["presets"]]
    built.presets.extend(entry["presets"])
    length = built.adc_i.shape[1]
    differ = np.zeros(length, dtype=bool)
    for other in scenes[1:]:
        for key in SCENE_KEYS:
            diff = other[key] != scenes[0][key]
            differ |= diff.reshape(diff.shape[0], length, -1).any(axis=(0, 2))
    settled = int(np.flatnonzero(differ)[-1]) + 1 if differ.any() else 0
    if settled + SAFE_ARMING > entry["needed"]:
        raise ValueError("tag %d: the preset's commit cycle changes the samples up to %d, which the window "
                         "reads from %d" % (entry["tag"], built.first_time + settled,
                                           built.first_time + entry["needed"]))


def holds_matter(registers, chain_mask):
    """A hold changes the samples only through the AGC loop of a chain in the mask."""
    enabled = (registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
    return any((chain_mask >> chain) & (enabled >> chain) & 1 and registers.cond[chain]["CTRL"] & 0x4
               for chain in range(defs.MCH_CHAINS))


def dc_matters(registers):
    """Some enabled chain removes DC, so the window freezes and DC holds change its samples."""
    enabled = (registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
    return any((enabled >> chain) & 1 and registers.cond[chain]["CTRL"] & 0x1 for chain in range(defs.MCH_CHAINS))


# cycles from the controller's decision to the close of the window's DC freeze
DECISION_DC_CLOSE = 2


# cycles from the capture to the slot from which the conditioner compares a window's snapshot time
DC_SNAP_AFTER_CAPTURE = defs.MCH_ARM_LAT + 3
# samples either side of the schedule's arming estimate when no capture cycle is known
DC_SNAP_SPREAD = 64
# samples from the arm time T to the earliest snapshot time
DC_SNAP_AFTER_ARM = 32
# samples that a bound burst's DC hold runs on after its end time
DC_TAIL = 1024


def dc_freeze(built, descriptor, open_time, capture, capture_cycles, offer_arms=None):
    """The DC freeze of an armed window: [first cycle, end], open until its close.

    The freeze holds the slots after the window's snapshot slot, the slot with time
    s = max(open - 2(N + CP) - 32, T + 32) for the arm time T, or the first slot that the conditioner
    compares when s has passed by then (a window captured before any valid sample time, T = 0), so its
    level is high from the cycle after the DC stage of that slot. It ends at the close, or for a bound
    burst where its DC hold falls, 1,024 samples after its end time (end, exclusive). A close before
    the snapshot slot leaves it empty. When the second term governs, the snapshot slot loads the older
    checkpoint C0 instead of learning (``built.dc_loads``), unless the window closes first.

    Where the snapshot slot depends on a capture cycle that the model only bounds, the scenario is
    refused unless the DC loops do not move over those slots. A snapshot that loads C0 leaves the
    same estimate at every slot of the range unless a checkpoint falls inside it, which is refused,
    and the slots between the earliest and the latest snapshot slot must come out the same either way.
    offer_arms: the earliest and latest arm time of a descriptor whose offer governs its capture, or None.
    """
    first_term = open_time - 2 * (descriptor.n + descriptor.cp) - ctrl.DC_SNAP_AHEAD - built.first_time
    ahead = ctrl.dc_snapshot_time(open_time, descriptor) - built.first_time
    if capture_cycles is not None:
        cycles = getattr(built, "slot_cycle", None)
        def slot_from(cycle):
            return int(np.searchsorted(cycles, cycle)) if cycles is not None else cycle
        # T is the conditioner's output time in the capture cycle, the slot presented LATENCY cycles before
        arms = [slot_from(cycle - cond.LATENCY + 1) - 1 for cycle in capture_cycles]
        compares = [slot_from(cycle + DC_SNAP_AFTER_CAPTURE) for cycle in capture_cycles]
    elif offer_arms is not None:
        arms = [arm - built.first_time for arm in offer_arms]
        compares = arms
    else:
        arm = capture + ARM_LATENCY - built.first_time
        arms = [arm - DC_SNAP_SPREAD, arm + DC_SNAP_SPREAD]
        compares = arms
    if arms[0] < 0:
        arms[0] = -built.first_time
    slots = [max(ahead, arm + DC_SNAP_AFTER_ARM, compare) for arm, compare in zip(arms, compares)]
    olds = [arm + DC_SNAP_AFTER_ARM >= first_term or first_term + built.first_time < 0 for arm in arms]
    if slots[0] != slots[1] and dc_matters(built.registers):
        if olds[0] != olds[1]:
            # the snapshots that learn through their slot keep the live estimate, which must then stand still
            still_dc(built, max(min(slots), 0), max(slots) + 1, descriptor.tag)
        if olds[0] or olds[1]:
            loaded_dc_agrees(built, [max(slot, 0) for slot in slots], olds, descriptor.tag)
        else:
            still_dc(built, max(min(slots), 0), max(slots) + 1, descriptor.tag)
    freeze = [cycle_of(built, slots[1]) + 2, None]
    built.dc_freezes.append(freeze)
    if olds[1]:
        built.dc_loads.append((freeze, cycle_of(built, slots[1]) + 1))
    return freeze


def loaded_dc_agrees(built, slots, olds, tag):
    """Refuse a snapshot that loads C0 somewhere in slots low .. high unless every slot gives the same result.

    C0 is the same at every one of them unless a slot in low + 1 .. high starts a checkpoint period, and
    the slots in low + 1 .. high are corrected with the live estimate or with the loaded one, depending on
    the snapshot slot. The scene is therefore conditioned with the earliest and with the latest snapshot
    slot, and the outputs of those slots and the DC loops after them (acc, C1 and C0) must agree.
    """
    low, high = slots
    results = []
    for slot, old in zip(slots, olds):
        freeze = [cycle_of(built, slot) + 2, None]
        built.dc_freezes.append(freeze)
        if old:
            built.dc_loads.append((freeze, cycle_of(built, slot) + 1))
        try:
            scene = condition_upto(built, high + 1)
        finally:
            built.dc_freezes.remove(freeze)
            if old:
                built.dc_loads.pop()
        results.append([scene[key][:, low + 1:high + 1] for key in ("out", "raw")] + [scene["dc"]])
    if all(np.array_equal(a, b) for a, b in zip(*results)):
        return
    inside = built.times[low + 1:high + 1]
    boundary = inside[(inside & cond.CHECKPOINT_MASK) == 0]
    if len(boundary) and all(olds):
        raise ValueError("tag %d: the DC snapshot slot lies on either side of the checkpoint at sample time %d "
                         "within the arming's uncertainty" % (tag, int(boundary[0])))
    raise ValueError("tag %d: the DC snapshot slot depends on the arming cycle, and the live DC estimate "
                     "differs from the older checkpoint over slots %d to %d"
                     % (tag, int(built.times[low + 1]), int(built.times[high])))


def condition_upto(built, upto):
    """The conditioner's outputs of the slots before ``upto`` with the holds, freezes and loads as they stand."""
    levels = hold_levels(built.holds, cycle_count(built), built.reset)
    if built.reset is not None and built.reset["release"] < upto:
        raise ValueError("the DC snapshot's range is not modelled across a reset")
    adc = np.stack([built.adc_i, built.adc_q], axis=-1)[:, :upto]
    cycles = getattr(built, "slot_cycle", None)
    return cond.condition_scene(adc, built.registers, levels, built.presets, built.frontend,
                                None if cycles is None else cycles[:upto], dc_hold=dc_hold_levels(built),
                                dc_load=dc_load_levels(built), times=built.times[:upto])


def dc_load_levels(built):
    """True in the DC-stage cycle of every snapshot slot that loads the older checkpoint C0.

    A close in or before that cycle drops the load with the pending time, and so does a reset.
    """
    levels = np.zeros(cycle_count(built) + cond.LATENCY, dtype=bool)
    for freeze, cycle in getattr(built, "dc_loads", []):
        if freeze[1] is not None and freeze[1] - 1 <= cycle:
            continue
        if built.reset is not None and built.reset["assert"] <= cycle < built.reset["release"]:
            continue
        if 0 <= cycle < len(levels):
            levels[cycle] = True
    return levels


def still_dc(built, low, high, tag):
    """Refuse a window whose snapshot slot lies somewhere in low .. high - 1 unless no DC loop moves there.

    A loop moves only in a slot that it does not hold and whose corrected sample is not zero.
    """
    scene = getattr(built, "scene", None)
    if scene is None or scene["raw"].shape[1] < high:
        raise ValueError("tag %d: the DC snapshot slot depends on the arming cycle" % tag)
    held = dc_hold_levels(built)[[cycle_of(built, index) + 1 for index in range(low, high)]]
    moving = (scene["raw"][:, low:high] != 0).any(axis=(0, 2)) & ~held
    if moving.any():
        raise ValueError("tag %d: the DC snapshot slot depends on the arming cycle, and the DC loops move "
                         "over slots %d to %d" % (tag, built.first_time + low, built.first_time + high - 1))


def dc_hold_levels(built):
    """The DC hold of every chain in each input cycle, the OR of the window freezes and DC holds.

    A reset drops it as it drops agc_hold, and a freeze that would start in reset never does.
    """
    count = cycle_count(built)
    intervals = [[1, start, end] for start, end in built.dc_freezes]
    return hold_levels(intervals, count, built.reset)[0]


SAFE_ARMING = 64
PRESET_MARGIN = 256
TIMED_WRITE_DELAY = 256


def assign_slots(outcomes):
    """Lowest free slot at each capture; a slot frees when its report is accepted, reports in order."""
    free_at = [None] * defs.MCH_CTX_NUM
    previous = 0
    for outcome in outcomes:
        choices = []
        for slot in range(defs.MCH_CTX_NUM):
            if free_at[slot] is None or free_at[slot] < outcome.capture:
                choices.append(slot)
        if not choices:
            raise ValueError("tag %d: no free context slot in the model" % outcome.result.tag)
        outcome.ctx = choices[0]
        for slot in range(outcome.ctx + 1):
            if free_at[slot] is not None and abs(free_at[slot] - outcome.capture) < SLOT_MARGIN:
                outcome.ctx_certain = False
        outcome.accepted = max(outcome.ready, previous) + 2
        previous = outcome.accepted
        free_at[outcome.ctx] = outcome.accepted


def float_result(result, descriptor):
    """The floating twin's results in the fixed result's form, rounded to report words."""
    fixed = receiver_fixed.FixedResult(descriptor.tag, result["status"])
    fixed.exact = False
    fixed.peak = min(0xFFFF, int(round(result["peak"] * 4096)))
    if result["status"] != defs.MCH_STATUS_OK:
        return fixed
    fixed.timing = int(result["timing"])
    fixed.frac = int(round(result["frac"] * (1 << defs.MCH_FRAC_FRAC)))
    fixed.g = result["g"]
    fixed.fine = int(round(result["fine"] * (1 << defs.MCH_FINE_FRAC)))
    fixed.nsym = descriptor.ndata
    fixed.noise = [min(0xFFFF, int(round(value))) for value in result["nv"]]
    fixed.ends = fixed.timing + descriptor.n + (1 + descriptor.ndata) * (descriptor.n + descriptor.cp)
    for entry in result["symbols"]:
        llrs = float_eqdm.llrs_linear(entry["points"], entry["gain"], descriptor.mod)
        rows = np.zeros((len(entry["points"]), 8), dtype=np.int64)
        rows[:, :llrs.shape[1]] = np.clip(np.round(llrs), -31, 31)
        fixed.symbols.append(dict(bins=entry["bins"], llrs=rows, points=entry["points"],
                                  y=np.zeros((4, len(entry["bins"]), 2), dtype=np.int64),
                                  h=np.zeros((4, len(entry["bins"]), 2), dtype=np.int64)))
    return fixed


REPORT_ALL = (1 << 256) - 1


def write_twin_points(outcomes, path):
    """The twin's equalized points beside the transmitted ones, per burst and data symbol, for the EVM target."""
    arrays = dict(bursts=np.array(len(outcomes)))
    for index, outcome in enumerate(outcomes):
        signal = outcome.placement["burst"]
        arrays["mask_%d" % index] = np.array(outcome.placement["descriptor"].chains)
        for number, entry in enumerate(outcome.result.symbols):
            arrays["twin_%d_%d" % (index, number)] = entry["points"]
            arrays["sent_%d_%d" % (index, number)] = signal.spectra[signal.numerology.first_data_symbol() + number,
                                                                    signal.data_bins[number]]
    np.savez(path, **arrays)


def report_of(outcome):
    """The report word and the mask of bits the model vouches for."""
    result = outcome.result
    descriptor = outcome.placement["descriptor"]
    report = Report(tag=descriptor.tag, status=result.status)
    if result.status == defs.MCH_STATUS_TIMEOUT:
        report.peak = result.peak
    elif result.status == defs.MCH_STATUS_OK:
        report.ctx = outcome.ctx
        report.g = result.g
        report.flags = result.flags
        report.peak = result.peak
        report.timing = result.timing
        report.frac = result.frac
        report.fine = result.fine
        report.nsym = result.nsym
        report.slips = result.slips
        report.stuffs = result.stuffs
        report.nv = list(result.noise)
    mask = REPORT_ALL
    if not outcome.ctx_certain and result.status == defs.MCH_STATUS_OK:
        mask &= ~field_mask("ctx")
    if not result.exact:
        for name in ("flags", "peak", "timing", "frac", "fine", "slips", "stuffs", "g"):
            mask &= ~field_mask(name)
        for chain in range(defs.MCH_CHAINS):
            mask &= ~field_mask("nv%d" % chain)
    return report, mask


def truth_split(offset, result):
    """(g, fractional part in [-2, 2)) of a true offset.

    Within the tolerance of the wrap at +-2 both splits are right, and the
    model's own g picks the one to expect.
    """
    fraction = ((offset + 2.0) % 4.0) - 2.0
    step = int(round((offset - fraction) / 4))
    near_wrap = abs(abs(fraction) - 2.0) < FRAC_TOLERANCE
    if near_wrap and result.status == defs.MCH_STATUS_OK and result.g != step:
        fraction = offset - 4 * result.g
        step = result.g
    return step, fraction


def field_mask(name):
    from .desc import RPT_FIELDS
    lsb, width, _signed = RPT_FIELDS[name]
    return ((1 << width) - 1) << lsb


def write(built, outcomes, out, arith, build_name):
    os.makedirs(out, exist_ok=True)

    with open(os.path.join(out, "adc.txt"), "w") as handle:
        handle.write("# time valid c0_i c0_q c1_i c1_q c2_i c2_q c3_i c3_q\n")
        valid = (built.registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
        dropped = dict(getattr(built, "drops", []))
        columns = np.stack([built.adc_i, built.adc_q], axis=1).reshape(2 * defs.MCH_CHAINS, -1).T
        lines = ["%d %d %s\n" % (later(built, built.first_time + offset), valid & ~dropped.get(offset, 0),
                                  " ".join(str(v) for v in row))
                 for offset, row in enumerate(columns.tolist())]
        if getattr(built, "slot_cycle", None) is not None:
            # an idle cycle repeats the previous sample's time with no chain valid, so the testbench's
            # sample count stays where it was
            idle = np.diff(built.slot_cycle) - 1
            spread = []
            for offset, line in enumerate(lines):
                if offset and idle[offset - 1]:
                    spread += ["%d 0 0 0 0 0 0 0 0 0\n" % later(built, built.first_time + offset - 1)] * int(idle[offset - 1])
                spread.append(line)
            lines = spread
        handle.writelines(lines)

    with open(os.path.join(out, "regs.txt"), "w") as handle:
        handle.write("# addr data\n")
        writes = []
        for tset in range(2):
            writes += table_writes(built.tables[tset], tset, built.table_nlog2[tset])
        writes += built.registers.writes()
        for address, data in writes:
            handle.write("%04x %08x\n" % (address, data))

    with open(os.path.join(out, "regs_timed.txt"), "w") as handle:
        handle.write("# time addr data\n")
        for when, address, data in sorted(getattr(built, "timed_writes", []), key=lambda entry: entry[0]):
            handle.write("%d %04x %08x\n" % (later(built, when), address, data))

    with open(os.path.join(out, "regs_cycle.txt"), "w") as handle:
        handle.write("# cycle addr data\n")
        for when, address, data in sorted(getattr(built, "cycle_writes", []), key=lambda entry: entry[0]):
            handle.write("%d %04x %08x\n" % (when, address, data))

    with open(os.path.join(out, "desc.txt"), "w") as handle:
        handle.write("# time desc\n")
        for placement in built.placements:
            descriptor = copy.copy(placement["descriptor"])
            descriptor.start = later(built, descriptor.start)
            offered = placement.get("offered")
            handle.write("%d %s\n" % (0 if offered is None else later(built, offered), descriptor.hex()))

    exact = all(outcome.result.exact for outcome in outcomes) and arith == "fixed"
    with open(os.path.join(out, "rpt.txt"), "w") as handle:
        handle.write("# report mask\n")
        for outcome in outcomes:
            report, mask = report_of(outcome)
            if report.timing:
                report.timing = later(built, report.timing)
            handle.write("%s %s\n" % (report.hex(), to_hex(mask)))

    checks = []
    for outcome in outcomes:
        placement = outcome.placement
        descriptor = placement["descriptor"]
        result = outcome.result
        signal = placement["burst"]
        true_window = later(built, placement["arrival"] + signal.last_short_window())
        step, fraction = truth_split(placement["spec"]["offset"], result)
        if result.status == defs.MCH_STATUS_OK and placement["spec"]["present"]:
            checks.append("%d %d %d %d %d %d %.4f %.4f" % (
                descriptor.tag, result.status, step, descriptor.ndata, true_window - descriptor.cp + 1,
                true_window, fraction - FRAC_TOLERANCE, fraction + FRAC_TOLERANCE))
        elif not placement["spec"]["present"] and result.status == defs.MCH_STATUS_OK:
            # an empty window can only time out, whatever the model found in it
            checks.append("%d %d 0 0 0 0 0 0" % (descriptor.tag, defs.MCH_STATUS_TIMEOUT))
        else:
            checks.append("%d %d 0 0 0 0 0 0" % (descriptor.tag, result.status))
    with open(os.path.join(out, "rpt_check.txt"), "w") as handle:
        handle.write("# tag status g nsym timing_lo timing_hi frac_lo frac_hi\n")
        handle.write("\n".join(checks) + "\n")

    name = "llr.txt" if build_name == "rx" else "sym.txt"
    with open(os.path.join(out, name), "w") as out_handle, \
            open(os.path.join(out, "bits.txt"), "w") as bit_handle:
        if build_name == "rx":
            out_handle.write("# user last data llr0 llr1 llr2 llr3 llr4 llr5 llr6 llr7\n")
        else:
            out_handle.write("# user last data\n")
        bit_handle.write("# b0 b1 b2 b3 b4 b5 b6 b7 (-1 unused)\n")
        for outcome in outcomes:
            descriptor = outcome.placement["descriptor"]
            signal = outcome.placement["burst"]
            beats = receiver_fixed.output_beats(outcome.result, descriptor, build_name)
            if not beats:
                continue
            bit_rows = []
            if build_name == "sync":
                bit_rows.append([-1] * 8)
            for symbol_index, entry in enumerate(outcome.result.symbols):
                for position in range(len(entry["bins"])):
                    bits = [-1] * 8
                    if outcome.placement["spec"]["present"] and symbol_index < len(signal.data_bits):
                        row = signal.data_bits[symbol_index][position]
                        bits[:len(row)] = [int(b) for b in row]
                    bit_rows.append(bits)
            for (user, last, word), bits in zip(beats, bit_rows):
                if build_name == "rx":
                    llrs = [int(((word >> (6 * i)) & 63) - (64 if (word >> (6 * i + 5)) & 1 else 0))
                            for i in range(8)]
                    out_handle.write("%d %d %012x %s\n" % (user, last, word, " ".join(str(v) for v in llrs)))
                else:
                    out_handle.write("%d %d %064x\n" % (user, last, word))
                bit_handle.write(" ".join(str(b) for b in bits) + "\n")

    truth = []
    for outcome in outcomes:
        placement = outcome.placement
        signal = placement["burst"]
        result = outcome.result
        truth.append(dict(tag=placement["descriptor"].tag, present=placement["spec"]["present"],
                          arrival=placement["arrival"],
                          position=placement["arrival"] + signal.window_position(),
                          last_short_window=placement["arrival"] + signal.last_short_window(),
                          offset=placement["spec"]["offset"], cp=signal.numerology.cp,
                          status=result.status, timing=result.timing, frac=result.frac, g=result.g,
                          model_frac=result.frac / float(1 << defs.MCH_FRAC_FRAC), model_timing=result.timing,
                          model_g=result.g,
                          fine=result.fine, exact=result.exact, ctx=outcome.ctx, ctx_certain=outcome.ctx_certain,
                          capture=outcome.capture, requests=[list(map(str, r)) for r in result.requests],
                          applied=[list(map(int, a)) for a in result.applied], slips=result.slips,
                          stuffs=result.stuffs, nsym=result.nsym, abort=placement.get("abort")))
    with open(os.path.join(out, "truth.json"), "w") as handle:
        json.dump(truth, handle, indent=1)

    if built.scenario.get("nv_check"):
        write_noise_check(built, outcomes, out)
    if built.scenario.get("quiet_check"):
        write_quiet_check(built, outcomes, out, build_name)
    if built.scenario.get("meter_check"):
        write_meter_check(built, out)
    if built.scenario.get("gain_check"):
        write_gain_check(built, out)
    write_frontend(built, out)
    write_agc(built, out)
    write_sticky(built, outcomes, out)

    last_time = built.first_time + built.length
    with open(os.path.join(out, "meta.txt"), "w") as handle:
        handle.write("first_time=%d\nsamples=%d\ndescriptors=%d\nbuild=%s\nexact=%d\nlast_report=%d\n"
                     % (built.first_time, built.length, len(outcomes), build_name, int(exact),
                        later(built, max([o.accepted for o in outcomes] + [last_time]))))
        if built.reset is not None:
            handle.write("reset_release=%d\nreset_cycles=%d\n" % (built.first_time + built.reset["release"],
                                                                  built.reset["cycles"]))


def write_frontend(built, out):
    with open(os.path.join(out, "frontend.txt"), "w") as handle:
        handle.write("# latency settle, then word factor (Q14)\n")
        handle.write("%d %d\n" % (built.frontend.latency, built.frontend.settle))
        for word, factor in enumerate(built.frontend.table):
            handle.write("%d %d\n" % (word, factor))


# bits of IRQ_STATUS and CHAIN_ERR (registers document); status code s of a report sets IRQ_STATUS bit s
IRQ_REPORT = 0
IRQ_TVALID_ERR = 6
IRQ_TIME_ERR = 7
CHAIN_ERR_TIME = 8


def write_sticky(built, outcomes, out):
    """IRQ_STATUS and CHAIN_ERR once every report has been accepted, for a scenario without a reset."""
    if built.reset is not None:
        return
    irq = 1 << IRQ_REPORT if outcomes else 0
    for outcome in outcomes:
        if outcome.result.status != defs.MCH_STATUS_OK:
            irq |= 1 << outcome.result.status
    enabled = (built.registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
    chains = 0
    for _index, mask in getattr(built, "drops", []):
        chains |= mask & enabled
    if chains:
        irq |= 1 << IRQ_TVALID_ERR
    if built.jump is not None:
        irq |= 1 << IRQ_TIME_ERR
        chains |= 1 << CHAIN_ERR_TIME
    with open(os.path.join(out, "sticky.txt"), "w") as handle:
        handle.write("# irq_status chain_err (hex), after the last report\n")
        handle.write("%08x %08x\n" % (irq, chains))


def write_agc(built, out):
    """agc_gain and agc_hold per chain, as changes in cycles from the one that presents the first sample.

    ``gain`` and ``hold`` give the new value from that cycle on. ``free`` leaves a chain's hold
    unchecked for that many cycles from there, where the model only estimates the time.
    """
    scene = getattr(built, "scene", None)
    if scene is None:
        return
    count = cycle_count(built)
    levels = hold_levels(built.holds, count, built.reset)
    events = []
    for chain in range(defs.MCH_CHAINS):
        gains = scene["gain"][chain]
        for t in np.flatnonzero(np.diff(np.concatenate([[cond.GAIN_RESET], gains]))):
            events.append((cycle_of(built, t) + cond.LATENCY, chain, "gain", int(gains[t])))
        changes = np.flatnonzero(np.diff(np.concatenate([[False], levels[chain]]).astype(np.int8)))
        for t in changes:
            events.append((int(t), chain, "hold", int(levels[chain, t])))
    for mask, rise, _unused, width in getattr(built, "hold_free", []):
        for chain in range(defs.MCH_CHAINS):
            if (mask >> chain) & 1:
                events.append((int(rise), chain, "free", int(width)))
    for mask, start, width in getattr(built, "gain_free", []):
        for chain in range(defs.MCH_CHAINS):
            if (mask >> chain) & 1:
                events.append((int(start), chain, "gain_free", int(width)))
    events.sort()
    with open(os.path.join(out, "agc.txt"), "w") as handle:
        handle.write("# cycle chain kind value (samples %d)\n" % count)
        for event in events:
            handle.write("%d %d %s %d\n" % event)


METER_WORDS = ("PWR", "I2", "Q2", "IQ")


def meter_windows(out, log2len):
    """PWR, I2, Q2 and IQ of every complete meter window of one chain's conditioned slots (T, 2)."""
    length = 1 << log2len
    count = out.shape[0] // length
    parts = np.asarray(out[:count * length], dtype=np.int64).reshape(count, length, 2)
    i, q = parts[..., 0], parts[..., 1]
    shift = log2len - 8
    words = []
    for k in range(count):
        s_i2 = int(np.sum(i[k] * i[k]))
        s_q2 = int(np.sum(q[k] * q[k]))
        s_iq = int(np.sum(i[k] * q[k]))
        words.append(((s_i2 + s_q2) >> shift, s_i2 >> shift, s_q2 >> shift, (s_iq >> shift) & 0xFFFFFFFF))
    return words


def write_meter_check(built, out):
    """Each chain's meter words read back in the middle of the window after the one they describe.

    The meter windows run from the first slot after reset, which is the first sample of the scene, so
    window k holds slots k 2^m to (k + 1) 2^m - 1 (conditioner document, Power meter). Disabled chains
    read zero.
    """
    if built.reset is not None:
        raise ValueError("meter_check: a reset restarts the meter windows")
    lines = []
    scene_out = built.scene["out"]
    count = scene_out.shape[1]
    for chain in range(defs.MCH_CHAINS):
        words = built.registers.cond[chain]
        if not words["CTRL"] & 8:
            raise ValueError("meter_check: chain %d has its meter off" % chain)
        log2len = min(max(words["METER"] & 0x1F, 8), 16)
        length = 1 << log2len
        for k, values in enumerate(meter_windows(scene_out[chain], log2len)):
            read = (k + 1) * length + length // 2
            if read + length // 2 > count:
                break
            lines.append((later(built, built.first_time + read), chain) + values)
    if not lines:
        raise ValueError("meter_check: no meter window completes inside the scene")
    lines.sort()
    with open(os.path.join(out, "meter_check.txt"), "w") as handle:
        handle.write("# time chain pwr i2 q2 iq (hex)\n")
        for entry in lines:
            handle.write("%d %d %08x %08x %08x %08x\n" % entry)


GAIN_QUIET = 300
GAIN_READ_SPACING = 1500


def write_gain_check(built, out):
    """Each enabled chain's GAIN word (gain, hold, blanking, steps since reset), to be read at times
    around which none of its parts changes for GAIN_QUIET samples either side (conditioner document,
    Power meter, the read-only words)."""
    if built.reset is not None:
        raise ValueError("gain_check: a reset restarts the step count")
    scene = built.scene
    count = scene["gain"].shape[1]
    levels = hold_levels(built.holds, count, built.reset)
    enabled = (built.registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
    lines = []
    for chain in range(defs.MCH_CHAINS):
        if not (enabled >> chain) & 1:
            continue
        steps = sorted(t for c, t, _word in scene["steps"] if c == chain)
        gains = scene["gain"][chain]
        blank = scene["blank"][chain]
        hold = levels[chain]
        last = -GAIN_READ_SPACING
        for t in range(GAIN_QUIET + cond.LATENCY, count - GAIN_QUIET):
            if t - last < GAIN_READ_SPACING:
                continue
            window = slice(t - GAIN_QUIET - cond.LATENCY, t + GAIN_QUIET)
            if (np.any(gains[window] != gains[t]) or np.any(blank[window] != blank[t])
                    or np.any(hold[window] != hold[t])):
                continue
            # the quiet span reaches back over the five cycles from a slot to its word on agc_gain
            taken = sum(1 for step in steps if step <= t)
            word = (int(gains[t]) | int(hold[t]) << 8 | int(blank[t]) << 9 | (taken & 0xFFFF) << 16)
            lines.append((later(built, built.first_time + t), chain, word))
            last = t
    if not lines:
        raise ValueError("gain_check: no quiet time to read a GAIN word")
    lines.sort()
    with open(os.path.join(out, "gain_check.txt"), "w") as handle:
        handle.write("# time chain gain_word (hex)\n")
        for entry in lines:
            handle.write("%d %d %08x\n" % entry)


NOISE_BOUND_DB = 0.5


def write_noise_check(built, outcomes, out):
    """Bounds on each chain's mean reported nv over the received bursts: the true noise variance +-0.5 dB.

    nv is in units of 256 LSB^2 of the FFT output, whose noise at a bin is
    (rms^2 + 1/6) 64 N / 2^(2 ceil(n/2)) for an ADC noise RMS of rms, the
    1/6 being the ADC's rounding.
    """
    sizes = {outcome.placement["descriptor"].nlog2 for outcome in outcomes}
    if len(sizes) != 1:
        raise ValueError("nv_check needs one FFT size for every burst")
    nlog2 = sizes.pop()
    scale = 64.0 * (1 << nlog2) / 2.0 ** (2 * ((nlog2 + 1) // 2)) / 256.0
    with open(os.path.join(out, "nv_check.txt"), "w") as handle:
        handle.write("# chain nv_lo nv_hi truth\n")
        for chain in range(defs.MCH_CHAINS):
            if not any((outcome.placement["descriptor"].chains >> chain) & 1 for outcome in outcomes):
                continue
            truth = (built.noise_rms[chain] ** 2 + 1 / 6.0) * scale
            handle.write("%d %.3f %.3f %.3f\n" % (chain, truth * 10 ** (-NOISE_BOUND_DB / 10),
                                                   truth * 10 ** (NOISE_BOUND_DB / 10), truth))


# a noiseless burst's noise variance is the rounding of the fixed-point chain only, far below one unit
# of 256 LSB^2, so its word stays at the floor of 1 and one LSB above it covers the quotient's rounding
QUIET_NV_MAX = 2


def quiet_bursts(built):
    """The bursts of a quiet_check scenario, which must all be noiseless over a flat channel."""
    if any(rms > 0 for rms in built.noise_rms):
        raise ValueError("quiet_check: the scene has noise")
    for placement in built.placements:
        spec = placement["spec"]
        if spec["snr_db"] is not None or spec["taps"] is not None or spec["ppm"] or spec["ramp_error"]:
            raise ValueError("quiet_check: tag %d is not a noiseless burst over a flat channel"
                             % placement["descriptor"].tag)
        if spec["agc_steps"]:
            raise ValueError("quiet_check: tag %d has a gain step" % placement["descriptor"].tag)
    if any(dc != 0 or gain_db or phase_deg for dc, gain_db, phase_deg in built.impairments):
        raise ValueError("quiet_check: the scene has a DC offset or IQ imbalance")
    return [p for p in built.placements if p["spec"]["present"]]


def write_quiet_check(built, outcomes, out, build_name):
    """Ground truth of noiseless bursts: each chain's nv at its floor, and every data bin decided right.

    quiet_check.txt lists the tag, chain mask and largest nv of every legal descriptor with a burst in
    its window.
    points.txt gives, for each line of bits.txt, the transmitted point of a data beat (unit mean power)
    and the constellation's smallest distance, or zeros for a header beat.
    """
    # a descriptor that breaks a rule gets its INVALID report from the bounds, and no data
    placements = [placement for placement in quiet_bursts(built)
                  if not ctrl.invalid_reasons(placement["descriptor"], built.registers.shadow["SPAN"])]
    # "bound" asks it only of the bursts that the model binds, where the scenario also has refused ones
    if built.scenario.get("quiet_check") == "bound":
        bound = [outcome.placement for outcome in outcomes if outcome.result.status == defs.MCH_STATUS_OK]
        placements = [placement for placement in placements if any(placement is other for other in bound)]
    with open(os.path.join(out, "quiet_check.txt"), "w") as handle:
        handle.write("# tag chains nv_max\n")
        for placement in placements:
            descriptor = placement["descriptor"]
            handle.write("%d %d %d\n" % (descriptor.tag, descriptor.chains, QUIET_NV_MAX))
    with open(os.path.join(out, "bits.txt")) as bits_handle, \
            open(os.path.join(out, "points.txt"), "w") as handle:
        handle.write("# used re im dmin\n")
        beat_mods = []
        for outcome in outcomes:
            descriptor = outcome.placement["descriptor"]
            if not receiver_fixed.output_beats(outcome.result, descriptor, build_name):
                continue
            if build_name == "sync":
                beat_mods.append(None)
            for entry in outcome.result.symbols:
                beat_mods += [descriptor.mod] * len(entry["bins"])
        rows = [line.split() for line in bits_handle if not line.startswith("#")]
        if len(rows) != len(beat_mods):
            raise ValueError("quiet_check: %d bit rows for %d beats" % (len(rows), len(beat_mods)))
        for row, mod in zip(rows, beat_mods):
            bits = [int(b) for b in row]
            if mod is None or bits[0] < 0:
                handle.write("0 0 0 0\n")
                continue
            width = 2 * (mod + 1)
            point = constellation.map_bits(np.asarray(bits[:width]).reshape(1, width), mod)[0]
            handle.write("1 %.9f %.9f %.9f\n" % (point.real, point.imag, 2 * constellation.SCALE[mod]))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mchmodel.vectors")
    parser.add_argument("scenario")
    parser.add_argument("--out", required=True)
    parser.add_argument("--arith", choices=("fixed", "float"), default="fixed")
    parser.add_argument("--build", choices=("rx", "sync"), default=None)
    args = parser.parse_args(argv)
    scenario = load_scenario(args.scenario)
    build_name = args.build or scenario.get("build", "rx")
    built = build(scenario)
    try:
        outcomes = run_model(built, args.arith, build_name)
    except NotImplementedError as error:
        sys.exit("vectors: the bit-true model cannot produce exact expectations yet (%s); "
                 "use --arith float for approximate ones" % error)
    write(built, outcomes, args.out, args.arith, build_name)
    if args.arith == "float":
        write_twin_points(outcomes, os.path.join(args.out, "twin_points.npz"))


if __name__ == "__main__":
    main()
