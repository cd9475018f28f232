"""Channel estimate and noise variance against the truth: the twin's EVM beside a known-channel equalizer.

Usage: python3 -m mchmodel.estimation evm [--chains 1] [--bursts 30] [--ppm 0] [--seed 1]
       python3 -m mchmodel.estimation noise [--bursts 200] [--snr=-3,0,10,20,30] [--seed 1] [--dc-off]

The known-channel equalizer takes the twin's own timing, fractional and
integer offsets, and divides the noiseless received symbol by the
transmitted one to get H. Its points come from the same noisy windows and
the same MMSE rule with the true noise variance. Note that at a sample-clock
offset this H also removes the clock's inter-carrier interference, which no
receiver can know, so the bound is checked at 0 ppm.

The noise run keeps DC removal on, its reset value, with a DC offset at the
input and the hold that the burst's crossing raises, unless --dc-off.
"""
import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import burst, channel, metrics, receiver_fixed, tables
from .desc import Descriptor
from .fixed import cond, ctrl, track
from .floating import chain as float_chain
from .registers import Registers

# equal smoother taps (146, 146, 146), under which the specification states the EVM bound
EQUAL_TAPS = {"CE_FIR0": 0x00920092, "CE_FIR1": 0x00000092}
LEVEL = 256.0
# noise runs with DC removal: the first chain's offset of the vector scenarios, and a lead that lets the
# loop converge before the window's snapshot slot
NOISE_DC_OFFSET = complex(23.0, -17.0)
NOISE_LEAD = 10000
# the earliest snapshot time after the arm time, and the samples a bound burst's DC hold runs on after its end
DC_SNAP_AFTER_ARM = 32
DC_TAIL = 1024


def scene(seed, chains, snr_db, ppm, nlog2=10, ndata=6, mod=3, taps="3tap", lead=2000, dc_offset=0j):
    """One burst of the EVM target's kind, as noisy and as noiseless samples (4, T) complex.

    lead: noise samples ahead of the burst's first preamble pair; dc_offset:
    the demodulator's DC offset on every chain, in LSB.
    """
    rng = np.random.default_rng(seed)
    n = 1 << nlog2
    cp = n // 8
    table = tables.random_tables(seed, 8)
    table.v_nlog2 = nlog2
    numerology = burst.Numerology(nlog2=nlog2, cp=cp, used=n * 25 // 32 // 2 * 2, ndata=ndata, mod=mod)
    signal = burst.generate(numerology, table, rng)
    length = (numerology.total_symbols() + 6) * (n + cp) + 2000 + lead
    arrival = lead + 2 * (n + cp)
    position = arrival + signal.window_position()
    mask = (1 << chains) - 1
    descriptor = Descriptor(nlog2=nlog2, cp=cp, used=numerology.used, ndata=ndata, mod=mod, win=256,
                            start=position - int(rng.integers(16, 240)), chains=mask)
    path = channel.Path(offset_spacings=float(rng.uniform(-34.0, 34.0)), level=LEVEL, clock_ppm=ppm)
    if taps == "3tap":
        path.taps = channel.three_tap(rng)
        path.chain_taps = {chain: channel.three_tap(rng) for chain in range(1, 4)}
    noise_rms = LEVEL / 10 ** (snr_db / 20)
    samples = []
    for rms in (noise_rms, 0.0):
        placed = channel.Scene(length, 0, 4, rms, seed)
        for chain in range(4):
            placed.set_impairments(chain, dc_offset)
        placed.add_burst(signal, arrival, path, descriptor.start, mask)
        real, imag = placed.digitize()
        samples.append(real + 1j * imag)
    return dict(noisy=samples[0], clean=samples[1], descriptor=descriptor, table=table, signal=signal,
                noise_rms=noise_rms, arrival=arrival)


def bin_noise(noise_rms, nlog2):
    """Noise variance of Y at one bin, with the ADC's rounding, for the FFT's 8 / 2^ceil(n/2) scaling."""
    return (noise_rms ** 2 + 1 / 6.0) * 64 * (1 << nlog2) / 2.0 ** (2 * ((nlog2 + 1) // 2))


def registers_for(extra=None, dc_removal=False):
    """Reset registers with the smoother words of extra, and DC removal off unless asked for."""
    registers = Registers()
    if not dc_removal:
        for chain in range(4):
            registers.cond[chain]["CTRL"] &= ~1
    registers.shadow.update(extra or {})
    return registers


def held_receive(noisy, descriptor, registers, table):
    """The bit-true chain on one burst with the DC estimate frozen as the controller freezes it.

    With DC removal on the window freezes the DC loop from its snapshot slot
    and the burst's own hold keeps it frozen to the burst's end time, which
    the first reception gives, so the burst is received twice.
    """
    samples = receiver_fixed.conditioned(noisy[..., 0], noisy[..., 1], registers)
    result = receiver_fixed.receive(samples, 0, descriptor, registers, table, 0)
    dc_on = any(registers.cond[chain]["CTRL"] & 1 for chain in range(noisy.shape[0]))
    if not dc_on:
        return result
    # the window freezes the estimate from the slot after its snapshot slot, armed at time 0, and the
    # burst's DC hold keeps it frozen until 1,024 samples after its end
    _late, open_time, _nothing = ctrl.opening(0, descriptor)
    snapshot, old = ctrl.dc_snapshot(open_time, descriptor, 0)
    snapshot = max(snapshot, DC_SNAP_AFTER_ARM)
    fall = result.ends + DC_TAIL + cond.HOLD_FALL_AFTER_END if result.status == 0 else noisy.shape[1] + 1
    dc_hold = np.zeros(noisy.shape[1] + 1, dtype=bool)
    dc_hold[snapshot + 2:fall] = True
    # a snapshot of the second term takes the older checkpoint in its DC stage
    dc_load = np.zeros(noisy.shape[1] + 1, dtype=bool)
    dc_load[snapshot + 1] = old
    samples = receiver_fixed.conditioned(noisy[..., 0], noisy[..., 1], registers, dc_hold, dc_load)
    return receiver_fixed.receive(samples, 0, descriptor, registers, table, 0)


def twin_and_known(case, registers):
    """(twin points, known-channel points, references) per data symbol, or None when the twin missed."""
    descriptor, table, signal = case["descriptor"], case["table"], case["signal"]
    result = float_chain.receive(case["noisy"], 0, descriptor, registers, table, 0)
    if result["status"] != 0:
        return None
    n, nlog2, cp = descriptor.n, descriptor.nlog2, descriptor.cp
    bins = np.arange(n)

    def window(samples, start):
        rel = start - descriptor.start + np.arange(n)
        rotated = float_chain.derotate(samples[:, start:start + n], rel, descriptor.dopp, descriptor.ramp,
                                       result["frac"], nlog2)
        return float_chain.spectrum(8 * rotated, nlog2)[:, (bins + 4 * result["g"]) % n]

    noise = np.full(4, bin_noise(case["noise_rms"], nlog2) / 256.0)
    twin, known, references = [], [], []
    for index, entry in enumerate(result["symbols"]):
        start = result["timing"] + (2 + index) * (n + cp)
        data = entry["bins"]
        reference = signal.spectra[signal.numerology.first_data_symbol() + index, data]
        channel_known = window(case["clean"], start)[:, data] / reference[None, :]
        points, _gain = float_chain.equalize(window(case["noisy"], start)[:, data], channel_known, noise,
                                             descriptor.chains)
        twin.append(entry["points"])
        known.append(points)
        references.append(reference)
    return twin, known, references


def evm_figures(chains, bursts, ppm=0.0, seed=1, snr_db=30.0, extra=EQUAL_TAPS):
    """(twin EVM, known-channel EVM, bursts used) in dB over the same bursts."""
    registers = registers_for(extra)
    twin, known, references = [], [], []
    for index in range(bursts):
        outcome = twin_and_known(scene(seed * 100000 + index, chains, snr_db, ppm), registers)
        if outcome is None:
            continue
        twin += outcome[0]
        known += outcome[1]
        references += outcome[2]
    used = len(references) // 6
    return metrics.evm_db(twin, references), metrics.evm_db(known, references), used


def noise_ratios(snr_db, bursts, seed=1, chains=1, dc_removal=True):
    """nv / true per burst and chain of the bit-true chain (nv in 256 LSB^2, true from the scene)."""
    registers = registers_for(dc_removal=dc_removal)
    ratios = []
    for index in range(bursts):
        if dc_removal:
            # a converged loop against the demodulator's DC offset: the frozen estimate is a real one
            case = scene(seed * 100000 + index, chains, snr_db, 0.0, ndata=1, mod=0, lead=NOISE_LEAD,
                         dc_offset=NOISE_DC_OFFSET)
        else:
            case = scene(seed * 100000 + index, chains, snr_db, 0.0, ndata=1, mod=0)
        noisy = np.stack([np.real(case["noisy"][:chains]), np.imag(case["noisy"][:chains])], axis=-1).astype(np.int64)
        result = held_receive(noisy, case["descriptor"], registers, case["table"])
        if result.status != 0:
            raise RuntimeError("burst %d at %g dB was not received" % (index, snr_db))
        truth = bin_noise(case["noise_rms"], case["descriptor"].nlog2) / 256.0
        ratios += [result.noise[chain] / truth for chain in range(chains)]
    return np.array(ratios)


def _noise_point(arguments):
    snr_db, bursts, seed, dc_removal = arguments
    return snr_db, noise_ratios(snr_db, bursts, seed, dc_removal=dc_removal)


def noise_table(points, bursts, seed=1, jobs=3, dc_removal=True):
    """[(SNR, ratios)] for every SNR point, one process per point."""
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(_noise_point, [(snr_db, bursts, seed, dc_removal) for snr_db in points]))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mchmodel.estimation")
    parser.add_argument("kind", choices=("evm", "noise"))
    parser.add_argument("--chains", type=int, default=1, help="chains of the EVM run")
    parser.add_argument("--bursts", type=int, default=None)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--snr", default="-3,0,10,20,30")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reset-taps", action="store_true", help="keep the reset smoother taps")
    parser.add_argument("--dc-off", action="store_true", help="noise run with DC removal off")
    args = parser.parse_args(argv)
    if args.kind == "evm":
        extra = {} if args.reset_taps else EQUAL_TAPS
        twin, known, used = evm_figures(args.chains, args.bursts or 30, args.ppm, args.seed, extra=extra)
        print("chains=%d bursts=%d ppm=%g twin_evm_db=%.2f known_channel_evm_db=%.2f difference_db=%.2f"
              % (args.chains, used, args.ppm, twin, known, twin - known))
        return 0
    points = [float(value) for value in args.snr.split(",")]
    for snr, ratios in noise_table(points, args.bursts or 200, args.seed, dc_removal=not args.dc_off):
        print("snr_db=%g bursts=%d mean_nv_over_true_db=%+.2f" % (snr, len(ratios), 10 * np.log10(ratios.mean())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
