"""Input conditioner, bit-true to the conditioner document, and the front end's gain stage."""
import copy

import numpy as np

from .. import defs
from .arith import saturate, wrap

LATENCY = 5

# agc_hold at the ports, in input cycles with one sample per cycle (burst controller document, AGC hold,
# At the ports): it rises X + 7 cycles after the cycle that presents the sample of the crossing's metric
# beat, with X = 38 from the double correlator document (Last pass), and falls 9 cycles after the cycle
# that presents the sample at the burst's end time.
CROSSING_LATENCY = 38
HOLD_RISE_AFTER_BEAT = CROSSING_LATENCY + 7
HOLD_FALL_AFTER_END = 9
UPDATE_SLOT = 16
PERIOD_MIN = 32
SINCE_MAX = (1 << 18) - 1
DC_LIMIT = 1 << 27
GAIN_MAX = 255
GAIN_RESET = 0x40
# the loop offset and its pending sum are taken modulo 1,024
OFFSET_MODULO = 1 << 10
CHECKPOINT_MASK = (1 << defs.MCH_DC_CKPT_LOG2) - 1


def checkpoint_slots(times, count):
    """bool (count,): the slots whose sample time has its low MCH_DC_CKPT_LOG2 bits zero.

    times: int (count,) sample time of each slot, or None for the slot index itself.
    """
    times = np.arange(count, dtype=np.int64) if times is None else np.asarray(times, dtype=np.int64)
    return (times & CHECKPOINT_MASK) == 0


def datapath(samples, ctrl_word, dc_word, iq_a, iq_b, hold=None, times=None, load=None):
    """DC removal and IQ correction of one chain's slots.

    samples: int (T, 2) 12-bit {I, Q}; hold: bool (T,) the DC hold sampled
    at each sample's DC stage, or None; times: int (T,) the sample time of
    each slot (None: the slot index); load: bool (T,) the snapshot slots
    whose pending old bit is set, which load the older checkpoint C0, or
    None. Returns int (T, 2) before blanking.
    """
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[0]
    if ctrl_word & 1:
        hold = np.zeros(count, dtype=bool) if hold is None else np.asarray(hold, dtype=bool)
        out, _state = dc_removal(samples, dc_word & 0xF, hold, (0, 0), checkpoint_slots(times, count), load)
    else:
        out = samples.copy()
    return iq_correction(out, ctrl_word, iq_a, iq_b)


def dc_removal(samples, shift, hold, state, checkpoint=None, load=None):
    """y = x - (acc >>> k), and acc += y unless the slot is held or loads C0.

    state: (acc_i, acc_q) at the first slot, with both checkpoints cleared.
    checkpoint and load: bool (T,) or None, as for ``dc_run``. Returns
    (y (T, 2), acc after the last sample).
    """
    loops = [DcLoop(state[0]), DcLoop(state[1])]
    out = dc_run(samples, shift, hold, loops, checkpoint, load)
    return out, (loops[0].accumulator, loops[1].accumulator)


def dc_run(samples, shift, hold, loops, checkpoint=None, load=None):
    """``DcLoop.slot`` over a run of slots, for both components, from the state of ``loops`` on.

    checkpoint: bool (T,) the slots whose sample time starts a checkpoint
    period; load: bool (T,) the snapshot slots that load C0. The loops are
    left as they stand after the last slot. Returns y (T, 2).
    """
    samples = np.asarray(samples, dtype=np.int64)
    count = len(samples)
    out = np.zeros((count, 2), dtype=np.int64)
    frozen = np.asarray(hold, dtype=bool).tolist()
    marks = [False] * count if checkpoint is None else np.asarray(checkpoint, dtype=bool).tolist()
    loads = [False] * count if load is None else np.asarray(load, dtype=bool).tolist()
    for part in range(2):
        # DcLoop.slot written out, because this loop runs over every sample of a scene
        loop = loops[part]
        accumulator, newer, older = loop.accumulator, loop.newer, loop.older
        values = samples[:, part].tolist()
        result = [0] * count
        for index, x in enumerate(values):
            before = accumulator
            result[index] = x - (before >> shift)
            if marks[index]:
                older, newer = newer, before
            if frozen[index]:
                continue
            if loads[index]:
                accumulator = older
                continue
            accumulator = before + result[index]
            if accumulator >= DC_LIMIT or accumulator < -DC_LIMIT:
                accumulator = ((accumulator + DC_LIMIT) & ((1 << 28) - 1)) - DC_LIMIT
        out[:, part] = result
        loop.accumulator, loop.newer, loop.older = accumulator, newer, older
    return out


class DcLoop:
    """One component's DC accumulator and its checkpoints C1 (newer) and C0 (older).

    In the DC stage of a slot: a slot whose sample time starts a checkpoint
    period moves C1 to C0 and the accumulator as it entered the slot to C1;
    then a held slot keeps the accumulator, a snapshot slot with its old bit
    that nothing holds loads C0, and any other slot adds y. y uses the
    accumulator that the slot entered with.
    """

    def __init__(self, accumulator=0):
        self.accumulator = accumulator
        self.newer = 0
        self.older = 0

    def slot(self, x, shift, held, checkpoint=False, load=False):
        before = self.accumulator
        y = x - (before >> shift)
        if checkpoint:
            self.older, self.newer = self.newer, before
        if load and not held:
            self.accumulator = self.older
        elif not held:
            value = before + y
            if value >= DC_LIMIT or value < -DC_LIMIT:
                value = ((value + DC_LIMIT) & ((1 << 28) - 1)) - DC_LIMIT
            self.accumulator = value
        return y

    def clear(self):
        """DC_EN low, a disabled chain or reset."""
        self.accumulator = self.newer = self.older = 0


def iq_coefficients(ctrl_word, iq_a, iq_b):
    if not ctrl_word & 2:
        return 16384, 0, 0, 16384
    return (int(wrap(iq_a & 0xFFFF, 16)), int(wrap(iq_a >> 16, 16)), int(wrap(iq_b & 0xFFFF, 16)),
            int(wrap(iq_b >> 16, 16)))


def iq_correction(y, ctrl_word, iq_a, iq_b):
    a11, a12, a21, a22 = iq_coefficients(ctrl_word, iq_a, iq_b)
    y = np.asarray(y, dtype=np.int64)
    i_out = saturate((a11 * y[:, 0] + a12 * y[:, 1] + 8192) >> 14, 12)
    q_out = saturate((a21 * y[:, 0] + a22 * y[:, 1] + 8192) >> 14, 12)
    return np.stack([i_out, q_out], axis=-1)


def condition(samples, registers, chain, hold=None, times=None, load=None):
    """One chain through the datapath with its conditioner words (registers.cond[chain])."""
    words = registers.cond[chain]
    return datapath(samples, words["CTRL"], words["DC"], words["IQ_A"], words["IQ_B"], hold, times, load)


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


class FrontEnd:
    """The RF front end's gain stage as the testbench models it, in integers.

    A gain word on agc_gain in cycle c reaches the sample of cycle
    c + latency. The factor (Q14, word 64 is one) then moves from its value
    at that sample to the new word's table entry over settle samples:
    f_j = new + trunc((old - new) * max(settle - 1 - j, 0) / settle) for the
    j-th sample from there. A sample becomes sat12((x f + 8192) >>> 14).
    """

    def __init__(self, latency=64, settle=0, table=None):
        self.latency = int(latency)
        self.settle = int(settle)
        self.table = list(table) if table is not None else gain_table()

    @staticmethod
    def settling(old, new, position, settle):
        if settle <= 0:
            return new
        remaining = max(settle - 1 - position, 0)
        product = (old - new) * remaining
        quotient = abs(product) // settle
        return new + (quotient if product >= 0 else -quotient)

    @staticmethod
    def apply(value, factor):
        result = (value * factor + 8192) >> 14
        return max(-2048, min(2047, result))


def gain_table():
    """Q14 factor of every gain word: 0.5 dB a code, word 64 at one."""
    return [int(np.floor(16384 * 10 ** ((word - GAIN_RESET) * 0.5 / 20) + 0.5)) for word in range(256)]


class ChainState:
    def __init__(self, words):
        self.ctrl = words["CTRL"]
        self.shift = words["DC"] & 0xF
        self.coefficients = iq_coefficients(words["CTRL"], words["IQ_A"], words["IQ_B"])
        self.target = words["AGC_TARGET"]
        self.period = max(words["AGC_TIMING"] & 0xFFFF, PERIOD_MIN)
        self.latency = (words["AGC_TIMING"] >> 16) & 0xFFFF
        self.settle = words["AGC_SETTLE"] & 0xFFFF
        self.manual = (words["CTRL"] >> 8) & 0xFF
        self.dc_loops = [DcLoop(), DcLoop()]
        self.gain = GAIN_RESET
        self.count = 0
        self.since = SINCE_MAX
        self.decision_valid = False
        self.decision_step = 0
        self.power_sum = 0
        self.power_count = 0
        self.offset = 0
        self.offset_pending = 0
        # front end
        self.factor = 16384
        self.factor_from = 16384
        self.factor_to = 16384
        self.settle_position = 0
        self.pending = []
        self.preset_index = 0
        self.pending_preset = None
        self.segment_start = -(1 << 40)


def condition_scene(adc, registers, hold=None, presets=(), frontend=None, cycles=None, save_at=None,
                    resume=None, dc_hold=None, dc_load=None, times=None):
    """Every chain of a scene through the conditioner, one input slot per sample.

    adc: int (chains, T, 2) samples before the front end's gain stage.
    cycles: int (T,) the input cycle that presents each sample, increasing,
    or None for one sample per cycle from cycle 0 (sample t in cycle t).
    hold: bool (chains, C + LATENCY) level of cond_hold in each input cycle,
    C being the cycle after the last sample's, or None. It holds the AGC
    loops only. dc_hold: bool (C + LATENCY) the DC estimate's hold of every
    chain in each input cycle (the window freeze or cond_dc_hold), or None.
    dc_load: bool (C + LATENCY) true in the DC-stage cycle of every snapshot
    slot whose pending old bit is set, where acc loads C0, or None. times:
    int (T,) the sample time of each slot, which places the checkpoints, or
    None for the slot index.
    presets: (cycle, chain mask, word) pulses of cond_preset_valid.
    frontend: FrontEnd applying the gain words, or None for none.
    Returns dict: out (chains, T, 2) after blanking, blank (chains, T), gain
    (chains, T) the word after each slot, which shows on agc_gain from cycle
    cycles[t] + LATENCY, steps [(chain, t, word)], applied (chains, T, 2),
    the samples after the front end, raw (chains, T, 2), the output before
    blanking (cond_out_raw), offset (chains, T), the loop offset of each
    slot (cond_out_offset, 0 to 1,023), and dc (chains, 2, 3), the DC loops'
    acc, C1 and C0 of I and Q after the last slot.

    save_at: a sample index at which the loop state of every chain whose gain
    can move is kept, in ``states``. resume: such a scene, whose samples
    before its ``save_at`` this one shares, to start those chains from there.
    """
    adc = np.asarray(adc, dtype=np.int64)
    chains, count = adc.shape[0], adc.shape[1]
    enabled = (registers.ctrl >> 4) & 0xF
    cycles = np.arange(count, dtype=np.int64) if cycles is None else np.asarray(cycles, dtype=np.int64)
    total = int(cycles[-1]) + 1 if count else 0
    if hold is None:
        hold = np.zeros((chains, total + LATENCY), dtype=bool)
    hold = np.asarray(hold, dtype=bool)
    dc_hold = np.zeros(hold.shape[1], dtype=bool) if dc_hold is None else np.asarray(dc_hold, dtype=bool)
    dc_load = np.zeros(len(dc_hold), dtype=bool) if dc_load is None else np.asarray(dc_load, dtype=bool)
    marks = checkpoint_slots(times, count)
    out = np.zeros_like(adc)
    raw = np.zeros_like(adc)
    blank = np.zeros((chains, count), dtype=bool)
    gains = np.full((chains, count), GAIN_RESET, dtype=np.int64)
    offsets = np.zeros((chains, count), dtype=np.int64)
    dc_state = np.zeros((chains, 2, 3), dtype=np.int64)
    applied = adc.copy()
    steps = []
    saved = {}

    for chain in range(chains):
        if not (enabled >> chain) & 1:
            continue
        state = ChainState(registers.cond[chain])
        agc_on = bool(state.ctrl & 4)
        if not agc_on and state.manual == GAIN_RESET:
            # no gain word can move: the datapath alone
            y = adc[chain]
            if state.ctrl & 1:
                y = dc_run(y, state.shift, dc_hold[cycles + 1], state.dc_loops, marks, dc_load[cycles + 1])
                dc_state[chain] = [[loop.accumulator, loop.newer, loop.older] for loop in state.dc_loops]
            out[chain] = iq_correction(y, state.ctrl, *registers_iq(registers, chain))
            raw[chain] = out[chain]
            continue
        chain_presets = sorted((cycle, word) for cycle, mask, word in presets if (mask >> chain) & 1)
        start = 0
        if resume is not None and chain in resume["states"]:
            start = resume["save_at"]
            state = copy.deepcopy(resume["states"][chain])
            for key, target in (("out", out), ("blank", blank), ("gain", gains), ("applied", applied),
                                ("raw", raw), ("offset", offsets)):
                target[chain, :start] = resume[key][chain, :start]
            steps += [(c, t, word) for c, t, word in resume["steps"] if c == chain and t < start]
        result = _chain_loop(adc[chain], state, hold[chain], chain_presets, frontend, cycles.tolist(), start,
                             save_at, dc_hold, dc_load, marks)
        (out[chain, start:], blank[chain, start:], gains[chain, start:], applied[chain, start:],
         raw[chain, start:], offsets[chain, start:]) = result[:6]
        steps += [(chain, t, word) for t, word in result[6]]
        if result[7] is not None:
            saved[chain] = result[7]
        dc_state[chain] = [[loop.accumulator, loop.newer, loop.older] for loop in state.dc_loops]
    scene = dict(out=out, blank=blank, gain=gains, steps=steps, applied=applied, raw=raw, offset=offsets,
                 dc=dc_state)
    if save_at is not None:
        scene.update(states=saved, save_at=save_at)
    return scene


def registers_iq(registers, chain):
    words = registers.cond[chain]
    return words["IQ_A"], words["IQ_B"]


def _chain_loop(samples, state, hold, presets, frontend, cycles, start=0, save_at=None, dc_hold=None,
                dc_load=None, marks=None):
    """One chain's slots from ``start`` on, with ``state`` as it stands before that slot.

    hold is the chain's AGC hold, dc_hold the DC hold and dc_load the old-estimate loads in each cycle
    (none when None), and marks the checkpoint slots (indexed like samples, none when None).

    Returns the outputs from ``start`` on, the steps and a copy of the state before slot ``save_at``.
    """
    count = samples.shape[0]
    out = np.zeros((count - start, 2), dtype=np.int64)
    raw = np.zeros((count - start, 2), dtype=np.int64)
    blank = np.zeros(count - start, dtype=bool)
    gains = np.zeros(count - start, dtype=np.int64)
    offsets = np.zeros(count - start, dtype=np.int64)
    applied = np.zeros((count - start, 2), dtype=np.int64)
    steps = []
    saved = None
    a11, a12, a21, a22 = state.coefficients
    dc_on = bool(state.ctrl & 1)
    agc_on = bool(state.ctrl & 4)
    preset_index = state.preset_index
    pending_preset = state.pending_preset
    values = samples.tolist()
    # the factor moves once a cycle, with or without a sample, from the cycle its word arrives
    segment_start = state.segment_start
    for t in range(start, count):
        if t == save_at:
            state.preset_index = preset_index
            state.pending_preset = pending_preset
            state.segment_start = segment_start
            saved = copy.deepcopy(state)
        cycle = cycles[t]
        # front end: a word reaches the sample frontend.latency cycles after it shows
        x_i, x_q = values[t]
        if frontend is not None:
            while state.pending and state.pending[0][0] <= cycle:
                arrival, word = state.pending.pop(0)
                state.factor_from = FrontEnd.settling(state.factor_from, state.factor_to,
                                                      arrival - 1 - segment_start, frontend.settle)
                state.factor_to = frontend.table[word]
                segment_start = arrival
            state.factor = FrontEnd.settling(state.factor_from, state.factor_to, cycle - segment_start,
                                             frontend.settle)
            x_i = FrontEnd.apply(x_i, state.factor)
            x_q = FrontEnd.apply(x_q, state.factor)
        applied[t - start] = (x_i, x_q)

        # DC removal, hold sampled at the DC stage (one cycle after the input cycle)
        if dc_on:
            held_dc = dc_hold is not None and bool(dc_hold[cycle + 1])
            load = dc_load is not None and bool(dc_load[cycle + 1])
            mark = marks is not None and bool(marks[t])
            y_i = state.dc_loops[0].slot(x_i, state.shift, held_dc, mark, load)
            y_q = state.dc_loops[1].slot(x_q, state.shift, held_dc, mark, load)
        else:
            y_i, y_q = x_i, x_q
        i_out = max(-2048, min(2047, (a11 * y_i + a12 * y_q + 8192) >> 14))
        q_out = max(-2048, min(2047, (a21 * y_i + a22 * y_q + 8192) >> 14))

        # presets pulsed two or more cycles before this slot's beat (cycle + LATENCY)
        while preset_index < len(presets) and presets[preset_index][0] <= cycle + LATENCY - 2:
            pending_preset = presets[preset_index][1]
            preset_index += 1

        # AGC events of this output slot
        period_end = state.count == state.period - 1
        update_slot = state.count == UPDATE_SLOT
        total = state.gain + state.decision_step
        update_gain = 0 if total < 0 else (GAIN_MAX if total > GAIN_MAX else total)
        held = bool(hold[cycle + LATENCY - 1])
        preset_go = pending_preset is not None and agc_on
        manual_go = (not agc_on) and state.manual != state.gain
        update_go = agc_on and update_slot and state.decision_valid and not held and update_gain != state.gain
        if preset_go:
            new_gain = pending_preset
        elif manual_go:
            new_gain = state.manual
        else:
            new_gain = update_gain
        step = (preset_go and pending_preset != state.gain) or manual_go or (not preset_go and update_go)
        since = 0 if step else min(state.since + 1, SINCE_MAX)

        # loop offset: the loop's own steps add up, a preset or a manual change drops what is pending, and
        # the sum moves the offset where the settle blanking starts for a step up and where it ends otherwise
        if step:
            if preset_go or manual_go:
                state.offset_pending = 0
            else:
                state.offset_pending = (state.offset_pending + new_gain - state.gain) % OFFSET_MODULO
        rising = 0 < state.offset_pending < OFFSET_MODULO // 2
        if (since == state.latency and rising) or since == state.latency + state.settle:
            state.offset = (state.offset + state.offset_pending) % OFFSET_MODULO
            state.offset_pending = 0
        offsets[t - start] = state.offset

        blanked = state.latency <= since < state.latency + state.settle
        counted = state.count >= UPDATE_SLOT and since >= state.latency + state.settle
        state.count = 0 if (not agc_on or period_end) else state.count + 1
        state.since = since
        if preset_go or manual_go or update_go:
            state.gain = new_gain
        if preset_go or not agc_on:
            pending_preset = None
        if step:
            steps.append((t, state.gain))
            if frontend is not None:
                state.pending.append((cycle + LATENCY + frontend.latency, state.gain))
        gains[t - start] = state.gain

        power = i_out * i_out + q_out * q_out
        raw[t - start] = (i_out, q_out)
        if blanked:
            blank[t - start] = True
        else:
            out[t - start] = (i_out, q_out)
        if agc_on:
            if counted:
                state.power_sum += power
                state.power_count += 1
            if update_slot:
                state.decision_valid = False
            if period_end:
                state.decision_step = agc_step(state.power_sum, state.power_count, state.target)
                state.decision_valid = True
                state.power_sum = 0
                state.power_count = 0
        else:
            state.power_sum = 0
            state.power_count = 0
            state.decision_valid = False
    return out, blank, gains, applied, raw, offsets, steps, saved


# slots between the loop states kept by SceneCache, and cycles kept clear ahead of a change
CHECKPOINT_SLOTS = 4096
RESUME_MARGIN = 64


class SceneCache:
    """``condition_scene`` of one scene, run again and again as holds and presets are added.

    A run conditions the slots only up to the one the caller needs, and a
    chain restarts from the last loop state kept before the first cycle in
    which its hold or presets changed, because no slot reads the hold or
    takes a preset more than a few cycles after its own input cycle. The
    vector writer adds one burst at a time, so the work grows with the
    bursts and not with their square.
    """

    def __init__(self, adc, registers, frontend=None, cycles=None, times=None):
        self.adc = np.asarray(adc, dtype=np.int64)
        self.registers = registers
        self.frontend = frontend
        chains, count = self.adc.shape[0], self.adc.shape[1]
        self.cycles = np.arange(count, dtype=np.int64) if cycles is None else np.asarray(cycles, dtype=np.int64)
        self.cycle_list = self.cycles.tolist()
        self.marks = checkpoint_slots(times, count)
        self.out = np.zeros_like(self.adc)
        self.blank = np.zeros((chains, count), dtype=bool)
        self.gain = np.full((chains, count), GAIN_RESET, dtype=np.int64)
        self.applied = self.adc.copy()
        self.raw = np.zeros_like(self.adc)
        self.offset = np.zeros((chains, count), dtype=np.int64)
        self.steps = [[] for _ in range(chains)]
        self.hold = None
        self.dc_hold = None
        self.dc_load = None
        self.presets = [None] * chains
        self.states = [None] * chains
        self.valid = [0] * chains

    def run(self, hold, presets=(), upto=None, dc_hold=None, dc_load=None):
        """``condition_scene(adc, registers, hold, presets, frontend, cycles, dc_hold=dc_hold,
        dc_load=dc_load, times=times)`` for the slots before ``upto``.

        The arrays hold only those slots, and the steps only theirs. None
        stands for the whole scene. The arrays are views of the cache's own,
        so a later run can change them, and the caller must not write them.
        """
        chains, count = self.adc.shape[0], self.adc.shape[1]
        upto = count if upto is None else min(max(int(upto), 0), count)
        total = self.cycle_list[-1] + 1 if count else 0
        if hold is None:
            hold = np.zeros((chains, total + LATENCY), dtype=bool)
        hold = np.asarray(hold, dtype=bool)
        dc_hold = np.zeros(hold.shape[1], dtype=bool) if dc_hold is None else np.asarray(dc_hold, dtype=bool)
        dc_load = np.zeros(len(dc_hold), dtype=bool) if dc_load is None else np.asarray(dc_load, dtype=bool)
        dc_changed = None
        if self.dc_hold is not None:
            changes = []
            for before, now in ((self.dc_hold, dc_hold), (self.dc_load, dc_load)):
                differ = np.flatnonzero(before != now) if len(before) == len(now) else [0]
                if len(differ):
                    changes.append(int(differ[0]))
            dc_changed = min(changes) if changes else None
        self.dc_hold = dc_hold.copy()
        self.dc_load = dc_load.copy()
        enabled = (self.registers.ctrl >> 4) & 0xF
        for chain in range(chains):
            if not (enabled >> chain) & 1:
                continue
            chain_presets = sorted((cycle, word) for cycle, mask, word in presets if (mask >> chain) & 1)
            changed = self._first_change(chain, hold[chain], chain_presets)
            if dc_changed is not None and self.registers.cond[chain]["CTRL"] & 1:
                changed = dc_changed if changed is None else min(changed, dc_changed)
            if changed is not None:
                first = int(np.searchsorted(self.cycles, changed - RESUME_MARGIN))
                self.valid[chain] = min(self.valid[chain], first)
            if self.valid[chain] < upto:
                self._rerun(chain, self.valid[chain], upto, hold[chain], chain_presets)
            self.presets[chain] = chain_presets
        self.hold = hold.copy()
        steps = [step for chain_steps in self.steps for step in chain_steps if step[1] < upto]
        # views, because a copy per run would grow with the scene
        return dict(out=self.out[:, :upto], blank=self.blank[:, :upto], gain=self.gain[:, :upto], steps=steps,
                    applied=self.applied[:, :upto], raw=self.raw[:, :upto], offset=self.offset[:, :upto])

    def _first_change(self, chain, hold, presets):
        """The first cycle whose hold level or preset differs from the last run, None when none does."""
        if self.states[chain] is None:
            return None
        if self.hold.shape[1] != len(hold):
            return -RESUME_MARGIN
        changes = []
        differ = np.flatnonzero(self.hold[chain] != hold)
        if len(differ):
            changes.append(int(differ[0]))
        before = self.presets[chain]
        for index in range(max(len(before), len(presets))):
            if index >= len(before) or index >= len(presets) or before[index] != presets[index]:
                changes += [entry[0] for entry in (before[index:index + 1] + presets[index:index + 1])]
                break
        return min(changes) if changes else None

    def _rerun(self, chain, index, upto, hold, presets):
        """One chain from the last kept state at or before slot ``index`` up to slot ``upto`` or past it."""
        states = self.states[chain]
        if states is None:
            states = self.states[chain] = {0: self._reset_state(chain)}
        start = max(position for position in states if position <= index)
        for position in [position for position in states if position > start]:
            del states[position]
        self.steps[chain] = [step for step in self.steps[chain] if step[1] < start]
        state = copy.deepcopy(states[start])
        count = self.adc.shape[1]
        while start < upto:
            stop = min((start // CHECKPOINT_SLOTS + 1) * CHECKPOINT_SLOTS, count)
            state = self._segment(chain, state, start, stop, hold, presets)
            if stop < count:
                states[stop] = copy.deepcopy(state)
            start = stop
        self.valid[chain] = start

    def _reset_state(self, chain):
        state = ChainState(self.registers.cond[chain])
        if not state.ctrl & 4 and state.manual == GAIN_RESET:
            return [DcLoop(), DcLoop()]
        return state

    def _segment(self, chain, state, start, stop, hold, presets):
        """Slots start to stop - 1 of one chain from ``state``; returns the state before slot stop."""
        words = self.registers.cond[chain]
        if isinstance(state, list):
            # no gain word can move: the datapath alone, as condition_scene runs it
            y = self.adc[chain, start:stop]
            if words["CTRL"] & 1:
                y = dc_run(y, words["DC"] & 0xF, self.dc_hold[self.cycles[start:stop] + 1], state,
                           self.marks[start:stop], self.dc_load[self.cycles[start:stop] + 1])
            self.out[chain, start:stop] = iq_correction(y, words["CTRL"], words["IQ_A"], words["IQ_B"])
            self.raw[chain, start:stop] = self.out[chain, start:stop]
            return state
        # one slot past the segment, so that the loop keeps the state before slot stop
        end = min(stop + 1, self.adc.shape[1])
        keep = stop - start if stop < self.adc.shape[1] else None
        result = _chain_loop(self.adc[chain, start:end], state, hold, presets, self.frontend,
                             self.cycle_list[start:end], 0, keep, self.dc_hold, self.dc_load, self.marks[start:end])
        length = stop - start
        self.out[chain, start:stop] = result[0][:length]
        self.blank[chain, start:stop] = result[1][:length]
        self.gain[chain, start:stop] = result[2][:length]
        self.applied[chain, start:stop] = result[3][:length]
        self.raw[chain, start:stop] = result[4][:length]
        self.offset[chain, start:stop] = result[5][:length]
        self.steps[chain] += [(chain, start + t, word) for t, word in result[6] if t < length]
        return result[7]


def step_times(blank, first_time, chain_mask):
    """Absolute times of the gain steps that the burst buffer sees on the chains of a mask.

    A step is a blanked sample whose predecessor on the same chain was not
    blanked (the first sample counts as following a clear one).
    """
    times = []
    blank = np.asarray(blank, dtype=bool)
    for chain in range(blank.shape[0]):
        if not (chain_mask >> chain) & 1:
            continue
        flags = blank[chain]
        rising = flags & ~np.concatenate([[False], flags[:-1]])
        times.append(np.flatnonzero(rising) + first_time)
    return np.sort(np.concatenate(times)) if times else np.zeros(0, dtype=np.int64)
