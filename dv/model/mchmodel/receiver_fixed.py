"""The bit-true receiver: the fixed units chained one burst at a time.

Every correction (the fine-timing shift of the FULL window, a frequency
step, a slip or a stuff of a DATA window) acts on the window D later of the
same burst, as the burst buffer document fixes it, so long bursts are exact.
"""
from dataclasses import dataclass, field

import numpy as np

from . import defs
from .fixed import cdet, chest, cond, ctrl, dcor, derot, eqdm, fft, frac, ioff, track
from .fixed.arith import pack_word, wrap



@dataclass
class FixedResult:
    tag: int
    status: int
    flags: int = 0
    peak: int = 0
    timing: int = 0
    frac: int = 0
    g: int = 0
    fine: int = 0
    nsym: int = 0
    slips: int = 0
    stuffs: int = 0
    noise: list = field(default_factory=lambda: [0] * defs.MCH_CHAINS)
    symbols: list = field(default_factory=list)     # per data symbol: dict of data bins, y, h, llrs
    requests: list = field(default_factory=list)    # (source, kind, value) of corrections made
    applied: list = field(default_factory=list)     # (data symbol, shift, step, start, 0 FULL or 1 DATA record)
    exact: bool = True
    decision: dict = None
    channel: np.ndarray = None                      # channel pass estimate Hs (chains, N, 2)
    ends: int = 0                                   # sample after the last data sample


def conditioned(adc_i, adc_q, registers, dc_hold=None, dc_load=None, first_time=0):
    """Conditioner output of every chain: int (chains, T, 2); disabled chains are zero.

    dc_hold: bool (T + 1,) level of the DC hold of every chain in each input cycle, or None; dc_load: bool
    (T + 1,) true in the DC-stage cycle of a snapshot slot that loads the older checkpoint, or None.
    first_time is the sample time of the first slot, which places the checkpoints.
    """
    samples = np.stack([adc_i, adc_q], axis=-1).astype(np.int64)
    enabled = (registers.ctrl >> defs.MCH_CTRL_CHAIN_EN_LSB) & 0xF
    out = np.zeros_like(samples)
    count = samples.shape[1]
    # the DC stage samples the hold one cycle after the sample's input cycle
    level = None if dc_hold is None else np.asarray(dc_hold, dtype=bool)[1:count + 1]
    load = None if dc_load is None else np.asarray(dc_load, dtype=bool)[1:count + 1]
    times = first_time + np.arange(count, dtype=np.int64)
    for chain in range(samples.shape[0]):
        if (enabled >> chain) & 1:
            out[chain] = cond.condition(samples[chain], registers, chain, level, times, load)
    return out


def v_words_as_written(tables, nlog2):
    """The V words a burst of size N reads: those written for the set's own size."""
    written = getattr(tables, "v_nlog2", nlog2)
    if written < nlog2:
        raise ValueError("V words written for N=%d cannot serve N=%d" % (1 << written, 1 << nlog2))
    return [tables.v_word(index, written) for index in range((1 << nlog2) // 4)]


def receive(samples, first_time, descriptor, registers, tables, arm_time, build="rx", blank=None,
            metric_time=None, detector=None):
    """Receive one legal descriptor's window from conditioned samples (chains, T, 2).

    blank: bool (chains, T) settle-blanking flags of the samples, or None.
    detector: (raw (chains, T, 2), offsets (chains, T)[, relatched]), the conditioner's unblanked output
    and loop offsets that the coarse detector reads, with the offset of each chain at the relatch sample
    where the caller knows it better than the samples do, or None when the AGC is off, where the detector
    reads the samples themselves.
    arm_time is the controller's arm time T, which places the opening.
    metric_time is the first sample of the detector's configuration (every
    earlier sample counts as zero), arm_time when None.
    """
    shadow = registers.shadow
    n = descriptor.n
    nlog2 = descriptor.nlog2
    cp = descriptor.cp
    pairs = min(max(descriptor.pairs, 1), 5)
    span = ctrl.span_of(descriptor, shadow["SPAN"])
    late, open_time, nothing_left = ctrl.opening(arm_time, descriptor)
    result = FixedResult(descriptor.tag, defs.MCH_STATUS_OK)
    if nothing_left:
        result.status = defs.MCH_STATUS_LATE
        return result

    # acquisition
    if metric_time is None:
        metric_time = arm_time
    begin = metric_time - first_time
    if detector is None:
        metric, lags, _sums = cdet.correlations(samples[:, begin:], nlog2, descriptor.chains,
                                                None if blank is None else blank[:, begin:], shadow["DET_FLOOR"])
    else:
        raw, offsets = detector[:2]
        relatch = cdet.relatch_index(metric_time, open_time, nlog2, cp)
        reference = cdet.references(offsets[:, begin:], relatch, detector[2] if len(detector) > 2 else None)
        metric, lags, _sums = cdet.correlations(raw[:, begin:], nlog2, descriptor.chains, None,
                                                shadow["DET_FLOOR"], offsets[:, begin:], reference)
    searched = ctrl.searched(descriptor, open_time)
    decision = dcor.decide(metric, lags, metric_time, open_time, nlog2, cp, searched, pairs, descriptor.space, span,
                           shadow["EDGE_X"], shadow["EDGE_Y"], shadow["BACKOFF"], shadow["THRESH"], late,
                           lead=ctrl.lead(arm_time, descriptor))
    result.decision = decision
    result.peak = decision["peak"]
    if not decision["found"]:
        result.status = defs.MCH_STATUS_TIMEOUT
        return result
    result.flags = decision["flags"]
    result.timing = decision["timing"]
    result.frac = frac.estimate(decision["lags"], decision["timing"], nlog2, cp, pairs, descriptor.space,
                                descriptor.start, descriptor.dopp, descriptor.ramp, shadow["FRAC_WEIGHTS"])

    # windows through the derotator and the FFT
    rotator = derot.Derotator(descriptor.dopp, descriptor.ramp, result.frac, nlog2)
    symbol = n + cp

    def spectrum(start):
        column = start - first_time
        window = samples[:, column:column + n]
        if window.shape[1] < n:
            raise ValueError("tag %d: window at %d runs past the samples" % (descriptor.tag, start))
        rotated, _epoch = rotator.window(window, start - descriptor.start)
        return fft.fft_natural(rotated, nlog2)

    steps = cond.step_times(blank, first_time, descriptor.chains) if blank is not None else np.zeros(0, np.int64)

    def stepped(start):
        return bool(np.any((steps >= start) & (steps < start + n)))

    short = spectrum(result.timing)
    full = spectrum(result.timing + symbol)
    short_dropped = stepped(result.timing)
    if short_dropped:
        result.flags |= (1 << defs.MCH_FLAG_AGC_STEP) | (1 << defs.MCH_FLAG_AGC_SHORT_DROP)
    if stepped(result.timing + symbol):
        result.flags |= (1 << defs.MCH_FLAG_AGC_STEP) | (1 << defs.MCH_FLAG_AGC_FULL_INVALID)
    words = v_words_as_written(tables, nlog2)
    b_values = ioff.b_metric(short, full, words, nlog2, descriptor.chains)
    result.g = ioff.decide(b_values)
    result.flags |= ioff.flags(result.g, result.frac)

    estimate = chest.channel_pass(short, full, tables, nlog2, cp, descriptor.used, descriptor.chains, result.g,
                                  shadow, short_dropped)
    result.fine = estimate["fine"]
    result.channel = estimate["hs"]
    if estimate["fine_shift"]:
        result.flags |= 1 << defs.MCH_FLAG_FINE_SHIFT
        result.requests.append(("full", "fine", estimate["shift"]))
    result.noise = [int(value) for value in estimate["nv"]] + [0] * (defs.MCH_CHAINS - len(estimate["nv"]))

    # data symbols, each window taking the correction record of the window D before it
    delay = track.correction_delay(nlog2)
    records = {delay + 1: (estimate["shift"], 0, 0)}
    start = result.timing + symbol
    total_shift = 0
    channel = estimate["hs"]
    snapshots = [channel, channel]
    drift_history = []
    state = track.LoopState()
    bins = np.arange(n)
    for index in range(descriptor.ndata):
        window_index = 2 + index
        shift, step, source = records.pop(window_index, (0, 0, 0))
        shift = max(shift, -cp)
        start += symbol + shift
        total_shift = (total_shift + shift) & 0xFFF
        if step:
            rotator.correct(step)
        column = start - first_time
        window = samples[:, column:column + n]
        if window.shape[1] < n:
            raise ValueError("tag %d: window at %d runs past the samples" % (descriptor.tag, start))
        rotated, epoch = rotator.window(window, start - descriptor.start)
        received = fft.fft_natural(rotated, nlog2)[:, (bins + 4 * result.g) % n]
        if stepped(start):
            result.flags |= 1 << defs.MCH_FLAG_AGC_STEP

        classes = track.lattice(nlog2, descriptor.used, descriptor.pspace, tables.pattern, descriptor.pper, index)
        drift_used = drift_history[index - 2] if index >= 2 else 0
        relative = int(wrap(total_shift, 12))
        slope = track.predicted_slope(drift_used, relative, nlog2)
        offset = track.lattice_offset(tables.pattern, descriptor.pper, descriptor.pspace, index)
        th, total_slope, r_m = track.pilot_estimate(received, snapshots[index], classes, tables.pilot_pn, nlog2,
                                                    descriptor.used, descriptor.chains, slope, descriptor.pspace,
                                                    offset)
        corrected = track.correct(received, th, total_slope, nlog2)
        frequency, request = track.loop_update(state, th, r_m, drift_used, epoch, total_shift, nlog2, cp, result.g,
                                               shadow["TRK_LOOP"], shadow["TRK_HYST"], symbol=index)
        drift_history.append(state.predicted)
        if frequency is not None:
            result.requests.append((index, "frequency", frequency))
        if request is not None:
            result.requests.append((index, "slip", request))
        records[window_index + delay] = (request or 0, frequency or 0, 1)
        if shift or step:
            result.applied.append((index, shift, step, start, source))

        snapshots.append(channel)
        updated = chest.output_pass(channel, corrected, classes, tables.pilot_pn, nlog2, shadow["CE_UPDATE"],
                                    shadow["PILOT_BOOST"], descriptor.pspace)
        data = np.flatnonzero(classes == 1)
        entry = dict(bins=data, y=corrected[:, data], h=updated[:, data], start=start)
        if build == "rx":
            entry["llrs"] = eqdm.llrs(corrected[:, data], updated[:, data], estimate["nv"], descriptor.chains,
                                      descriptor.mod, shadow["LLR_SCALE"])
        result.symbols.append(entry)
        channel = updated
    result.nsym = descriptor.ndata
    result.slips = state.slips
    result.stuffs = state.stuffs
    result.ends = start + n
    return result


def output_beats(result, descriptor, build):
    """(user, last, data word) beats of one burst on the LLR or symbol stream."""
    if result.status != defs.MCH_STATUS_OK or not result.symbols:
        return []
    if build == "rx":
        return eqdm.frame([entry["llrs"] for entry in result.symbols])
    beats = []
    header = 0
    for chain in range(defs.MCH_CHAINS):
        if (descriptor.chains >> chain) & 1:
            header |= (result.noise[chain] & 0xFFFF) << (16 * chain)
    beats.append(((1 << defs.MCH_OUT_USER_HEADER) | (1 << defs.MCH_OUT_USER_BURST_FIRST), 0, header))
    for entry in result.symbols:
        for position in range(len(entry["bins"])):
            word = 0
            for chain in range(defs.MCH_CHAINS):
                if not (descriptor.chains >> chain) & 1:
                    continue
                y = int(pack_word(entry["y"][chain, position], defs.MCH_FFT_W))
                h = int(pack_word(entry["h"][chain, position], defs.MCH_FFT_W))
                word |= (y | (h << defs.MCH_CPLX_W)) << (2 * defs.MCH_CPLX_W * chain)
            user = (1 << defs.MCH_OUT_USER_SYM_FIRST) if position == 0 else 0
            beats.append((user, 0, word))
    user, _last, word = beats[-1]
    beats[-1] = (user, 1, word)
    return beats
