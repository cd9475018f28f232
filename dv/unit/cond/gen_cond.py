#!/usr/bin/env python3
"""Conditioner vectors: per-cycle stimulus and the outputs that the conditioner document gives.

The expected values follow the document's rules cycle by cycle: input checks, DC removal, IQ
correction, saturation, the AGC period, decision, update, preset and settle blanking, the loop
offset and the power meter, with the DC freeze of a window, the DC hold and the DC checkpoints. The AGC log-domain step is the reference model's (mchmodel.fixed.cond.agc_step).
"""
import os
import random
import sys

from mchmodel.fixed import cond as reference

CYCLES = 24000
LONG_CYCLES = 100000
LONG_PERIOD = 36000
PRESET_IN_HOLD = (2700, 0b0011, 0x55)
LATENCY = 5
CHAIN_EN = 0b1011
CKPT_MASK = (1 << 9) - 1
# chain 3 disabled from cycle 10,000 to 11,000 in the old-estimate case, with no slot near either edge
DISABLED = (10000, 11000)
QUIET = 8
SINCE_MAX = (1 << 18) - 1
OFFSET_MASK = (1 << 10) - 1


def enabled(row):
    """Enabled chains of a stimulus row: the DC_EN column's high nibble disables chains."""
    return CHAIN_EN & ~(row[10] >> 4) & 0xF


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat12(value):
    return max(-2048, min(2047, value))


def config(case):
    """Conditioner words per chain: CTRL, DC, IQ_A, IQ_B, AGC_TARGET, AGC_TIMING, AGC_SETTLE, METER."""
    words = []
    for chain in range(4):
        ctrl = 0x4000 | 0x1 | (0x2 if chain in (1, 3) else 0) | (0x4 if chain in (0, 1) else 0) | 0x8
        iq_a = 0xFE20_3F00 if chain == 1 else (0x0110_4080 if chain == 3 else 0x0000_4000)
        iq_b = 0x4120_0150 if chain == 1 else (0x3F80_FF00 if chain == 3 else 0x4000_0000)
        period = {"agc": 64 + 16 * chain, "dcsnap": 64 + 16 * chain, "dcold": 64 + 16 * chain, "edges": 64,
                  "long": 1024, "vlong": LONG_PERIOD + 16 * chain}[case]
        if case == "dcold" and chain == 3:
            # chain 3 is disabled for a while, so its meter stays off
            ctrl &= ~0x8
        timing = ((5 + chain) << 16) | period
        target = 0x0304_0F00 if case == "vlong" else 0x0304_1000
        meter = 8 + chain
        if case == "edges":
            # gain driven into both clamps, IQ gain of two into both saturations, meter
            # lengths below and above their range and one meter off
            target = {0: 0x1004_FFFF, 1: 0x1004_0000}.get(chain, target)
            meter = {0: 3, 1: 20}.get(chain, meter)
            if chain == 3:
                ctrl &= ~0x8
                iq_a, iq_b = 0x0000_7FFF, 0x7FFF_0000
        words.append([ctrl, 4 + 2 * chain, iq_a, iq_b, target, timing, 10 + chain, meter])
    return words


def stimulus(rng, count, case):
    """Per input cycle: valid, data, time, hold, preset valid, preset gain, chain 3 manual gain."""
    cycles = []
    time = 0xFFFF_FF00
    amplitude = 300
    jumped = False
    gap = 0
    gapped = False
    for cycle in range(count):
        if case == "vlong":
            # quiet for most of the first period, loud in its last few thousand slots, so the
            # decision depends on the slots counted beyond 32,768
            amplitude = 200 if cycle < 38000 else 600
        elif cycle % 3000 == 0:
            amplitude = rng.randint(20, 1500)
        quiet = case == "dcold" and any(abs(cycle - edge) < QUIET for edge in DISABLED)
        force = False
        if case == "dcold" and 12000 <= cycle < 12600 and not gapped and time & CKPT_MASK == 0:
            # three idle cycles on both sides of a checkpoint slot
            gap += 1
            quiet = gap <= 3
            if not quiet:
                gapped, force, gap = True, True, -3
        elif gap < 0:
            gap += 1
            quiet = True
        if (force or rng.random() < 0.85) and not quiet:
            valid = 0b1001 if rng.random() < 0.02 else 0b1111
            data = 0
            for chain in range(4):
                i_part = sat12(rng.randint(-amplitude, amplitude) + 40 * chain - 50)
                q_part = sat12(rng.randint(-amplitude, amplitude) + 17 - 30 * chain)
                data |= ((i_part & 0xFFF) | ((q_part & 0xFFF) << 12)) << (24 * chain)
            if rng.random() < 0.001:
                time += 5
            sample_time = time
            time += 1
            if case == "dcold" and cycle > 9000 and not jumped and time & CKPT_MASK == 0:
                # a forward jump over a checkpoint time
                jumped = True
                time += 1
        else:
            valid, data, sample_time = 0, rng.getrandbits(96), rng.getrandbits(64)
        hold = 0b0001 if (cycle // 2500) % 3 == 1 else 0
        # chain 3 held for 600 of every 1,200 cycles
        hold |= 0b1000 if (cycle // 600) % 2 == 1 else 0
        preset = 0b0011 if rng.random() < 0.0005 else 0
        preset_gain = rng.getrandbits(8) if preset else 0
        # a preset while chain 0 is held must still be applied
        if cycle == PRESET_IN_HOLD[0]:
            preset, preset_gain = PRESET_IN_HOLD[1:]
        manual = 0x40 if cycle < count // 2 else 0x33
        # the DC hold of bound bursts, independent of the AGC holds
        dc_hold = int((cycle // 700) % 3 == 1)
        cycles.append([valid, data, sample_time, hold, preset, preset_gain, manual, 0, 0, 0, 0xF, dc_hold])
    if case == "dcsnap":
        dc_directed(cycles)
    elif case == "dcold":
        dc_old_directed(rng, cycles)
    else:
        dc_random(rng, cycles)
    return cycles


def time_at(cycles, cycle):
    """Sample time of the next slot presented at or after the cycle."""
    for row in cycles[cycle:]:
        if row[0] & enabled(row):
            return row[2]
    return cycles[-1][2]


def dc_random(rng, cycles):
    """Snapshot times ahead of the input and window closes at random, as the controller sends them."""
    for cycle in range(200, len(cycles) - 400, 1000):
        at = cycle + rng.randint(0, 500)
        cycles[at][7] = 1
        cycles[at][8] = (time_at(cycles, at) + rng.randint(0, 300)) % (1 << 64)
        cycles[at + rng.randint(320, 380)][9] = 1


def hit_cycle(cycles, cycle, target):
    """DC stage cycle of the first slot presented at or after the cycle with a time of at least target."""
    for k in range(cycle, len(cycles)):
        valid, _data, sample_time = cycles[k][:3]
        if valid & enabled(cycles[k]) and sample_time >= target:
            return k + 1
    return len(cycles)


def dc_directed(cycles):
    """The rules of the DC freeze one by one (columns 7 to 11: snapshot valid, time, close, DC_EN, DC hold)."""
    def snap(cycle, ahead):
        cycles[cycle][7] = 1
        cycles[cycle][8] = (time_at(cycles, cycle) + ahead) % (1 << 64)
        return cycles[cycle][8]

    def close(cycle):
        cycles[cycle][9] = 1

    def bound(first, last):
        for cycle in range(first, last):
            cycles[cycle][11] = 1

    for row in cycles:
        row[11] = 0
    # a time replaced before its slot, then a close without a detection
    snap(1000, 200)
    snap(1100, 150)
    close(1500)
    # a time already passed: the next slot presented is the snapshot slot
    snap(2000, -50)
    close(2100)
    # a time equal to the slot presented with the pulse, then a hand-over to the DC hold
    snap(2300, 0)
    close(2350)
    bound(2350, 2600)
    # a snapshot slot inside the DC hold, and a hand-over with the hold still high
    bound(2700, 3000)
    snap(2750, 60)
    close(2950)
    bound(2950, 3200)
    # a close before the snapshot slot drops the pending time
    snap(3400, 400)
    close(3500)
    # a close in the DC stage cycle of the snapshot slot wins over the freeze
    target = snap(4000, 30)
    close(hit_cycle(cycles, 4001, target))
    # a new pulse in the DC stage cycle of a snapshot slot
    target = snap(4500, 20)
    at = hit_cycle(cycles, 4501, target)
    snap(at, 100)
    close(at + 300)
    # DC_EN low across a snapshot slot on chains 0 and 1, and during a freeze on chain 3
    snap(6000, 100)
    for cycle in range(6050, 6200):
        cycles[cycle][10] = 0b1100
    close(6400)
    snap(7000, 50)
    for cycle in range(7200, 7210):
        cycles[cycle][10] = 0b0111
    close(7400)
    bound(7400, 7600)
    # a snapshot right after DC_EN is set again
    for cycle in range(8000, 8100):
        cycles[cycle][10] = 0b0000
    snap(8090, 15)
    close(8300)
    # a long freeze handed over to a long DC hold
    snap(9000, 500)
    close(12000)
    bound(12000, 12500)
    # windows every few cycles through tvalid gaps
    for cycle in range(13000, 13400, 7):
        snap(cycle, 2)
        close(cycle + 5)
    # DC hold alone, and an AGC hold without any DC hold
    bound(15000, 15700)


def dc_old_directed(rng, cycles):
    """The checkpoints and the old-estimate load (column 7 bit 1 is the snapshot's old bit)."""
    def snap(cycle, ahead, old):
        cycles[cycle][7] = 1 | old << 1
        cycles[cycle][8] = (time_at(cycles, cycle) + ahead) % (1 << 64)
        return cycles[cycle][8]

    def boundary(cycle, after):
        # the checkpoint time at least `after` sample times past the slot presented at the cycle
        return ((time_at(cycles, cycle) + after + CKPT_MASK) & ~CKPT_MASK) - time_at(cycles, cycle)

    def close(cycle):
        cycles[cycle][9] = 1

    def bound(first, last):
        for cycle in range(first, last):
            cycles[cycle][11] = 1

    for row in cycles:
        row[11] = 0
    # right after reset, before any checkpoint: the load takes the cleared C0
    snap(60, 40, 1)
    close(300)
    # a load on a checkpoint boundary and one off it
    target = snap(1000, boundary(1000, 20), 1)
    close(hit_cycle(cycles, 1001, target) + 100)
    target = snap(2000, boundary(2000, 20) + 77, 1)
    close(hit_cycle(cycles, 2001, target) + 100)
    # the same without the old bit, for comparison
    snap(3000, 100, 0)
    close(3300)
    # a snapshot slot inside the DC hold with the old bit: the slot is held, so acc keeps its value
    bound(3600, 4000)
    snap(3700, 60, 1)
    close(3900)
    bound(3900, 4200)
    # a second old-bit pulse while the first window's freeze holds: its snapshot slot is held by the freeze
    snap(4220, 30, 1)
    snap(4300, 40, 1)
    close(4380)
    # a snapshot slot inside the DC hold without the old bit
    bound(4400, 4800)
    snap(4500, 60, 0)
    close(4700)
    # a new pulse replacing a pending old bit, and one setting it
    snap(5000, 150, 1)
    snap(5040, 150, 0)
    close(5400)
    snap(5600, 150, 0)
    snap(5640, 120, 1)
    close(6000)
    # DC_EN low on chains 0 and 1 clears their checkpoints: a load soon after reads zeros there
    for cycle in range(6500, 6700):
        cycles[cycle][10] = 0b1100
    snap(6800, 100, 1)
    close(7100)
    # DC_EN low on chain 3 during a freeze and at the load
    snap(7500, 80, 1)
    for cycle in range(7520, 7560):
        cycles[cycle][10] = 0b0111
    close(7800)
    # a close in the DC stage cycle of an old-bit snapshot slot wins over the freeze, not over the load
    target = snap(8200, 30, 1)
    close(hit_cycle(cycles, 8201, target))
    # chain 3 disabled, then a load soon after it is enabled again
    for cycle in range(*DISABLED):
        cycles[cycle][10] = 0xF | 0b1000 << 4
    snap(DISABLED[1] + 100, 120, 1)
    close(DISABLED[1] + 600)
    # a load across the jump that skipped a checkpoint time (after cycle 9,000), and after the
    # checkpoint slot with idle cycles around it (after cycle 12,000)
    snap(11800, 60, 1)
    close(12000)
    target = snap(12700, boundary(12700, 0) + 30, 1)
    close(hit_cycle(cycles, 12701, target) + 60)
    # windows every few cycles through tvalid gaps, with the old bit on every other one
    for index, cycle in enumerate(range(13500, 14000, 9)):
        snap(cycle, 2, index & 1)
        close(cycle + 6)
    # then at random, as the controller sends them
    for cycle in range(15000, len(cycles) - 400, 700):
        at = cycle + rng.randint(0, 300)
        snap(at, rng.randint(0, 300), rng.randint(0, 1))
        close(at + rng.randint(320, 380))
        if rng.random() < 0.5:
            bound(at + 380, at + 700)


class Chain:
    def __init__(self, words):
        self.ctrl, self.dc, self.iq_a, self.iq_b, self.target, self.timing, self.settle, self.meter = words
        self.acc = [0, 0]
        self.checkpoints = [[0, 0], [0, 0]]
        self.gain = 0x40
        self.pcount = 0
        self.since = SINCE_MAX
        self.dec_valid = False
        self.dec_step = 0
        self.offset = 0
        self.offset_pending = 0
        self.power_sum = 0
        self.count = 0
        self.wcount = 0
        self.sums = [0, 0, 0, 0]
        self.snaps = []


def dc_stage(words, cycles, chains):
    """DC removal cycle by cycle. Returns y (I, Q) per chain for the slot presented in each cycle."""
    ys = {}
    events = dict.fromkeys(("load_at_reset", "load_on_checkpoint", "load_off_checkpoint", "old_held_by_dc_hold",
                            "old_held_by_freeze", "load_zero_after_clear", "load_zero_after_disable", "load_nonzero",
                            "old_bit_replaced", "checkpoint_between_idle", "checkpoint_jumped"), 0)
    cleared = [None] * 4
    disabled = [None] * 4
    last_slot_time = None
    pending = False
    pending_old = False
    pending_time = 0
    freeze = False
    for cycle in range(1, len(cycles) + 1):
        k = cycle - 1
        valid, data, sample_time = cycles[k][:3]
        chain_en = enabled(cycles[k])
        slot = (valid & chain_en) != 0
        now = cycles[cycle] if cycle < len(cycles) else [0] * 12
        # the DC_EN column is registered with the rest of the configuration
        dc_en_word = cycles[cycle - 1][10]
        hit = slot and pending and sample_time >= pending_time
        checkpoint = slot and sample_time & CKPT_MASK == 0
        held = freeze or now[11]
        # a held snapshot slot keeps acc and takes no older estimate
        load = hit and pending_old and not held
        if hit and pending_old and held:
            events["old_held_by_freeze" if freeze else "old_held_by_dc_hold"] += 1
        if load:
            events["load_on_checkpoint" if checkpoint else "load_off_checkpoint"] += 1
            events["load_at_reset"] += k < 300
        if checkpoint and not cycles[k - 1][0] and cycle < len(cycles) and not cycles[cycle][0]:
            events["checkpoint_between_idle"] += 1
        if slot and last_slot_time is not None and sample_time >> 9 != last_slot_time >> 9 \
                and sample_time & CKPT_MASK:
            events["checkpoint_jumped"] += 1
        if slot:
            last_slot_time = sample_time
        close = now[9]
        row = []
        for c, s in enumerate(chains):
            on = (chain_en >> c) & 1
            dc_en = (s.ctrl & 1) and (dc_en_word >> c) & 1
            shift = s.dc & 0xF
            x = (data >> (24 * c)) & 0xFFFFFF if ((valid >> c) & 1 and on) else 0
            parts = [wrap(x & 0xFFF, 12), wrap(x >> 12, 12)]
            y = []
            for part in range(2):
                dc = (s.acc[part] >> shift) if dc_en else 0
                y.append(parts[part] - dc)
                newer, older = s.checkpoints
                if not dc_en or not on:
                    s.acc[part] = newer[part] = older[part] = 0
                    if s.ctrl & 1 and on:
                        cleared[c] = k
                    if not on and (CHAIN_EN >> c) & 1:
                        disabled[c] = k
                elif slot:
                    if checkpoint:
                        older[part] = newer[part]
                        newer[part] = s.acc[part]
                    if load:
                        s.acc[part] = older[part]
                        recent = [mark is not None and k - mark < 700 for mark in (cleared[c], disabled[c])]
                        events["load_zero_after_clear"] += recent[0] and older == [0, 0]
                        events["load_zero_after_disable"] += recent[1] and older == [0, 0]
                        events["load_nonzero"] += older != [0, 0]
                    elif not held:
                        s.acc[part] = wrap(s.acc[part] + parts[part] - dc, 28)
            row.append(y)
        if slot:
            ys[k] = row
        if now[7] & 1:
            events["old_bit_replaced"] += pending and pending_old != bool(now[7] & 2)
            pending = True
            pending_old = bool(now[7] & 2)
            pending_time = now[8]
        elif hit or close:
            pending = False
        if close:
            freeze = False
        elif hit:
            freeze = True
    return ys, events


def expected(words, cycles):
    chains = [Chain(w) for w in words]
    ys, events = dc_stage(words, cycles, chains)
    out = [dict(valid=0, time=0, data=0, blank=0, raw=0, offset=0, terr=0, timeerr=0, gain=0x40404040)
           for _ in range(len(cycles) + 8)]
    seen = False
    expect = 0
    slots = {}
    for cycle, (valid, data, sample_time, *_rest) in enumerate(cycles):
        chain_en = enabled(cycles[cycle])
        slot = (valid & chain_en) != 0
        if slot:
            out[cycle + 1]["terr"] = chain_en & ~valid & 0xF
            out[cycle + 2]["timeerr"] = int(seen and sample_time != expect)
            seen = True
            expect = (sample_time + 1) % (1 << 64)
            slots[cycle + LATENCY - 1] = cycle
    pending = [False] * 4
    pending_gain = [0] * 4
    for cycle in range(len(cycles) + 6):
        applied = [False] * 4
        if cycle in slots:
            k = slots[cycle]
            valid, data, sample_time = cycles[k][:3]
            record = out[cycle + 1]
            record.update(valid=1, time=sample_time, data=0, blank=0, raw=0, offset=0)
            for c, s in enumerate(chains):
                on = (enabled(cycles[k]) >> c) & 1
                x = (data >> (24 * c)) & 0xFFFFFF if ((valid >> c) & 1 and on) else 0
                parts = [wrap(x & 0xFFF, 12), wrap(x >> 12, 12)]
                iq_en = (s.ctrl >> 1) & 1
                agc_en = (s.ctrl >> 2) & 1
                meter_en = (s.ctrl >> 3) & 1
                y = ys[k][c]
                if iq_en:
                    a11, a12 = wrap(s.iq_a, 16), wrap(s.iq_a >> 16, 16)
                    a21, a22 = wrap(s.iq_b, 16), wrap(s.iq_b >> 16, 16)
                else:
                    a11, a12, a21, a22 = 16384, 0, 0, 16384
                i_out = sat12((a11 * y[0] + a12 * y[1] + 8192) >> 14)
                q_out = sat12((a21 * y[0] + a22 * y[1] + 8192) >> 14)

                # AGC event of this output slot
                # the configuration words are registered, so a change acts one cycle later
                manual = cycles[min(cycle - 1, len(cycles) - 1)][6] if c == 3 else (s.ctrl >> 8) & 0xFF
                period = max(s.timing & 0xFFFF, 32)
                latency = s.timing >> 16
                settle = s.settle & 0xFFFF
                period_end = s.pcount == period - 1
                update_slot = s.pcount == 16
                gain_sum = s.gain + s.dec_step
                update_gain = 0 if gain_sum < 0 else (255 if gain_sum > 255 else gain_sum)
                hold_now = (cycles[cycle][3] >> c) & 1 if cycle < len(cycles) else 0
                preset_go = pending[c] and agc_en
                manual_go = (not agc_en) and manual != s.gain
                update_go = agc_en and update_slot and s.dec_valid and not hold_now and update_gain != s.gain
                new_gain = pending_gain[c] if preset_go else (manual if manual_go else update_gain)
                step = (preset_go and pending_gain[c] != s.gain) or manual_go or (not preset_go and update_go)
                since = 0 if step else min(s.since + 1, SINCE_MAX)
                blank = latency <= since < latency + settle
                counted = s.pcount >= 16 and since >= latency + settle
                s.pcount = 0 if (not agc_en or period_end) else s.pcount + 1
                s.since = since

                # loop offset: updates count once they reach the samples, presets and manual words do not
                if step and (preset_go or manual_go):
                    s.offset_pending = 0
                elif step:
                    s.offset_pending = (s.offset_pending + new_gain - s.gain) & OFFSET_MASK
                step_up = 0 < s.offset_pending < (OFFSET_MASK + 1) // 2
                if (since == latency and step_up) or since == latency + settle:
                    s.offset = (s.offset + s.offset_pending) & OFFSET_MASK
                    s.offset_pending = 0
                if not on:
                    s.offset = 0
                    s.offset_pending = 0
                record["offset"] |= s.offset << (10 * c)

                if preset_go or manual_go or update_go:
                    s.gain = new_gain
                applied[c] = preset_go
                o_i, o_q = (0, 0) if (not on or blank) else (i_out, q_out)
                record["data"] |= ((o_i & 0xFFF) | ((o_q & 0xFFF) << 12)) << (24 * c)
                r_i, r_q = (i_out, q_out) if on else (0, 0)
                record["raw"] |= ((r_i & 0xFFF) | ((r_q & 0xFFF) << 12)) << (24 * c)
                if on and blank:
                    record["blank"] |= 1 << c
                power = o_i * o_i + o_q * o_q
                if agc_en:
                    if counted:
                        s.power_sum += power
                        s.count += 1
                    if update_slot:
                        s.dec_valid = False
                    if period_end:
                        s.dec_step = reference.agc_step(s.power_sum, s.count, s.target)
                        s.dec_valid = True
                        s.power_sum = 0
                        s.count = 0
                else:
                    s.power_sum = 0
                    s.count = 0
                    s.dec_valid = False
                if meter_en:
                    length = max(8, min(16, s.meter & 31))
                    for index, value in enumerate((power, o_i * o_i, o_q * o_q, o_i * o_q)):
                        s.sums[index] += value
                    if s.wcount >= (1 << length) - 1:
                        s.snaps.append([(value >> (length - 8)) & 0xFFFFFFFF for value in s.sums])
                        s.sums = [0, 0, 0, 0]
                        s.wcount = 0
                    else:
                        s.wcount += 1
        out[cycle + 1]["gain"] = sum(s.gain << (8 * c) for c, s in enumerate(chains))
        for c, s in enumerate(chains):
            agc_en = (s.ctrl >> 2) & 1
            if cycle < len(cycles) and (cycles[cycle][4] >> c) & 1 and agc_en:
                pending[c] = True
                pending_gain[c] = cycles[cycle][5]
            elif applied[c] or not agc_en:
                pending[c] = False
    return out[:len(cycles)], chains, events


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    case = sys.argv[3] if len(sys.argv) > 3 else "agc"
    rng = random.Random(seed)
    os.makedirs(out_dir, exist_ok=True)
    words = config(case)
    cycles = stimulus(rng, LONG_CYCLES if case == "vlong" else CYCLES, case)
    outputs, chains, events = expected(words, cycles)
    if case == "dcold":
        missing = [name for name, count in events.items() if not count]
        print("old-estimate events: " + ", ".join(f"{name} {count}" for name, count in events.items()))
        if missing:
            sys.exit("gen_cond: the old-estimate case no longer reaches " + ", ".join(missing))
    with open(os.path.join(out_dir, "cfg.txt"), "w") as cfg:
        for chain_words in words:
            cfg.write(" ".join(f"{w:08x}" for w in chain_words) + "\n")
    with open(os.path.join(out_dir, "cycles.txt"), "w") as lines:
        for (valid, data, sample_time, hold, preset, preset_gain, manual, snap_valid, snap_time, close,
             dc_en, dc_hold), o in zip(cycles, outputs):
            lines.write(f"{valid:x} {data:024x} {sample_time:016x} {hold:x} {preset:x} {preset_gain:02x} "
                        f"{manual:02x} {snap_valid:x} {snap_time:016x} {close:x} {dc_en:x} {dc_hold:x} "
                        f"{o['valid']} {o['time']:016x} {o['data']:024x} {o['blank']:x} "
                        f"{o['gain']:08x} {o['terr']:x} {o['timeerr']} {o['raw']:024x} {o['offset']:010x}\n")
    with open(os.path.join(out_dir, "meter.txt"), "w") as meter:
        for chain, s in enumerate(chains):
            for snap in s.snaps:
                meter.write(f"{chain} " + " ".join(f"{v:08x}" for v in snap) + "\n")


if __name__ == "__main__":
    main()
