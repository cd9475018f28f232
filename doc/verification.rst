Verification plan
=================

The block is checked against one transaction-level reference model, written
in Python with NumPy from the specification by engineers who do not read the
RTL. The model has a bit-true part, which follows the arithmetic of each unit
document exactly, and a floating-point twin of the same algorithms, which
gives the error bounds of the targets. Both share one burst generator.

Testbenches
-----------

The top-level testbench is module-based SystemVerilog. Bus-functional models
drive the four ADC streams with the sample-time counter, the AGC front end,
the AXI4-Lite port and the descriptor queue, and sinks take the LLR or symbol
stream and the report stream under random backpressure. Every beat is
compared in order with the model's expected files, and a missing or extra
beat fails the test. Each test has a cycle watchdog and starts from a random
initial register state drawn from its seed.

The hardest units have testbenches of their own: the FFT and reorder
buffer, the double correlator (with the coarse detector and fractional
estimator around it), the equalizer and demapper, the burst buffer and the
burst controller. Smaller benches check the channel estimator, tracking,
the conditioner, the derotator and the sync-only formatter against the
model. The RAM wrapper has a scoreboard test in both its behavioural and its
macro-tiled form.

Suites are the ``*.tests`` files under ``dv/``. ``make test`` runs all of
them and closes with the number passed and failed. A test that fails for a
known reason is listed with the reason in ``dv/known_failures.txt``, and the
run then still succeeds. Such a test is never removed or weakened.

Assertions
----------

Every handshake, FIFO and invariant carries concurrent assertions in bound
checkers under ``dv/checkers/``. The invariants of the requirements are
checked there:

* no input sample is used twice within a burst, and a burst's FFT windows
  are contiguous apart from requested shifts (burst buffer checker);
* each burst runs on the configuration bound at its detection (controller
  checker);
* every stream holds valid and data while stalled, and nothing transfers
  during reset.

Corner cases
------------

==========================================================  =============================================
Case                                                        Test
==========================================================  =============================================
Carrier offset at the fractional wrap of ±2 spacings        ``top_offsets_rx``, ``top_offsets_sync``
Register write in the arming and detection cycles           ``top_shadow_rx`` (swept around the capture
                                                            cycle), ``top_shadow_in_burst_rx``,
                                                            ``ctrl_shadow``
Descriptor push in the detection cycle                      not yet written
AGC step during the preamble                                ``bbuf_agc``, ``ctrl_hold`` (units only); not
                                                            yet at the top level
Size change from 4,096 to 256 between adjacent bursts       ``fft_size_switch``,
                                                            ``top_size_4096_to_256_rx``,
                                                            ``top_size_4096_to_256_sync``
Sink stall until overflow in mid-burst                      ``bbuf_overflow``, ``top_stall_overflow_rx``,
                                                            ``top_stall_overflow_sync``
Reset in mid-traffic, access in the first cycle after it    ``top_reset_traffic_rx``,
                                                            ``top_reset_traffic_sync``, ``ctrl_reset``,
                                                            the units' ``*_reset*`` tests
==========================================================  =============================================

Targets
-------

The targets are measured in simulation of the RTL on bursts from the
generator, against the floating-point model on the same bursts. Short
versions of 20 bursts run in CI (``dv/tb/targets.tests``). The 1,000-burst
runs are ``make targets``. The runs keep every register at its reset value.
The rows below, apart from the EVM row, were measured before the back-off
per burst, with ``BACKOFF`` set to CP/2 in its old format, and have not been
rerun with the reset values. The EVM runs of the RTL covered 600 of the
1,000 bursts, as ``dv/tb/targets.py run evm --bursts 200 --jobs 2`` and
``--bursts 400 --seed 3003 --jobs 4`` (chunks of 100 with seeds 3001 to
3006), and the bit-true model with its twin covered 1,000
(``python3 -m mchmodel.targets evm --bursts 1000 --jobs 3``), both with
every register at reset and the smoother taps 128, 64, 32.

====================================================================  ===============================================  ===========================
Target                                                                Result                                           Measured by
====================================================================  ===============================================  ===========================
Timing inside the CP in 99 % of bursts, 0 dB, four chains, N = 1,024  1,000 of 1,000                                   ``make targets``
The same at -3 dB, one chain, five preambles                          994 of 1,000                                     ``make targets``
Integer offset correct in 999 of 1,000 bursts at -3 dB, one chain     1,000 of 1,000                                   ``make targets``
Fractional RMS error within 10 % of the floating-point model          0.0250 against 0.0250 spacings                   ``make targets``
EVM within 0.5 dB of the floating-point model, 30 dB, 256-QAM         -23.18 against -23.15 dB (RTL, 200 bursts)       ``make targets`` (EVM part)
                                                                      -22.80 against -22.77 dB (RTL, 400 more bursts)  ``make targets`` (EVM part)
                                                                      -23.05 against -23.03 dB (model, 1,000 bursts)   ``mchmodel.targets evm``
Back-to-back bursts of differing numerology at 450 Msps               ``top_b2b_numerology_rx`` (short runs only)      ``make test``
====================================================================  ===============================================  ===========================

Estimation bounds
-----------------

The specification sets its own bounds on acquisition and estimation, below
the targets. The reference model checks them (``dv/model/tests``), and
``dv/tb/estimation.tests`` checks the RTL against the model and the truth
with reset registers.

=============================================================  ================================================  ==========================================
Bound                                                          Result                                            Measured by
=============================================================  ================================================  ==========================================
Noiseless timing inside the CP for every table set, every      300 table sets per size, margin max(4, N/256)     ``mchmodel.timing_sweep`` (double
size, CP from L(N)                                             samples, L(N) = 16, 16, 24, 32, 56                correlator document)
The same with the reset registers at L(N) and N/4, offsets     24 fresh sets per size, all inside                model check
±34 and ±2
The same in the RTL, every size, two table sets each           8 of 8 bursts per size inside, bit-exact (1)      ``est_noiseless_n*``
CP = L(N) - 8 refused                                          invalid report at every size                      ``est_noiseless_n*``
Twin EVM within 1 dB of the known-channel EVM, 30 dB,          one chain 0.66 dB, four chains 0.82 dB            ``mchmodel.estimation evm`` (30 bursts)
N = 1,024, 3-tap, taps (146, 146, 146)
The same with the reset taps (128, 64, 32)                     one chain 1.22 dB, four chains 1.59 dB (missed)    ``mchmodel.estimation evm --reset-taps``
Mean noise variance within ±0.5 dB of the truth, -3 to 30 dB   +0.03 dB at -3, 0, 10 and 20 dB, +0.06 dB at      ``mchmodel.estimation noise`` (200 bursts
                                                               30 dB                                             per point)
Four chains at 30, 22, 15 and 10 dB: mean reported noise       +0.15, -0.12, +0.11, -0.10 dB over six bursts     ``est_noise_4ch_rx``, ``est_noise_4ch_sync``
variance within ±0.5 dB of the truth
Combining weights follow the noise variances                   EVM -27.45 dB with the reported ones, -27.46      model check on the ``est_noise_4ch``
                                                               with the true ones, -19.82 with equal weights     scenario
=============================================================  ================================================  ==========================================

(1) Except ``est_noiseless_n4096_cp1024_rx``, whose fine-timing shifts can
reach their own data windows, so the model vouches only for the reports'
status, timing and offsets there.

The known-channel equalizer takes the twin's own timing and offsets and
divides the noiseless received symbol by the transmitted one, so it also
removes the inter-carrier interference of a clock offset. The EVM bound is
therefore checked without one. The noise variance is a 16-bit word in units
of 256 LSB^2 at the FFT output. In units of 16 LSB^2 it saturated once the
noise at the ADC exceeded about 128 LSB RMS, and read -6 dB at 0 dB SNR and
-9 dB at -3 dB.

Formal proofs and planted faults
--------------------------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/README.rst``:
the FIFOs are proved without a bound, the controller and the reorder buffer
to a bounded depth. ``make mutants`` applies each row of
``dv/mutants/mutants.rst`` to a copy of the RTL and runs its test. Line and
branch coverage is not measured yet.
