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

Runs from an unknown register state (the ``xstart`` suite, ``+xstart``)
check that reset leaves the latched burst configuration of the channel
estimator and the integer offset unit known (``mch_reset_known_chk``), so
no such register relies on its initial value.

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
the FIFOs are proved without a bound, the controller, the reorder buffer and
the sync-only last stage to a bounded depth. ``make mutants`` applies each
row of ``dv/mutants/mutants.rst`` to a copy of the RTL and runs its test.

Coverage
--------

``make coverage`` runs the suites in Verilator with line and branch
coverage and the checkers' cover properties, merges the results of the
tests that passed, and reports them per unit. Verilator counts a line point
for every block of statements and a branch point for every arm of an
``if``, ``case`` or ``?:``, so the figures below count points. Only points in
``rtl/`` are counted. The target fails when either figure is below 90 %,
when a cover point is not hit, or when a test fails under Verilator (a test
listed in ``dv/known_failures.txt`` is reported but does not fail it). A
line can be left out of the figures only through
``dv/coverage/exclusions.txt``, one line each with its reason. No line is
left out at present. The uncovered points are written to
``build/coverage/missed.txt``.

One model is built per file list and testbench, so the unit benches and the
two top-level benches are compiled once each. ``python3 dv/coverage/run.py
--suites unit`` or ``--suites top`` runs one half, ``--merge FOLDER...``
reports the passed tests of earlier runs together, and test names select
single tests.

The plan's cover points are cover properties in ``mch_cover_chk``, bound to
both tops and seen at the block's ports, together with the cover
properties of the unit checkers:

=============================  =================================================================
Cover point                    Hit when
=============================  =================================================================
``cover_ok``                   a report with status OK is accepted
``cover_timeout``, ...         a report with status TIMEOUT, INVALID, LATE, ABORT or OVERFLOW
``cover_late_open``            an OK report has the late-open flag
``cover_agc_step``             an OK report has the AGC-step flag
``cover_fine_shift``           an OK report has the fine-timing shift flag
``cover_slip``                 an OK report counts at least one slip
``cover_stuff``                an OK report counts at least one stuff
``cover_size_256`` ...         an OK report for N = 256, 512, 1,024, 2,048 and 4,096
``cover_size_4096_to_256``     an OK report for N = 256 follows one for N = 4,096
``cover_chains_1`` ...         an OK report for one, two, three and four enabled chains
``cover_pairs_5``              an OK report for five preamble pairs
``cover_mod_qpsk`` ...         an OK report for QPSK, 16-, 64- and 256-QAM (full build only)
``cover_desc_queue_full``      a descriptor waits on a full queue
``cover_report_stall``         a report waits on the sink
``cover_output_stall``         an output beat waits on the sink
``c_bad_mid_window``,          the FFT checker: a bad window raised in mid-window, a size
``c_size_change``              change between adjacent windows
``c_all_banks_full``,          the reorder checker: all banks full, a window held when it
``c_held_at_open``             opens
=============================  =================================================================

The same checker asserts that every accepted report carries the tag of the
oldest accepted descriptor that has no report yet, which is the top-level
form of the controller's order proof.

Results
~~~~~~~

=========================================  =======================  =======================
Run                                        Line points              Branch points
=========================================  =======================  =======================
Unit suites                                3,042 of 3,061 (99.4 %)  1,476 of 1,488 (99.2 %)
Unit suites without the constant tables    921 of 936 (98.4 %)      1,476 of 1,488 (99.2 %)
=========================================  =======================  =======================

These figures come from ``python3 dv/coverage/run.py --suites unit``, the
script behind ``make coverage``, run on the suites of the unit benches only,
with the tracking bench's tests run again once its build was fixed and the
two runs merged with ``--merge``.
Five constant tables written as ``case`` statements (``mch_derot_sin``,
``mch_trig_rom``, ``mch_track_sine``, ``mch_cdet_recip`` and
``mch_eqdm_seed``) hold 2,125 of the line points, so the second row leaves
them out to show the logic alone. One unit test fails under Verilator, so
its coverage is not counted: ``ram_macro``, whose scoreboard reports
mismatches between values that it prints as equal. The tracking bench calls a
task from a function, which Verilator accepts only with ``FUNCTIMECTL``
waived, as the coverage build does.

The top-level half (``--suites top``) has not been measured yet. Its two
models were built side by side on an 8-core machine that other work loaded
to a load average of 55 to 75. At the default ``-Os`` each had compiled 11
of its 36 C++ files after 52 minutes, and at ``-O1`` (as ``run.py`` now
builds) the same 11 after 39 minutes, when both builds were stopped. Until
that half runs, the figures above leave out the core and top files
(``rtl/core``, ``rtl/top``), which only the top-level benches compile, and
none of the cover points of ``mch_cover_chk`` has been measured, so ``make
coverage`` cannot pass. The unit half took 25 minutes on
the same machine (24 minutes of it compiling), which is already most of the
half hour that CI aims at.

Misses, which fail the target:

* ``c_bad_mid_window`` is not hit by the unit suites under Verilator,
  although ``fft_bad_mid_window`` was written for it. Why was not looked
  into, and because the simulator does not report cover properties, whether
  that test hits it there is not known.
* ``cover_slip`` and ``cover_stuff`` are expected to be missed, because
  they need bursts long enough for the sample-clock drift to move a window,
  and the top-level suites have none yet. The tracking unit tests
  (``track_drift_stuff``, ``track_exact_shift_slip``) reach slips and stuffs,
  but these cover points are counted at the block's ports.
