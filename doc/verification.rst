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
known reason is listed in ``dv/known_failures.txt``, one line for each
failure it waives, with the text of that failing line of its log and the
reason. A listed test still runs, and it is reported as KNOWN without
failing the run only when its testbench reaches its own verdict and every
failing line of its log holds a listed text. Any other failure of a listed
test fails the run (a model mismatch, an assertion, the watchdog, a missing
verdict or a crash), and so does a listed test that passes, until its
entries come off the list. Such a test is never removed or weakened.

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
  during reset;
* every skid stage between units keeps its beats in order, loses and
  duplicates none, and passes one beat per cycle when both sides are
  willing (skid checker on every instance, ``skid_*`` unit tests);
* the FFT output never waits while every sink of the block has been ready
  since reset (core checker, which also prints the peak burst-buffer
  backlog of each top-level test).

A check that nothing is offered or accepted in reset starts at the first
clock edge at which reset has taken effect. A reset held low from time zero
gives the flops no falling edge, so from a random start they are cleared only
at that edge.

Runs from an unknown register state (the ``xstart`` suite, ``+xstart``)
check that reset leaves the latched burst configuration of the channel
estimator and the integer offset unit known (``mch_reset_known_chk``), so
no such register relies on its initial value.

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
                                                            window as well), ``bbuf_agc``, ``ctrl_hold``,
                                                            ``top_agc_n256_q0_*`` to ``top_agc_n256_q3_*``
                                                            (one 4 dB step of every chain in the named
                                                            quarter of the short preamble, N = 256),
                                                            ``top_agc_n4096_q0_*`` to ``top_agc_n4096_q3_*``
                                                            (the same at N = 4,096, CP = 128),
                                                            ``top_agc_n256_one_chain_*``,
                                                            ``top_agc_n4096_one_chain_*`` (the step on
                                                            chain 0 of four), ``top_agc_n256_q3_8db_*``
                                                            (an 8 dB step in the last quarter),
                                                            ``top_agc_n4096_cp96_p32_*`` (N = 4,096,
                                                            CP = L(N) = 96, a step in almost every period
                                                            of 32), all with the timing checked against
                                                            the truth
Size change from 4,096 to 256 between adjacent bursts       ``fft_size_switch``,
                                                            ``top_size_4096_to_256_rx``,
                                                            ``top_size_4096_to_256_sync``,
                                                            ``top_b2b_long_short_*``
Sink stall until overflow in mid-burst                      ``bbuf_overflow``, ``top_stall_overflow_rx``,
                                                            ``top_stall_overflow_sync``,
                                                            ``top_overflow_next_rx``,
                                                            ``top_overflow_next_sync`` (the next window
                                                            armed during the stall, its burst received),
                                                            ``top_b2b_overflow_*``,
                                                            ``top_b2b_overflow_dc_off_*``,
                                                            ``top_b2b_overflow_slip_*``
Sink stall just inside the stall margin, short bursts       ``top_b2b_slots_*``
Short bursts one CP apart after N = 4,096, pilot walk rate  ``top_snapshot_rate_rx``,
                                                            ``top_snapshot_rate_sync``
Abort or overflow right after a slip                        ``top_b2b_abort_slip_*`` (the aborted burst's
                                                            report accepted in a cycle the model sets,
                                                            ``agc_hold`` compared in every cycle),
                                                            ``top_b2b_overflow_slip_*``
Abort while a short preamble is read, bursts one CP apart   ``top_b2b_abort_preamble_*``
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
Report context slot of bursts in flight together            ``top_ctx_rule_rx``, ``top_ctx_rule_sync``,
                                                            every ``top_b2b_*`` and ``top_track_*`` test
                                                            (also the lowest free slot at the capture),
                                                            ``top_b2b_rpt_held_*`` (ten bursts in flight
                                                            together, the report sink held)
Table words read back, gaps inside a set, a set in use      ``top_table_readback_rx``,
                                                            ``top_table_readback_sync``
Window opened late, burst received in what is left of it    ``top_late_open_rx``, ``top_late_open_sync``
                                                            (one and two preamble pairs)
Window aborted while armed, next window after the guard     ``top_window_abort_rx``, ``top_window_abort_sync``
                                                            (before the search), ``top_window_abort_held_rx``,
                                                            ``top_window_abort_held_sync`` (after the
                                                            crossing's hold, DC removal off),
                                                            ``top_window_abort_dc_rx``,
                                                            ``top_window_abort_dc_sync`` (after the hold,
                                                            DC removal and the AGC on, the write accepted
                                                            in a cycle the model names)
Window abort around the decision, in the lag-read cycle     ``top_abort_lag_read_rx``,
                                                            ``top_abort_lag_read_sync`` (60 + 9k cycles
                                                            after the range's last sample, k = 0 to 15),
                                                            ``top_abort_lag_read_fine_rx``,
                                                            ``top_abort_lag_read_fine_sync`` (84 to 106
                                                            cycles in single steps)
Window opened late, burst past start + W - 1                ``top_late_window_extent_rx``,
                                                            ``top_late_window_extent_sync`` (TIMEOUT, and
                                                            two bursts inside what is left, found)
Odd window length, W = 1 after W = 64, decided lag          ``top_odd_window_rx``,
                                                            ``top_odd_window_sync`` (the decision on the
                                                            last position, W' - 1, of W = 33 and W = 5
                                                            windows, lags read at the last entry)
Burst before or after its window beyond the reach           ``top_reach_before_*`` and ``top_reach_after_*``
(refused), and within it (received)                         (TIMEOUT), ``top_reach_before_inside_*`` and
                                                            ``top_reach_after_cp_*`` (received and decoded),
                                                            ``dcor_bind_left``, ``dcor_bind_right``,
                                                            ``dcor_bind_lag_left``, ``dcor_bind_lag_right``
                                                            (unit)
Late window whose burst lies before its opening, a small    ``top_reach_late_k120_*``, ``_k150_*``, ``_k300_*``
lead, a window armed during a burst, a small ``SPAN``       (TIMEOUT), ``top_reach_late_inside_*``
                                                            (received), ``top_reach_under_way_*``
                                                            (``SPAN`` = 64, TIMEOUT),
                                                            ``dcor_bind_small_lead``, ``dcor_bind_span``,
                                                            ``dcor_bind_scan_zero``
                                                            (unit), ``ctrl_lead`` (the lead of every arming)
Edge search that ends without an edge: a left scan to       ``dcor_bind_scan_zero``, ``dcor_bind_span``,
index 0, a right search cut at the last position, bursts    ``dcor_bind_far_span64``,
300 and 600 before and 145 and 345 after a window with      ``dcor_bind_far_span16`` (unit, TIMEOUT),
``SPAN`` = 64 and 16, and bursts from 1,500 before to       ``dcor_span_bound`` (both scans to the span),
1,445 after the window with ``SPAN`` = 16, 64 and 128       ``dcor_bind_sweep_span16``, ``_span64``,
                                                            ``_span128`` (unit)
Edges of the binding region, noiseless 256-QAM              ``top_region_ontime_n1024_*``,
                                                            ``top_region_ontime_n256_*`` (DC removal on,
                                                            2 to 3 positions inside and outside each
                                                            end), ``top_region_late_cp256_*`` (N = 1,024,
                                                            CP = 256, bursts at E + 3, E - 40 and E - 100
                                                            received, one at E - 200 that began before the
                                                            arming refused), ``top_region_late_n4096_*``
                                                            (N = 4,096, CP = 96, flat curve, 3 positions
                                                            after a late opening)
Burst one or more pair spacings outside its window          ``top_pair_k2_k3_*``, ``top_pair_k4_k5_*``
                                                            (K = 2 to 5, S = 2, 3 and 4, every m from
                                                            -(K - 1) to K - 1: TIMEOUT, and m = 0
                                                            received and decoded)
Burst one pair spacing outside its window, another          ``top_pair_neighbour_rx``,
burst's preamble where its missing pair would be            ``top_pair_neighbour_sync`` (N = 256, K = 2,
                                                            S = 3, a one-pair burst ending one CP before
                                                            it or starting one CP after it: bound one
                                                            spacing away, a known failure)
Noisy burst right after a late opening, or after the        ``target_timing_4ch_open_rx``,
start of a window armed just in time                        ``target_timing_1ch_k5_open_rx``,
                                                            ``target_offset_1ch_open_rx``,
                                                            ``target_offset_1ch_open_sync`` (ten bursts
                                                            each, measured like the targets),
                                                            ``target_timing_1ch_n256_open_rx`` (N = 256,
                                                            near the end of a window with a lead of 300
                                                            and after late openings, found and integer
                                                            offset right)
Overflow found in mid-window, a lost short preamble         ``top_overflow_mid_window_rx``,
behind another burst's channel pass                         ``top_overflow_mid_window_sync``
A DC snapshot slot in the gap after an earlier burst        ``top_dc_snapshot_hold_rx``,
                                                            ``top_dc_snapshot_hold_sync``
Burst with K = 2 to 5 pairs off its window by one or more   ``dcor_bind_pairs_k2`` to ``_k5`` (refused by
pair spacings, peak on a pass-0 entry before the first      the own terms), ``dcor_bind_pass0_masked``
beat
DC snapshot taking the older estimate, checkpoints, a       ``cond_dc_old`` (unit), ``ctrl_dcsnap``,
held snapshot slot that keeps its estimate                  ``top_dc_old_load_rx``, ``top_dc_old_load_sync``
Shadow registers away from reset, changed per burst         ``top_registers_rx``, ``top_registers_sync``
Enabled chain missing a slot inside and outside a burst     ``top_tvalid_drop_rx``, ``top_tvalid_drop_sync``
TIMEOUT after a crossing (peak past the window proper)      ``top_timeout_held_rx``, ``top_timeout_held_sync``
                                                            (DC removal off), ``top_timeout_dc_rx``,
                                                            ``top_timeout_dc_sync`` (DC removal on, the
                                                            burst over before the decision),
                                                            ``top_timeout_dc_noise_rx``,
                                                            ``top_timeout_dc_noise_sync`` (DC removal on,
                                                            noise on every chain),
                                                            ``top_timeout_agc_rx``, ``top_timeout_agc_sync``
                                                            (AGC on), ``top_timeout_idle_period128_rx``,
                                                            ``top_timeout_idle_period128_sync`` (idle
                                                            cycles, AGC on, with a preset window queued
                                                            behind a TIMEOUT), ``top_timeout_idle_rx``,
                                                            ``top_timeout_idle_sync`` (the same at an AGC
                                                            period of 64)
Empty noiseless window soon after a burst, DC removal on    ``top_timeout_dc_residual_rx``,
                                                            ``top_timeout_dc_residual_sync`` (N = 256 and
                                                            1,024, each window must close with TIMEOUT
                                                            because its DC residual lies below the energy
                                                            floor, and the bursts after them are received)
Preset window that no other burst holds                     ``top_preset_alone_rx``, ``top_preset_alone_sync``
                                                            (descriptor offered at a fixed sample, AGC on),
                                                            ``top_preset_queued_rx``,
                                                            ``top_preset_queued_sync`` (descriptor queued
                                                            behind the window before it),
                                                            ``top_preset_after_timeout_rx``,
                                                            ``top_preset_after_timeout_sync`` (queued
                                                            behind a TIMEOUT, a later burst on its chains),
                                                            ``top_preset_after_held_timeout_*`` and
                                                            ``top_preset_after_held_timeout_agc_*``
                                                            (queued behind a TIMEOUT whose crossing held
                                                            the same chains),
                                                            ``top_preset_after_found_rx``,
                                                            ``top_preset_after_found_sync`` (queued
                                                            behind a found window, a later burst on its
                                                            chains with DC removal and the AGC on)
Sample-time jump while a window is armed                    ``top_time_jump_rx``, ``top_time_jump_sync``
Offset just outside ±34 spacings (g at the search edge)     ``top_offset_range_rx``, ``top_offset_range_sync``
DC removal and the AGC with idle cycles on every chain      ``top_idle_agc_rx``, ``top_idle_agc_sync``,
                                                            ``top_idle_mixed_rx``, ``top_idle_mixed_sync``
                                                            (with a held preset window and a window abort
                                                            after its hold)
N = 4,096, CP = 1,024, fine-timing shift on data windows    ``top_n4096_cp1024_shift_rx``,
                                                            ``top_n4096_cp1024_shift_sync``
Noiseless bursts held to the transmitted data: a weaker     ``top_louder_before_*`` (one CP after a burst
burst after a louder one, several pairs at CP = L(N), and   1.7 to 3 times louder), ``top_pairs_cp_low_*``
the DC estimate that a burst takes                          (N = 512, CP = 16 refused, two to five pairs
                                                            at CP = 32), ``top_dc_pairs_*``,
                                                            ``top_dc_earlier_preambles_*``,
                                                            ``top_dc_after_reset_*`` (DC removal on, no DC
                                                            offset), ``top_empty_after_burst_*`` (a window
                                                            without a burst opened at a burst's end), all
                                                            with ``+quiet_check``
==========================================================  =============================================

The tests of the thirteen rows above the last one compare every output beat and report with
the model. All of them but ``top_overflow_mid_window_*`` also read
``IRQ_STATUS`` and ``CHAIN_ERR`` after the last report against the model's
``sticky.txt`` (``+sticky_check``), and so do ``top_meter_*``,
``top_gain_word_*``, ``top_pairs_*``, ``top_unsmoothed_*`` and
``top_late_vectors_*``. ``top_meter_*`` read every chain's power-meter words
during their bursts (``+meter_check``), and ``top_gain_word_*`` read every
chain's GAIN word (gain, hold, blanking and steps since reset) at 44 quiet
times of the AGC-step scenario (``+gain_check``), both against the model.

The DC snapshot case needs a second window whose snapshot slot,
open - 2(N + CP) - 32 (conditioner document, DC estimate of a burst), lies
after the first burst's hold has fallen and before the second burst's hold
rises. The estimate then freezes with what the loop learned in the gap, and
a design that froze at the crossing or kept an older estimate differs from
the model. ``dv/tb/dc_snapshot.py`` reads the model's ``desc.txt``,
``agc.txt`` and ``truth.json`` before the simulation and fails the test when
a burst arrives before its window's snapshot sample or no snapshot slot lies
in such a gap.

Top-level reach
~~~~~~~~~~~~~~~

Every feature and error case of the requirements is exercised by a
top-level test that compares with the model bit for bit, except the one
below. The second column gives the tests that cover it otherwise, and the
last one what a bit-exact top-level test would need.

====================================================  ==========================================  ==============================================
Feature or error case                                 Covered by                                  What a bit-exact top-level test needs
====================================================  ==========================================  ==============================================
The 1,000-burst targets, the EVM target and 100       ``make targets`` only, with short           run time, not a model change
random back-to-back bursts                            versions in CI
====================================================  ==========================================  ==============================================

The decision of a window without a detection is exact, so a TIMEOUT's hold
fall and the commit of a window queued behind it are placed to the cycle.
Moving that decision by one cycle in a copy of the model fails
``top_timeout_dc_noise_*``, ``top_preset_after_timeout_*`` and
``top_timeout_idle_period128_*`` on ``agc_hold``, and all but the earlier
shift of the last one also on the later burst's output. It fails both
``top_preset_after_held_timeout`` tests on ``agc_hold`` alone. With idle cycles the decision is counted from the cycle that
presents the range's last sample. ``top_timeout_idle_*`` agrees with the
model bit for bit and meets the ground-truth CP bound on its third burst,
which the AGC steps three times in its preamble at a period of 64 slots.

A found window decides 35 cycles plus one per curve word that its left edge
scan reads after the pass end's beat reaches the double correlator, or 51
cycles when the divider is later (reference model README, Decision cycle).
The double correlator document gives the scan's start, rate and last 15
cycles and bounds the decision, and the model takes the pairing of curve
positions and the cycle of the first read that make the bound exact, which
the document does not name. ``top_preset_after_found_*`` queue a preset
window behind a found window whose scan reads 43 words, followed by a burst
on the preset window's chains with DC removal and the AGC on, so the commit
cycle sets the DC snapshot that the later burst loads. Both pass beat for
beat, and ``top_preset_queued_*``, whose preset commit the model now places
to the cycle as well, still pass. Moving the found window's decision by one
cycle either way in a copy of the model fails ``top_preset_after_found_rx``
on ``agc_hold`` and ``agc_gain`` at the preset window's rise, and on 8 LLR
beats and the noise variance in the report of the later burst. A window abort after the hold is exact, because
the testbench has the register port accept the write in a cycle the model
names. Idle cycles are drawn by the model, which runs the hold, the presets
and the front end in cycles.

Targets
-------

The targets are measured in simulation of the RTL on bursts from the
generator, against the floating-point model on the same bursts. Short
versions of 20 bursts run in CI (``dv/tb/targets.tests``) with every
register at its reset value. The long runs are ``make targets``, which runs
the commands of the published figures below, every register at reset. Each
chunk of bursts is one simulation that starts from reset, and every chunk
must also match the model beat for beat. A kind's default chunk in
``dv/tb/targets.py`` is the one its figure used, and the four-chain timing
run is summed over its two parts with ``targets.py sum timing_4ch``.

======================================  ==============================================================
Figure                                  Command (``python3 dv/tb/targets.py``)
======================================  ==============================================================
Timing, 0 dB, four chains               ``run timing_4ch --bursts 600 --chunk 100 --seed 3001``, then
                                        ``run timing_4ch --bursts 400 --chunk 25 --seed 3007``
Timing, -3 dB, five preambles           ``run timing_1ch_k5 --bursts 1000 --chunk 25 --seed 3001``
Integer offset and fractional error     ``run offset_1ch --bursts 1000 --chunk 25 --seed 3001``
EVM, 256-QAM, 30 dB                     ``run evm --bursts 1000 --chunk 20 --seed 3001``
Long-burst EVM                          ``run evm_long --bursts 20 --chunk 20 --seed 3001``
Timing, bursts at an opening, 0 dB,     ``run timing_4ch_open --bursts 1000 --chunk 25 --seed 3001``
four chains
Timing, bursts at an opening, -3 dB,    ``run timing_1ch_k5_open --bursts 1000 --chunk 25 --seed 3001``
five preambles
Integer offset, bursts at an opening    ``run offset_1ch_open --bursts 1000 --chunk 25 --seed 3001``
Back-to-back, 100 random bursts         ``run back_to_back --bursts 100 --seed 5001`` (both builds)
Long continuous reception               ``dv/run_tests.py --suite dv/tb/continuous_long.suite``
======================================  ==============================================================

The ``_open`` kinds repeat the timing and offset targets with each burst right
after the opening of its window. Every other window opens late, 200
positions after its start, with its burst 3 positions after the opening,
and the rest are armed just in time, with the start 4 to 100 positions
after the earliest opening T + N + CP + 64 (drawn per burst at the latest
arm time that the model allows for the offer) and the burst 3 positions
after the start. The scene has 9,000 samples of noise ahead of the first
burst. DC removal is off in these scenes only, because the arm time of an
offered window is known to the model only within 14 samples and so is its
DC snapshot, which the model can follow only where the DC loop stands
still (reference model README, ``offer``).

Every row below was measured with these commands on the RTL of commit
0075c1c, and every chunk matched the model beat for beat. The chunk sizes
no longer matter for the run time, because the model's vector generation
grows with the number of bursts (reference model README, Conditioner, hold
and front end), but they are kept to repeat the published figures.

The twin's EVM is taken on the points that the block could deliver, limited
in real numbers without rounding to the grid. The twin holds each part of Y
and H to the range of its 16-bit word, and its noise variance to the range
of the 16-bit noise word (interface document, Output streams). After
equalizing, it holds each axis of the point to the range that the
equalizer's numerator clamp leaves (equalizer and demapper document,
Arithmetic). With the denominator 1 + sum of \|H_c\|^2 / sigma_c^2 written as
a 2^e with 1 <= a < 2, that range is ±4/a, which lies between 2 and 4 on the
unit-power scale. At 30 dB only a point far off the constellation reaches
it, such as one on the bin where a DC residue lands.

====================================================================  ===============================================  ===========================
Target                                                                Result                                           Measured by
====================================================================  ===============================================  ===========================
Timing inside the CP in 99 % of bursts, 0 dB, four chains, N = 1,024  1,000 of 1,000                                   ``make targets``
The same at -3 dB, one chain, five preambles                          1,000 of 1,000                                   ``make targets``
Integer offset correct in 999 of 1,000 bursts at -3 dB, one chain     1,000 of 1,000                                   ``make targets``
Fractional RMS error within 10 % of the floating-point model          0.0247 against 0.0248 spacings                   ``make targets``
Timing, bursts at an opening, 0 dB, four chains                       1,000 of 1,000                                   ``make targets``
Timing, bursts at an opening, -3 dB, one chain, five preambles        1,000 of 1,000                                   ``make targets``
Integer offset, bursts at an opening, -3 dB, one chain                1,000 of 1,000                                   ``make targets``
EVM within 0.5 dB of the floating-point model, 30 dB, 256-QAM         -18.78 against -18.78 dB (1,000 bursts)          ``make targets`` (EVM part)
                                                                      -19.00 against -19.03 dB (90 data symbols,       ``make targets`` (EVM part)
                                                                      20 bursts)
Back-to-back bursts of differing numerology at 450 Msps               see below                                        ``make test``, ``make targets``
====================================================================  ===============================================  ===========================

The EVM runs start each chunk from reset, and their bursts lie 1,024
samples apart, closer than 2(N + CP) = 2,304. The DC estimate therefore
learns only until the first window's snapshot slot, about 770 samples after
the first sample, and stays there for the whole chunk (conditioner
document, DC estimate of a burst), which lowers the absolute EVM of the RTL
and the twin alike. The first 40 bursts give -19.20 against -19.19 dB, and
the same bursts 4,000 samples apart (``--gap 4000``) give -22.32 against
-22.31 dB. The scene's IQ imbalance, which stays uncorrected at the reset
registers (``IQ_EN`` low), lowers the absolute level by about 1.5 dB more.
The twin sees the same conditioned samples as the RTL, so the target's
comparison holds either way.

The back-to-back target is checked in CI by ``top_b2b_numerology_rx``, the
ten random bursts one CP apart of ``top_b2b_random10_*``, the S3 case
(``top_b2b_s3_rx``, eight ten-symbol bursts at N = 4,096, CP = 96), the
long-then-short pattern (``top_b2b_long_short_rx``) and the long tracking
bursts (``top_track_256_100ppm_*``), and in ``make targets`` by 100 random
bursts in both builds (``targets.py run back_to_back``) and the rest of
``dv/tb/continuous_long.suite``. Every burst is compared with the model bit
for bit, with its report in descriptor order. The core checker asserts that
the FFT output never waits while every sink has been ready and prints the
peak backlog it sees, which ``BUF_PEAK`` reads the same. The S3 case
receives every burst with a peak backlog of 7,548 samples, against the
interface's budget of 9,648 for this case and the bench's limit of 11,952
(the budget plus N/2 + 256), and the long-then-short pattern with 4,562. The 100 random
bursts of ``make targets`` (seed 5001) are all received in both builds,
timed inside their CPs, with at most six contexts in use, a peak backlog of
7,544 samples and the FFT output never waiting, and the 19 tests of the
long continuous suite pass.

Estimation bounds
-----------------

The specification sets its own bounds on acquisition and estimation, below
the targets. The reference model checks them (``dv/model/tests``), and
``dv/tb/estimation.tests`` checks the RTL against the model and the truth
with reset registers.

=============================================================  ================================================  ==========================================
Bound                                                          Result                                            Measured by
=============================================================  ================================================  ==========================================
Noiseless timing inside the CP for every table set, every      300 table sets per size, one to five pairs,       ``mchmodel.timing_sweep`` (double
size, CP from L(N)                                             margin max(4, N/256), L(N) = 32, 32, 48, 64, 96   correlator document)
The same with the reset registers at L(N) and N/4, offsets     24 fresh sets per size, all inside                model check
±34 and ±2
The same in the RTL, every size, two table sets each           8 of 8 bursts per size inside, bit-exact (1)      ``est_noiseless_n*``
CP = L(N) - 8 refused                                          invalid report at every size                      ``est_noiseless_n*``
Twin EVM within 1 dB of the known-channel EVM, 30 dB,          one chain 0.66 dB, four chains 0.82 dB            ``mchmodel.estimation evm`` (30 bursts)
N = 1,024, 3-tap, taps (146, 146, 146)
The same with the reset taps (128, 64, 32)                     one chain 1.22 dB, four chains 1.59 dB (missed)    ``mchmodel.estimation evm --reset-taps``
Mean noise variance within ±0.5 dB of the truth, -3 to 30 dB   +0.01 dB at -3, 0, 10 and 20 dB, +0.06 dB at      ``mchmodel.estimation noise`` (200 bursts
                                                               30 dB, with DC removal on and a DC offset at the  per point)
                                                               input
Four chains at 30, 22, 15 and 10 dB: mean reported noise       +0.23, -0.11, +0.10, -0.06 dB over six bursts     ``est_noise_4ch_rx``, ``est_noise_4ch_sync``
variance within ±0.5 dB of the truth
Combining weights follow the noise variances                   EVM -28.03 dB with the reported ones, -28.04      model check on the ``est_noise_4ch``
                                                               with the true ones, -20.41 with equal weights     scenario
=============================================================  ================================================  ==========================================

(1) The bursts of ``est_noiseless_n4096_cp1024_rx`` have one data symbol, so
their fine-timing shifts reach no window. ``top_n4096_cp1024_shift_*`` have
shifts of 24 to 29 samples that move their own data windows from DATA 3 on.

The known-channel equalizer takes the twin's own timing and offsets and
divides the noiseless received symbol by the transmitted one, so it also
removes the inter-carrier interference of a clock offset. The EVM bound is
therefore checked without one. The noise variance is a 16-bit word in units
of 256 LSB^2 at the FFT output. In units of 16 LSB^2 it saturated once the
noise at the ADC exceeded about 128 LSB RMS, and read -6 dB at 0 dB SNR and
-9 dB at -3 dB.

Formal proofs and planted faults
--------------------------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/README.rst``.
Every property it proves holds without a bound, at reduced sizes for the
controller, the reorder buffer and the channel estimator (its README gives the
sizes, and the sync-only last stage's drain check in two steps), except the
channel estimator's snapshot port rate, which is bounded to 20 cycles from
reset and asserted in every simulation. The older bounded tasks run only
when named. ``make mutants`` applies each row of
``dv/mutants/mutants.rst`` to a copy of the RTL and runs its test.

Coverage
--------

``make coverage`` runs the tests in Verilator with line and branch coverage
and the checkers' cover properties, merges the results of the tests that
passed, and reports them per unit. Verilator counts a line point for every
block of statements and a branch point for every arm of an ``if``, ``case``
or ``?:``, so the figures count points. Only points in ``rtl/`` are counted.
Each test starts from random register values drawn from its seed, with every
assertion on, and must pass by the rule of ``make test``.

The target fails when

* line or branch points are below 90 %,
* a cover point is not hit,
* a test fails, unless it is a known failure by the rule of ``make test``
  (which is reported, and whose coverage is not counted), or a listed test
  passes,
* a model does not build, a simulation crashes or times out, or the merge
  fails,
* the merged data has no line, branch or cover points, or a file of either
  build that holds a process has none.

A line can be left out of the figures only through
``dv/coverage/exclusions.txt``, one line each with its reason, and a rule
whose text no longer matches exactly one line fails the run. No line is left
out at present. The missed points go to ``build/coverage/missed.txt``, the
cover counts to ``covers.txt`` and the time of every build and test to
``times.txt``.

Tests and builds
~~~~~~~~~~~~~~~~

Coverage runs the tests listed in ``dv/coverage/tests.txt``. That is every
suite of ``make test`` except two parts. The ``xstart`` suite is left out,
because Verilator has no unknown values, so its tests cannot show what they
check. Of the 20-burst target runs only ``target_timing_1ch_k5_rx`` runs,
because it is the only test with five preamble pairs. The other two take
about a minute each and reach no point that the rest miss.

Each testbench is compiled once, with every bound checker, and all its tests
run on that model: two top-level models and one per unit bench. The model's
vectors of each test are written while the models compile. The C++ of the
evaluation code is compiled at ``-O1``. The cold code is compiled without
optimization, because it holds one function with a call per coverage point
(about 30,000 in a top-level model), and at ``-O1`` the C++ file that holds it
was still compiling after 15 minutes. ``python3 dv/coverage/run.py --suites
unit`` or ``--suites top`` runs one half, ``--suites all`` runs every suite,
``--merge FOLDER...`` reports the passed tests of earlier runs together, and
test names select single tests.

Cover points
~~~~~~~~~~~~

The plan's cover points are cover properties in ``mch_cover_chk``, bound to
both tops and seen at the block's ports, together with the cover properties
of the unit checkers:

=============================  =================================================================
Cover point                    Hit when
=============================  =================================================================
``cover_ok``                   a report with status OK is accepted
``cover_timeout``, ...         a report with status TIMEOUT, INVALID, LATE, ABORT or OVERFLOW
``cover_late_open``            an OK report has the late-open flag (``mch_cover_ctrl_chk``)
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
``c_bad_mid_window``           the FFT checker: a bad bit first seen after a window's first beat
``c_bad_during_pass``          the channel estimator checker: a bad window's first beat taken while a
                               channel pass runs, so that its terminator must wait (review row E2)
``c_size_change``              the FFT checker: a size change between adjacent windows
``c_store_full``               the reorder checker: a window's first beat waits on a full store
``c_walk_and_out``             the reorder checker: walk, output and write in one cycle
``c_full``                     the skid checker: both registers of a skid stage full
=============================  =================================================================

``cover_late_open`` is taken at the controller's report port, which is the
block's report port, in ``mch_cover_ctrl_chk``. ``top_late_open_*`` reach it
against the model: the testbench offers the descriptor after its arming
time, and the model accepts the late window only when its result is the same
for every arming cycle within the controller document's bounds (model
README, ``offer``). The controller's bench reaches it too, with late windows
whose decisions it drives itself (``ctrl_random`` and others).

``top_overflow_mid_window_*`` reach ``c_bad_mid_window`` and
``c_bad_during_pass`` at the top level. Four bursts at N = 4,096 run into an
output stall, the first three hold all 24 channel-store blocks, the fourth
one's full-band window waits at the FFT output, and the reader stops inside
the fourth burst's data window until the buffer overflows there. The fifth
burst's short preamble is then lost from its first sample and reaches the
channel estimator while the fourth one's channel pass runs. The test names
the outcome that the specification fixes for this stall (``+cuts=2
+first_cut=3``: the fourth and fifth bursts end with OVERFLOW and nothing
sent), and the bursts before and after them are bit-exact.
``top_b2b_overflow_dc_off_rx`` reaches both points as well, with no fixed
outcome. A coverage run of 28 of the new tests, every one named in this
plan but ``top_timeout_held_*`` and ``top_preset_alone_*``, which came later
(``python3 dv/coverage/run.py -j 2 NAMES``), passed all 28 and counted
``cover_late_open`` 4 times and ``c_bad_mid_window`` and
``c_bad_during_pass`` twice each. ``top_timeout_held_*`` were then run on
the same Verilator models and passed.

The same checker asserts that every accepted report carries the tag of the
oldest accepted descriptor that has no report yet, which is the top-level
form of the controller's order proof.

Results
~~~~~~~

=======================================  =======================  =======================  ============
Run                                      Line points              Branch points            Cover points
=======================================  =======================  =======================  ============
``make coverage``                        3,274 of 3,290 (99.5 %)  1,865 of 1,874 (99.5 %)  37 of 37
=======================================  =======================  =======================  ============

The run took 481 s at ``-j 8`` in ``.ci/run`` from a clean clone, and all
410 of its tests passed.

Five constant tables written as ``case`` statements (``mch_derot_sin``,
``mch_trig_rom``, ``mch_track_sine``, ``mch_cdet_recip`` and
``mch_eqdm_seed``) held 2,125 of the line points in an earlier run, when
the logic alone reached 1,041 of its 1,054 line points (98.8 %). A run of every suite of
``make test`` (``--suites all``) gave the same line and branch figures in
that earlier run, so the tests left out reached nothing more.

An earlier run took 27 minutes at ``-j 2`` on an 8-core machine that other work kept
at a load average of 20 to 45. It used 2,240 CPU seconds: 1,337 to build the
models (about 360 each for the two top-level ones), 441 for the model's
vectors and 462 for the simulations. On an idle 8-core machine at the
default ``-j $(nproc)`` that comes to about 6 minutes (an estimate from
these CPU times, not a measurement), of which the first two or three are the
top-level builds.

Three checks needed changes to run under Verilator: the RAM wrapper's
bench filled 48-bit words with a part-select past their top, which left
Verilator's upper storage bits set; the preset-hold test chose a preset word
that the loop can reach from Verilator's idle noise; and the skid checker's
reset check fired at the first edge from a random start.
