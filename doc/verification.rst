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

The model scenarios run with the conditioner in its reset configuration
(DC removal on) and with a DC offset and IQ imbalance on every chain. The
front end applies each gain word after its latency and over its settle
time, in the same integer arithmetic as the model's, so the AGC loop is
closed through the testbench and still exact. The plain scenarios also
compare ``agc_gain`` and ``agc_hold`` with the model in every cycle and
check the reports' context slots by the interface document's rule.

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
Carrier offset at the fractional wrap of ±2 spacings        ``top_offsets_rx``, ``top_offsets_sync``,
                                                            ``top_frac_wrap_4ch_rx``,
                                                            ``top_frac_wrap_4ch_sync``,
                                                            ``top_frac_wrap_1ch_rx``,
                                                            ``top_frac_wrap_1ch_sync`` (either side of
                                                            the wrap at ±2, +6 and -30, and at 33.99 and
                                                            -34, four chains and one)
Register write in the arming and detection cycles           ``top_shadow_rx`` (swept around the capture
                                                            cycle), ``top_detect_cycle_rx``,
                                                            ``top_detect_cycle_sync`` (swept from four
                                                            cycles before to four after each detection),
                                                            ``top_shadow_in_burst_rx``, ``ctrl_shadow``
Descriptor push in the detection cycle                      ``top_detect_cycle_rx``,
                                                            ``top_detect_cycle_sync``
AGC step during the preamble                                ``top_agc_preamble_rx``,
                                                            ``top_agc_preamble_sync`` (the loop's step
                                                            inside the short preamble with the front
                                                            end's settle time, hold and gain words
                                                            compared in every cycle),
                                                            ``top_agc_full_rx``, ``top_agc_full_sync``
                                                            (a step inside the full-band preamble's
                                                            window as well), ``bbuf_agc``, ``ctrl_hold``
Size change from 4,096 to 256 between adjacent bursts       ``fft_size_switch``,
                                                            ``top_size_4096_to_256_rx``,
                                                            ``top_size_4096_to_256_sync``
Sink stall until overflow in mid-burst                      ``bbuf_overflow``, ``top_stall_overflow_rx``,
                                                            ``top_stall_overflow_sync``,
                                                            ``top_overflow_next_rx``,
                                                            ``top_overflow_next_sync`` (the next window
                                                            armed during the stall, its burst received)
Reset in mid-traffic, access in the first cycle after it    ``top_reset_traffic_rx``,
                                                            ``top_reset_traffic_sync``,
                                                            ``top_reset_streams_rx``,
                                                            ``top_reset_streams_sync`` (every stream busy
                                                            at the reset, an ADC slot counted in the
                                                            first cycle after it), ``ctrl_reset``, the
                                                            units' ``*_reset*`` tests
DC offset and IQ imbalance on the input                     ``top_impairments_rx``,
                                                            ``top_impairments_sync``
Preset while the window's own hold is high                  ``top_preset_hold_rx``, ``top_preset_hold_sync``,
                                                            ``top_preset_held_rx``,
                                                            ``top_preset_held_sync`` (armed while an
                                                            earlier burst holds the chains, exact against
                                                            the model)
Report context slot of bursts in flight together            ``top_ctx_rule_rx``, ``top_ctx_rule_sync``
Table words read back, gaps inside a set, a set in use      ``top_table_readback_rx``,
                                                            ``top_table_readback_sync`` (listed as failing)
==========================================================  =============================================

Targets
-------

The targets are measured in simulation of the RTL on bursts from the
generator, against the floating-point model on the same bursts. Short
versions of 20 bursts run in CI (``dv/tb/targets.tests``). The 1,000-burst
runs are ``make targets``. The runs set the back-off register to CP/2.

=====================================================================  ===========================================  ================
Target                                                                 Result                                       Measured by
=====================================================================  ===========================================  ================
Timing inside the CP in 99 % of bursts, 0 dB, four chains, N = 1,024   1,000 of 1,000                               ``make targets``
The same at -3 dB, one chain, five preambles                           994 of 1,000                                 ``make targets``
Integer offset correct in 999 of 1,000 bursts at -3 dB, one chain      1,000 of 1,000                               ``make targets``
Fractional RMS error within 10 % of the floating-point model           0.0250 against 0.0250 spacings               ``make targets``
EVM within 0.5 dB of the floating-point model, 30 dB, 256-QAM          -22.19 against -22.20 dB (200 bursts only)   ``make targets``
Back-to-back bursts of differing numerology at 450 Msps                ``top_b2b_numerology_rx`` (short runs only)  ``make test``
=====================================================================  ===========================================  ================

Formal proofs and planted faults
--------------------------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/README.rst``:
the FIFOs are proved without a bound, the controller and the reorder buffer
to a bounded depth. ``make mutants`` applies each row of
``dv/mutants/mutants.rst`` to a copy of the RTL and runs its test. Line and
branch coverage is not measured yet.
