"""Back-off, CP lower bound, noise variance and channel estimate against their specified bounds."""
import numpy as np

from mchmodel import estimation, timing_sweep
from mchmodel.desc import Descriptor
from mchmodel.fixed import ctrl, dcor

SIZES = (8, 9, 10, 11, 12)
NOISE_POINTS = (-3.0, 0.0, 10.0, 20.0, 30.0)
NOISE_BURSTS = 200


def check_backoff_samples_rounds_half_up():
    # independent of the unit: the real value cN N + cCP CP, rounded half up
    rng = np.random.default_rng(7)
    words = [0x1900E1C0, 0x00008000, 0x7FFF7FFF, 0x80000000, 0x00010000] + \
        [int(value) for value in rng.integers(0, 1 << 32, 200)]
    for word in words:
        c_n = ((word & 0xFFFF) ^ 0x8000) - 0x8000
        c_cp = (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        for nlog2 in SIZES:
            for cp in (16, 24, 56, 200, (1 << nlog2) // 4):
                exact = c_n / 65536.0 * (1 << nlog2) + c_cp / 16384.0 * cp
                assert dcor.backoff_samples(word, nlog2, cp) == int(np.floor(exact + 0.5)), (hex(word), nlog2, cp)


def check_cp_lower_bound_is_checked():
    for nlog2 in SIZES:
        n = 1 << nlog2
        low = ctrl.cp_low(n)
        assert 16 <= low <= n // 8 and low % 8 == 0, (n, low)
        legal = Descriptor(nlog2=nlog2, cp=low, used=n // 2, win=256, chains=1, ndata=1)
        assert "cp" not in ctrl.invalid_reasons(legal), (n, low)
        short = Descriptor(nlog2=nlog2, cp=low - 8, used=n // 2, win=256, chains=1, ndata=1)
        assert "cp" in ctrl.invalid_reasons(short), (n, low)


def check_noiseless_timing_inside_cp_with_reset_registers():
    # fresh table sets, not the sweep's, at L(N) and N/4, with offsets across the range and at the wrap
    draw = np.random.default_rng(11)
    tasks = []
    for index in range(24):
        offset = float(draw.uniform(-34.0, 34.0)) if index % 4 else float(draw.choice([-34.0, 34.0, -2.0, 2.0]))
        for nlog2 in SIZES:
            for cp in sorted({ctrl.cp_low(1 << nlog2), (1 << nlog2) // 4}):
                tasks.append((nlog2, cp, 50000 + index, offset))
    results = timing_sweep.reset_positions(tasks)
    outside = ["N=%d CP=%d tables %d offset %g: %d samples after the CP start"
               % (1 << nlog2, cp, seed, offset, position)
               for nlog2, cp, seed, offset, position in results if not 0 < position <= cp]
    assert not outside, "\n".join(outside)


def check_noise_variance_unbiased():
    failures = []
    for snr, ratios in estimation.noise_table(NOISE_POINTS, NOISE_BURSTS):
        bias = 10 * np.log10(ratios.mean())
        print("      nv bias at %g dB SNR: %+.2f dB over %d bursts" % (snr, bias, len(ratios)))
        if abs(bias) > 0.5:
            failures.append("%g dB: %+.2f dB" % (snr, bias))
    assert not failures, "mean nv outside +-0.5 dB of the truth at " + ", ".join(failures)


def check_twin_evm_within_1db_of_known_channel():
    failures = []
    for chains in (1, 4):
        twin, known, used = estimation.evm_figures(chains, 30)
        print("      %d chain(s), %d bursts: twin %.2f dB, known channel %.2f dB, difference %.2f dB"
              % (chains, used, twin, known, twin - known))
        assert used >= 29, (chains, used)
        if twin - known > 1.0:
            failures.append("%d chains: %.2f dB" % (chains, twin - known))
    assert not failures, "twin EVM more than 1 dB above the known-channel EVM: " + ", ".join(failures)


def check_combining_weights_follow_noise():
    # the estimated noise variances must weight the chains as the true ones would, and far better than equal weights
    import os
    from mchmodel import metrics, vectors
    from mchmodel.fixed import eqdm

    path = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "est_noise_4ch.json")
    built = vectors.build(vectors.load_scenario(path))
    truth = [min(65535, int(round(estimation.bin_noise(rms, 10) / 256.0))) for rms in built.noise_rms]
    points = {"reported": [], "true": [], "equal": []}
    references = []
    for outcome in vectors.run_model(built, "fixed", "rx"):
        result = outcome.result
        assert result.status == 0, result.tag
        signal = outcome.placement["burst"]
        for index, entry in enumerate(result.symbols):
            for name, noise in (("reported", result.noise), ("true", truth), ("equal", [truth[0]] * 4)):
                equalized, _gain, _limit = eqdm.equalize(entry["y"], entry["h"], noise, 15)
                points[name].append((equalized[:, 0] + 1j * equalized[:, 1]) / 8192.0)
            references.append(signal.spectra[signal.numerology.first_data_symbol() + index, signal.data_bins[index]])
    evm = {name: metrics.evm_db(values, references) for name, values in points.items()}
    print("      EVM with reported nv %.2f dB, true nv %.2f dB, equal weights %.2f dB"
          % (evm["reported"], evm["true"], evm["equal"]))
    assert abs(evm["reported"] - evm["true"]) <= 0.2, evm
    assert evm["equal"] - evm["reported"] >= 3.0, evm
