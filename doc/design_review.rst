Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. They worked concrete
cases through it and reported only faults they could show. A second review
of the plan added cases S1 to S6, a review of the amendments after the
first build added cases A1 to A6, and a review of the changes for continuous
reception added cases C1 to C9. Later changes between units were reviewed
the same way: the record store (D1 to D11), the second grid-store bank (E1
to E3), the interpolated pilot update (F1, F2), the registered channel-store
requests (G1 to G5), the channel estimator's input skid (H1 to H4), the
pipelined channel store (I1 to I5), the detection hold under AGC steps
(J1 to J6), the DC estimate of a burst (K1 to K6) and the window's reach
(L1 to L4). Each
row gives the failing case, its severity, the fix, and the test or run that
covers it. A row whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The edge search was capped at CP. M ramps over about 3N/4, so S is
       about 2N wide and the x and y crossings lie about 480 and 420 samples
       from the peak at N = 1,024 (130 and 110 at N = 256, CP = 64). Timing
       degenerated to the peak minus the back-off.
     - high
     - Span register up to N/2 + CP, curve RAM of 8,192 positions, right
       edge found while streaming, left edge by a bounded backward scan.
     - ``dcor_span_n1024``, ``dcor_span_bound``, ``dcor_shiftword_cp1024``
   * - R2
     - The short and full-band preamble estimates were combined without the
       integer offset's phase between their windows. At N = 1,024, CP = 128,
       g = 1 the grid bins cancel.
     - high
     - Rotate the short preamble's estimate by the integer offset's phase
       over N + CP samples before combining. The sign is settled by S2.
     - ``chest_rot_*`` (odd g of both signs, CP = N/16 and CP = 200)
   * - R3
     - One channel store per chain was shared by consecutive bursts. A burst
       at N = 4,096 followed by one at N = 256 overwrote the estimate while
       the first burst's last output pass still used it.
     - high
     - The channel store is allocated by size in blocks of 512 bins, taken
       in ring order and freed in burst order, and the per-burst state is
       kept per context. A full-band preamble waits only while too few
       blocks are free.
     - ``chest_bank_handover``, ``chest_bank_long_short``,
       ``chest_bank_long_three_short``, ``top_back_to_back_rx``,
       ``top_back_to_back_sync``
   * - R4
     - AGC hold started at detection, after the first data symbol at
       N = 1,024 with W = 2,048, and ended about 3,000 samples after the
       burst, so the next terminal's preamble ran at the wrong gain.
     - high
     - Hold from the first coarse crossing of the last pass (or window open
       with a preset) until the burst's last sample is written. Holds are
       ORed and steps inside any window are flagged.
     - ``ctrl_hold``, ``top_agc_loop_rx``, ``top_agc_preset_sync``,
       ``bbuf_agc``
   * - R5
     - Frequency smoothing on an estimate that still carries the timing
       ramp. A window 64 samples into the CP at N = 1,024 turns the phase
       22.5 degrees per bin, and a 5-tap smoother loses 10 % of H.
     - medium
     - Measure the ramp on the full-band LS in a first sweep, remove exactly
       that ramp before smoothing and restore it after, so H stays
       referenced to the full-band window. The ramp's sign follows from the
       FFT's convention.
     - ``chest_truth_*`` (H against the true channel within 1 %, windows
       in the middle of the CP, three samples earlier and four later)
   * - R6
     - Overlapping passes. At N = 256, CP = 32, S = 2 the passes are 576
       apart but a window of 2,048 keeps four passes live.
     - medium
     - Descriptor rule W + 2 * span <= S * (N + CP) for K > 1, else INVALID.
     - ``ctrl_invalid`` (every descriptor rule)
   * - R7
     - The pilot phase was assumed ready when the symbol was written. With
       the last pilot as the last bin out, the output pass started about 25
       cycles late and the FFT stalled 25 cycles per symbol.
     - high
     - The output pass starts at once, the corrected data waits in a short
       FIFO, and the bank is free N + 8 cycles after its write.
     - ``top_last_pilot_rx``
   * - R8
     - Overflow was checked only at a window's first sample. A mid-window
       stall of 4,400 cycles at N = 4,096 let the rest of the window be
       overwritten and sent as good LLRs.
     - high
     - Check every cycle against the reader's next address, tag a damaged
       window bad and drop it, end the burst at its last good symbol. The
       FFT carries a bad or last bit raised anywhere in a window.
     - ``bbuf_overflow``, ``fft_bad_mid_window``, ``top_stall_overflow_rx``,
       ``top_stall_overflow_sync``
   * - R9
     - A late window with K >= 2 left positions before the late opening
       unwritten in pass 0, so later passes accumulated onto stale data.
     - medium
     - Pass 0 counts every position, with zero where the window opened late
       (masked on read rather than written).
     - ``dcor_late_k2``, ``dcor_k2_accum``
   * - R10
     - Arming had no free-slot check, and four slots ran out after a
       4,096-point burst followed by short bursts.
     - medium
     - Arming waits for a free slot. S4 sets the count to sixteen.
     - ``ctrl_queue`` (every slot in use)
   * - R11
     - The second-correlation delay needed 1.5 accesses per clock on a
       single-port macro.
     - medium
     - A shift word {M(d - CP/2), M(d - CP)}, CP/2 deep, read-modify-written
       once per sample.
     - ``dcor_shiftword_cp16``, ``dcor_shiftword_cp1024``
   * - R12
     - Warm-up was short by CP, and running sums cleared over a delay RAM
       that still held old data.
     - medium
     - Warm-up N + CP plus the pipeline delay, sums cleared at
       reconfiguration, subtracted terms gated until their taps are
       rewritten.
     - every ``dcor_*`` test (random initial state, metric checked from the
       first beat), ``dcor_abort_rearm``, ``dcor_reset_rearm``
   * - R13
     - The table-set size was understated.
     - low
     - About 53 kbit per set with 19-wide v words.
     - no test needed (documentation)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - At N = 256, CP = 32 with short bursts every 1,472 samples, a burst's
       fine-timing shift, slips and residual frequency arrive while later
       bursts are being read, and two parity banks of tracking state let
       burst 2 share burst 0's residual frequency.
     - high
     - Tracking state per context slot. Every shift, slip and frequency
       correction carries its context, and the reader and derotator discard
       a correction for a burst they are no longer reading.
     - ``bbuf_shifts`` (shifts reach only their own burst and are discarded
       for a finished one), ``track_exact_shift_slip``
   * - S2
     - The plan rotated the short preamble's estimate by exp(-j theta) with
       theta = 2 pi 4g (N + CP)/N, where exp(+j theta) aligns it with the
       full-band window. CP = N/8 and N/4 hide the error. At N = 1,024,
       CP = 64, g = 1 it is pi.
     - high
     - Rotate by exp(+j theta), derived in the channel estimator document.
     - ``chest_rot_*`` (odd g of both signs at CP = N/16 and CP = 200)
   * - S3
     - At N = 4,096, CP = 64, W = 2,048, back-to-back bursts of ten symbols
       grow the backlog by 1,680 samples per burst through the channel-pass
       pause, and the fifth burst overflows with the sink always ready.
     - high
     - A third reorder bank, so data symbols are written during the channel
       pass and the output catches up while the next burst's preambles pass.
       The budget is worked in the reorder document. Still open: tracking
       reduces the pilots of data symbols 0 and 1 against snapshots that the
       channel pass builds, so these two symbols still wait at the FFT
       output for the pass, and the backlog still grows by about N/2 + 256
       samples per burst in the case above. A1 closes it: symbols 0 and 1
       now wait in the reorder buffer, not at the FFT output.
     - ``reo_budget_256``, ``reo_budget_512``, ``reo_budget_4096`` for the
       reorder alone, ``top_b2b_s3`` for the whole chain (A1).
   * - S4
     - Eight contexts are too few when short bursts (N = 256, every 1,472
       samples) follow a long one whose slot is held until about 36,500.
       The eighth short burst cannot be armed although the buffer holds its
       samples.
     - medium
     - Sixteen context slots. At the case's numbers fourteen slots are in
       use when the long burst's report leaves, and the buffer caps the need
       at about sixteen. The controller works for up to 64 slots.
     - controller testbench, ``ctrl_queue``, and the analysis in the
       controller document
   * - S5
     - A 4,096-point burst armed right after a short 256-point window has
       detector output only from arming plus warm-up, so the curve holds
       zeros before the true left crossing and the timing is at least 344
       samples late.
     - high
     - Record the metric from the first sample after arming, because the
       gated running sums already treat earlier samples as zero.
     - ``dcor_s5_late_arm``
   * - S6
     - With per-sample energy normalisation the timing midpoint moves by 70
       samples between a burst after silence and one after another burst at
       N = 1,024, CP = 32, so no back-off keeps both inside the CP.
     - high
     - The detector divides by 2 EH, where EH is the energy of the last
       N/2 samples, and zeroes a beat whose EF exceeds 2.75 EH. Within
       N/2 + CP of the peak the window of EH holds the burst alone, so the
       curve has one shape whatever precedes the burst, up to the level
       step that the interface document supports (midpoints -35 and 29
       samples after the peak with EF alone). The same curve serves the
       threshold.
     - ``dcor_s6_silence``, ``dcor_s6_preceded``

Review of the amendments
------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Symbol j left the FFT only 32 cycles after the channel estimator
       took symbol j - 2's last bin, so the FFT idled about 84 cycles every
       second symbol, about N + 42 cycles per data symbol. At N = 256,
       CP = 32 a long burst overflowed after about 1,500 symbols with
       every sink ready, and ten-symbol bursts at N = 4,096, CP = 64 still
       grew the backlog. Symbols 0 and 1 also waited for the channel pass
       (S3).
     - high
     - Every data symbol is written into the reorder buffer as it leaves
       the FFT. Tracking walks its pilot lattice out of the buffer once
       the snapshot-done pulse for the symbol has come, and the output
       pass starts when the estimate is ready. The reorder store is 48
       blocks of 256 bins allocated by size. The bin pipeline costs N + 2
       cycles per symbol at most, and the budget in the interface
       specification is redone for every size.
     - ``top_b2b_s3`` (eight bursts or more), ``top_b2b_long_256``
       (2,000 data symbols at CP = 16), ``reo_fast``,
       ``reo_budget_*``, the core checker's no-wait assertion
   * - A2
     - The channel estimate was restored to the data windows' position
       while tracking still pre-rotated each symbol by its shift from the
       full-band window. At N = 1,024, CP = 128 a 2-sample shift left a
       residual ramp of 0.78 cycle across the band and a false drift.
     - high
     - The channel estimator removes and restores the same measured
       full-band ramp, and tracking's per-window shift carries every
       shift.
     - ``chest_truth_*``, ``track_exact_shift_slip``
   * - A3
     - A (N = 4,096, CP = 512, one pair, one data symbol) then B1 and B2
       (N = 256, CP = 32, the same), one CP apart, repeated: B2's
       full-band preamble waited about 3,125 cycles for A's channel-store
       bank, and the buffer overflowed within about ten groups. A third
       bank by burst number alone moves the fault to groups of one long
       and three short bursts.
     - high
     - The channel store becomes 24 blocks of 512 bins per chain (three
       banks' worth), and a burst takes max(1, N/512) consecutive blocks
       at its full-band preamble. Tracking's snapshot store is keyed by
       the burst's first block. The budget bounds the blocks in use at 21
       of 24.
     - ``top_b2b_long_short`` (twelve groups or more), ``chest_bank_long_short``,
       ``chest_bank_long_three_short``
   * - A4
     - N = 256, CP = 32, one pair, one data symbol, W = 64, a burst every
       896 samples: during an output stall all sixteen context slots
       were taken after about 8,000 cycles while the backlog was 7,500 of
       16,384, and the next burst got a late report.
     - medium
     - 32 context slots and a report queue to match. Every unit sizes its
       per-context state from the context count parameter. Open: with the
       48-symbol reorder store a long stall of short bursts needs about 77
       slots, so the slots run out before the buffer and the next windows
       open late or get LATE reports (controller document, "Number of
       contexts").
     - ``ctrl_queue``, ``top_b2b_slots``
   * - A5
     - Tracking counted its 32-cycle snapshot lag from its own output
       handshake, which now meets a skid stage. A 400-cycle sink stall let
       symbol j's last pilot be reduced against symbol j - 2's snapshot,
       and the late snapshot write could meet tracking's read on the
       single-port RAM.
     - medium
     - The channel estimator sends a registered snapshot-done pulse after
       the last snapshot write of a symbol, and tracking starts the
       symbol's walk only after it. No fixed lag is assumed. The
       estimator sends at most one snapshot write in any two cycles, and a
       walk read waits for a cycle without a write.
     - ``track_exact_snap_ahead`` (snapshot per symbol under a stalled
       sink), ``track_snap_stall``, the track checker's entry-ownership
       assertions
   * - A6
     - With feedback at a fixed window the reader waits for a correction,
       but tracking sent nothing when nothing changed, so the reader would
       hang.
     - gap
     - Tracking sends exactly one correction record per symbol, a null one
       when nothing changes. An abort or overflow drops the burst's
       outstanding records.
     - ``bbuf_shifts``, ``top_b2b_long_256`` (slips in a long burst)

Review of the changes for continuous reception
----------------------------------------------

The changes for continuous back-to-back reception (no wait at the FFT
output, a channel store and reorder store allocated by size, registered
unit boundaries, and corrections that act at a fixed window) were reviewed
from their specification text by a reviewer who had no part in them. The
review of the fixed-window corrections arrived after their first RTL had
been written, and its findings (C1, C2) were fixed in the specification and
the RTL before the change was merged. The other changes were reviewed
before their RTL. C3 was found while the long-burst cases were built with the
bit-true model, which follows the tracking document.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The burst buffer fixes window D + 1 only once the FULL window's
       correction record is held, but the channel estimator pulsed
       ``chest_fine_valid`` only when the windows shift. At N = 4,096,
       CP = 64 with eight data symbols and a fine timing within
       ``FINE_THRESH``, window D + 1 (DATA D - 1) waits for a record that
       never comes, the overflow check fires about 16,000 samples later, and the
       burst ends OVERFLOW with two symbols although every sink is ready.
     - high
     - The FULL record is the channel estimator's result pulse, sent once
       per channel pass, with a zero shift when the windows do not move.
     - ``top_b2b_s3_rx``, ``top_b2b_s3_sync`` (every burst has eight data
       symbols at N = 4,096)
   * - C2
     - The slip loop measured the window error against the FULL window, so
       it counted the fine-timing shift as an error. At N = 1,024,
       CP = 128 (D = 7) a fine shift of -3 reaches data symbol 6, and slips
       requested at symbols 6, 13 and 20 move the windows back by data
       symbol 27, with three slips reported and no clock offset.
     - medium
     - Tracking latches the shift of data symbol D - 1, which is exactly
       the applied fine shift, and measures the window error and the slip
       hold against the rest. The pre-rotation keeps using the whole shift.
     - The bit-true model follows the fix, so every long-burst test
       (``top_b2b_long_256_*``, ``top_track_*``) checks it bit for bit.
       A dedicated case with a fine shift and no clock offset is not
       written.
   * - C3
     - The drift estimate follows a clock offset with a first-order filter,
       so it lags a drift of v per symbol by about v (2^kt + 2), and the
       half-band phase difference wraps at a residual of N / U samples. At
       N = 1,024, CP = 128, U = 800 and 20 ppm with the reset kt = 6 the
       lag is 1.5 samples against 1.28: the slope wraps near data symbol
       100 and the drift estimate then runs the wrong way. At N = 256,
       -100 ppm the slope wraps near symbol 60 before any slip.
     - high
     - The drift loop is second order: it also tracks the drift rate
       (gain shift kv in ``TRK_LOOP[15:12]``), so a constant clock offset
       leaves no lag once the loop has settled. With the reset gains
       (kt = 3, kv = 5) the residual peaks at about 4.3 v, and the tracking
       document states the range 4.3 eps (N + CP) < N / U. The lag also
       biased the CPE and slope over a frequency-selective channel, which
       the pilot update folded into H, so long bursts lost EVM before any
       wrap.
     - Every ``top_track_*`` case runs at the reset registers, bit-exact
       with the model. The model check
       ``check_long_burst_evm_holds_at_reset_registers`` (90 symbols at
       20 ppm) failed at the old reset kt = 6 (-0.3 dB) and passes now.
   * - C4
     - With feedback at a fixed window the reader can wait for a record,
       which the budget's "the reader is never held" leaves out. A data
       record arrives in time only while the output lag L of symbol j - 2
       stays within D N - 4,286 - 2 ceil(N/Df), which is 770 cycles at
       N = 256, and the budget's 2,000-symbol case at CP = 16 lets L reach
       about 820 when every unit idles four cycles per symbol.
     - low
     - The idle budget is two cycles per symbol for the whole chain, which
       keeps that burst's lag at 662 cycles. The budget states when the
       reader can wait and bounds the wait. A wait is safe in any case,
       because the FFT drains meanwhile and the reader then runs at the
       output rate, still below N + CP.
     - ``top_b2b_long_256_rx``, ``top_b2b_long_256_sync``
   * - C5
     - The long-then-short case was worked with W = 2,048 for every burst,
       but windows are served one at a time. B2, one CP after B1, is armed
       only after B1's decision and opens about 1,800 samples after its
       start, past its true position.
     - low
     - The short bursts of that case need W + 1.5 span + 662 <= 896, about
       W <= 230 at the default span. The peak backlog of the case is the
       long burst's and does not change.
     - ``top_b2b_long_short_*`` (W = 16, ``SPAN`` = 128)
   * - C6
     - A channel pass and an earlier burst's output pass both write pilot
       snapshots, against a limit of one write per two cycles. X at
       N = 4,096 in its last output pass (0.125 writes per cycle) and Y at
       N = 256, U = 254 in its channel pass (0.45 per cycle) need about 21
       cycles more than the limit allows, so either Y's pass or X's
       snapshot-done pulse misses its stated bound.
     - low
     - Neither writer waits. Tracking's snapshot store takes every write
       11 cycles after it arrives, at any rate the channel estimator sends,
       and the pilot walk skips the cycles in which a write lands.
     - ``track_exact_snap_busy``, ``track_busy_store``, ``chest_*``
   * - C7
     - The budget allowed every unit after the FFT four idle cycles per
       symbol. Four units that idle at different points of a symbol take
       N + 16 cycles, which equals the smallest CP, so a long burst at
       CP = 16 would never pay back its backlog.
     - low
     - Two idle cycles per symbol for the whole chain after the FFT. The
       channel-store bound is 9,299 bins in the budget and here.
     - ``top_b2b_long_256_*``
   * - C8
     - Under a long output stall the reorder store takes every data symbol,
       so the FFT keeps running and the reader keeps up, while no report
       can leave. At N = 256, CP = 32, one pair and one data symbol every
       896 samples, a stall of 40,000 cycles takes all 32 slots after about
       25 bursts, with the FFT still running. Later windows are
       not armed and are reported LATE, no burst gets an OVERFLOW report,
       and bursts are lost to the slot count while the buffer is nearly
       empty, which the slot count was chosen to avoid.
     - medium
     - The count of slots first covered the buffer, the FFT and three
       reorder symbols. Every burst past its FULL window also holds a
       channel-store block (D2), so during the stall at most 24 bursts have
       data in the store, and with 32 slots the slots still ran out before
       the buffer overflowed. The record store raised the count to 56,
       which covers the 54 bursts that can be in flight.
     - ``top_b2b_overflow_rx``, ``top_b2b_overflow_sync`` (accept OVERFLOW
       or LATE for the lost bursts)
   * - C9
     - Worked without a fault: abort and overflow while the reader waits
       for a record, records past the burst's end, context slots reused
       after a report, an output stall during a wait, a clamped fine shift,
       the 4-bit epoch, reset, the correction delay D = 20, 11, 7, 4 and 3
       (later raised to 5 and 4 at N = 2,048 and 4,096 for the longer
       channel pass),
       the three worked cases of the budget, the queued-work bound and the
       reorder store, the channel-store bound of 9,573 bins, snapshot entry
       ownership across the ring's wrap, the grid store's loan, bad records
       in walk order, and reset in mid-walk.
     - none
     - none needed
     - ``top_b2b_abort_slip_*``, ``top_b2b_overflow_slip_*`` and
       ``top_b2b_overflow_*`` for the abort and overflow cases

Review of the record store
--------------------------

The record store (controller document, Record store), which moves the
context records from flops into a RAM with one read port and gives every
unit its own copy of the fields it uses, was reviewed from its specification
text by a reviewer who had no part in it, before its RTL was written. The
specification was then fixed as the table says.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The read port's bound was wrong: 11 + 1 + 3 = 15 cycles by the
       section's own words, not 14, and a write can block more than one
       grant. A request raised in cycle r with the other 11 readers ahead
       of it meets a counted TIMEOUT decision in r, a capture in r + 1
       and, after an INVALID commit in r + 7, a capture in r + 8. The
       eleven grants take r + 2 to r + 13, the request is granted in
       r + 14 and its data arrives in r + 17, or r + 18 from a registered
       take event. Captures come every 7 cycles, not every 6.
     - low
     - With seven readers (D4, D6, D9) the bound is six grants plus at
       most three write cycles: granted by r + 9, data by r + 12, 13
       cycles after a client's take event. The checker asserts it.
     - ctrl ``rec_arb_worst``, and the record port assertions of
       ``mch_ctrl_chk`` in every test that contains the controller
   * - D2
     - 80 slots counted bursts that cannot be in flight. Every burst past
       its FULL window holds at least one of the channel store's 24
       blocks until its last output pass ends, so during an output stall
       the 25th FULL window waits at the FFT output and the reorder store
       never holds data of more than 24 bursts. One more burst can wait
       in the channel estimator for its terminator. The count is
       21 + 7 + 25 + 1 + 1 - 1 = 54, not 77, and the case of C8 cannot
       happen as written.
     - medium
     - ``MCH_CTX_NUM`` = 56 and ``MCH_CTX_W`` = 6. The report's ``ctx``
       field stays [30:25]. The controller document gives the count from
       the channel store's block count and says it must be worked again
       when the channel store changes. C8 is corrected.
     - ``top_b2b_slots_stall_rx`` (stall just short of overflow, no LATE
       report, slot mark at most 54), ``top_b2b_overflow_stall_rx`` (just
       past it, OVERFLOW and no LATE), ``top_b2b_overflow_rx``
   * - D3
     - The units keep per-slot state, not per-burst copies: the channel
       estimator about 100 bits per slot, tracking about 135 and the
       reorder buffer g. At 80 slots that is about 8,000 and 10,800 bits
       of flops with 80-way multiplexers, and single arrays pass the
       4,096-bit limit on register arrays.
     - medium
     - The slot count is 56 (D2). The channel estimator's output-pass
       state is indexed by the burst's channel-store base block, 24
       entries, the largest array 24 x 80 bits. Tracking's and the reorder
       buffer's per-slot state is still indexed by slot, every array under
       4,096 bits at 56 slots (the largest 56 x 16 bits).
     - ``chest_*`` unit tests. The synthesis of ``mch_chest`` and
       ``mch_track`` at 56 slots has not been run.
   * - D4
     - The fractional estimator's result must leave exactly 33 cycles
       after ``frac_in_valid``, and its pre-compensation needs the record
       by about cycle 9, but under load the record came at cycle 17 or 18.
     - low
     - The double correlator keeps the estimator's fields from its own
       read at arming and passes them with the decision
       (``dcor_dec_cfg``). The estimator reads no record and keeps its
       latency.
     - ``dcor_*`` unit tests (exact estimator latency), with
       ``dcor_k2_slow_record`` and ``dcor_abort_slow_record`` granting the
       port in about one cycle of three, every top-level test
   * - D5
     - Tracking's pilot walk of data symbol 0 needs U, Df, P and the table
       set before the symbol's first output bin, so a request raised at
       that bin leaves the walk waiting for fields never asked for, or
       using the copy of the slot's previous burst.
     - medium
     - Tracking takes the burst when its pilot walk first shows a record of
       the burst, the walk waits for the fields, and the copy is dropped
       after the walk of the burst's last or bad record, so a reused slot
       is read afresh (tracking document).
     - ``track_exact_same_slot`` (four bursts in one slot with different
       U, Df and P), ``track_exact_same_slot_slow`` (the port granting
       rarely)
   * - D6
     - The budget left out the per-burst record waits: the job reached the
       burst buffer up to about 38 cycles after the decision, the
       derotator held each burst's first beat up to 18 cycles and the last
       stage its first data bin up to 18 cycles, which breaks e <= 2 for a
       burst's first data symbol.
     - low
     - The job load reads the whole record and passes the burst buffer's
       and the derotator's fields with the job. The derotator takes them
       at the job handshake and keeps two copies. The channel estimator
       passes the modulation, LLR_SCALE and chain mask to the last stage
       with its output. No record wait falls on the stream, and the job
       reaches the burst buffer at most 15 cycles after the decision,
       inside the detection budget's 192.
     - ``top_b2b_*``, the core checker's FFT-wait assertion, the
       ``derot_*`` unit tests (job before or after the burst's end)
   * - D7
     - The hold's end time at the decision needs N, CP and ndata, which
       were neither kept in flops nor read by the controller's readers.
     - low
     - They come from registers of the arming pipeline for the one open
       window, as the RTL already did. The controller document says so.
     - ctrl ``hold`` with the unit readers loading the port
   * - D8
     - The cost named fakeram7_256x256 and fakeram7_128x64 macros, which
       the RAM wrapper, the synthesis libraries and the layout config do
       not have.
     - low
     - The wrapper tiles both RAMs from fakeram7_256x32, 24 + 4 macros.
     - ``make synth UNIT=mch_ctrl``
   * - D9
     - The reorder buffer was listed as a reader, but it uses no record
       field, and a request at its first beat would hold the FFT output.
     - low
     - The reorder buffer reads no record.
     - the core checker's FFT-wait assertion
   * - D10
     - The tracking document still carried a stale correction-record
       table with a 4-bit ``track_cor_ctx`` ahead of the correct one.
     - low
     - The stale table is deleted.
     - none needed
   * - D11
     - Worked without a fault: slot reuse with every way a burst can end,
       a read meeting its own slot's write, starvation of the
       controller's readers, reset in mid-read, the acquisition warm-up,
       the no-wait rule at the FFT output, the budgets with the per-burst
       waits, the register fields and the queue sizes.
     - none
     - none needed
     - ``top_b2b_abort_slip_*``, ``top_b2b_overflow_*``, ctrl ``abort``,
       ``reset``, ``errspan``

Review of the second grid-store bank
------------------------------------

The long-then-short test showed the FFT output waiting for the integer
offset search, whose single grid store the channel pass keeps through its
second sweep, past the next burst's short preamble. The second bank was
reviewed from its specification text, by a reviewer who had no part in it,
before its RTL was committed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The integer offset document gave its own figure for the time the
       estimator keeps a bank (about N + 120 cycles), beside P = N + 160
       of the interface budget and N + 137 measured. A reader checking
       that the next short preamble comes before the release gets a
       different margin from each.
     - low
     - The integer offset document refers to P.
     - ``chest_*`` (they measure P)
   * - E2
     - Without the wait for the grid store, a bad window of burst B (cut
       by an abort or an overflow) reaches the channel estimator while
       burst A's channel pass still runs. The estimator counted only the
       bursts whose pass had ended, so B's terminator overtook A's output,
       against the rule of the estimator's "Bad windows" section.
     - high
     - The terminator also waits while a burst is in its channel pass.
       The specification already required it.
     - ``chest_agc_and_bad_windows`` (a bad short preamble within P of the
       previous full-band window; it fails without the fix), and at the top
       level ``top_overflow_mid_window_rx`` and
       ``top_overflow_mid_window_sync``, where an overflow rather than an
       abort loses B's short preamble (cover point ``c_bad_during_pass``).
   * - E3
     - No test took the bank choice after a good short preamble whose
       full-band window is not lent (the full-band window ends its burst
       after an abort or an overflow). A design that chose the bank
       otherwise would pass every test.
     - medium
     - none needed in the specification
     - ``top_b2b_abort_preamble_rx``, ``top_b2b_abort_preamble_sync``
       (an abort while a short preamble is read, every other burst
       bit-exact). A design that also lends the bank of a full-band window
       that ends its burst hangs there, and the checker's single-loan
       assertion fires.

Review of the interpolated pilot update
---------------------------------------

The interpolated pilot update and its hold queue in the channel estimator's
output pass were reviewed from their specification text, before their RTL,
by a reviewer who had no part in them. The review also checked the queue
depth and the release rules, an output stall with the queue full, the
interpolation's range, the channel store's read-modify-write across the
queue, block freeing between bursts, the snapshot timing and the budget's
channel-store bound, and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A bad ``chest_cy`` beat or a terminator could overtake held beats.
       At N = 256, Df = 32 a data symbol followed at once by its burst's
       terminating window leaves up to 44 beats of its last pilot segment
       in the hold queue and the release stages. A bad beat on a direct
       path leaves ``chest_out`` before them, so the terminator is not
       last and tlast comes early. The same holds for a later burst's
       terminator if a burst's output counts as ended where its beats are
       taken.
     - high
     - Every ``chest_cy`` beat and every terminator goes through the hold
       queue in order and is released at once when bad, and a burst's
       output ends when its last beat has left ``chest_out``.
     - ``chest_hold_bad_data_df32`` (a bad data beat right after a good
       symbol), ``chest_hold_bad_windows_df32`` (bad SHORT and FULL
       windows during an earlier burst's output), ``top_b2b_abort_slip_*``
   * - F2
     - The Reset section did not say that the hold queue and the
       pilot-delta queue are emptied, so an implementation could release
       stale beats held at Df = 32 after a reset in mid-symbol.
     - low
     - Reset empties the hold queue, its prefetch stages and the
       pilot-delta queue.
     - ``chest_hold_reset_df32`` (reset during an output pass with beats
       held)

Review of the registered channel-store requests
-----------------------------------------------

The request registers in front of the channel store, which move the output
pass's reads, its snapshot writes and its snapshots-done notices one cycle
later, were reviewed from their specification text, before their RTL, by a
reviewer who had no part in them. The review found no data corruption,
overflow or hang. It worked through a notice taken in the first cycle of an
output stall, ``chest_cy_ready`` falling with a read in a request register,
the word's life on the RAM output with gaps on ``chest_cy``, a write-back
right behind a read, block and burst boundaries, a bad beat, a terminator or
an abort right after a word's first bin, a reset with a request in flight,
the pass's notice meeting a data notice, the walk's wait for the notice, a
size change from 4,096 to 256 with a late write-back, and the budgets (the
window D, the steady state, L(0), the channel-store bound and the release
bound), and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The unit's bound checker still asserted a notice four cycles after
       the last bin and a snapshot write three cycles after some take.
       The first fires for every good data symbol. The second passes for a
       three-cycle and a four-cycle design alike at full rate and fires
       when ``chest_cy`` has a gap right after a snapshot bin.
     - medium
     - The notice is asserted five cycles after the last bin. The
       checker flags every take of a snapshot bin and asserts that the
       output pass's snapshot write comes exactly four cycles after it,
       in both directions.
     - ``chest_sdone_out_stall``, ``chest_hold_df32_stall``,
       ``chest_hold_df9`` and every chest unit case
   * - G2
     - The document said both that the table set addresses the PN table
       in the bin's own cycle and that the PN read is issued in the cycle
       after the take, so a bench written from it gets two answers.
     - low
     - The PN timing is given once, under the request registers (address
       in the cycle after the take, word two cycles later).
     - every chest unit case (PN word beside Hr)
   * - G3
     - The read-after-write margin counted six places in the prefetch and
       eight on the release side, against four and six in the hold-queue
       paragraph and in the checker.
     - low
     - One count (four and six, 80 beats) in both paragraphs.
     - document only
   * - G4
     - The README's known issue on the layout said tracking and the model
       must change with the register stage. Tracking relies only on the
       32-cycle notice bound, and the model has no cycle figures.
     - low
     - README known-issue item rewritten with the layout result.
     - document only
   * - G5
     - The unit bench kept the last snapshot write per parity and odd
       symbol only, so a snapshot of the next burst of the same parity
       written by its channel pass in the cycle of an earlier burst's
       notice failed the notice falsely.
     - low
     - The bench keeps the last write per burst base and odd symbol and
       compares it with the notice's base.
     - ``chest_bank_handover``, ``chest_bank_long_short``,
       ``chest_bank_long_three_short``

Review of the channel estimator's input skid
--------------------------------------------

The two-entry input skid of the channel estimator, which takes
``chest_in_ready`` from a register and lets a waiting first beat sit at the
skid's head, was reviewed from its specification text, before its RTL, by a
reviewer who had no part in it. The review found no data corruption, loss,
overflow or hang. It worked through a FULL window's first beat waiting for
blocks with two beats behind it, a window that turns bad after its first
beat, a SHORT window waiting for a terminator, g arriving while a first beat
is held, the grid-store lending with the estimator four beats behind, the
record wait, a reset and an abort with two beats held, the other consumers of
the fork, a size change from 4,096 to 256, the channel-pass budget (at most
N + 139 cycles from the take against N + 160), the lag after a wait and the
bypass with an empty skid, and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The integer offset document gave as the reason for a single lent
       bank that the estimator takes a FULL window's first beat only after
       the previous pass has released its bank. With the skid the
       estimator can take that beat, and the one behind it, while the pass
       still runs, so the stated reason was false, though the rule holds.
     - low
     - The document says the estimator uses the beat only after the
       release, and that at most four beats that left the FFT are unused by
       it, so it has used the first beat long before the integer offset
       unit takes the window's last beat.
     - ``chest_bank_handover``, the integer offset checker's lent-bank
       assertion in the top-level suite
   * - H2
     - The core document said the consumers of the FFT fork are at most
       two beats apart and the FFT waits one cycle after a consumer holds a
       first beat. With the skid the estimator can be four beats behind,
       and the FFT waits from the third cycle after the estimator takes a
       waiting first beat.
     - low
     - The fork section describes the estimator's own skid, its four-beat
       lag and the FFT's later and one cycle shorter wait.
     - document only
   * - H3
     - The port table, the checker rule and the formal property said
       ``chest_in_ready`` is high exactly while the skid holds at most one
       beat, which fails in every reset cycle, when the skid is empty and
       ready is low.
     - low
     - The port table and the property say "out of reset". The checker's
       rule samples ``rst_n`` with ready, and the proof's assertions are
       made out of reset.
     - ``a_skid_ready`` in every chest unit case and top-level test,
       ``chest.sby``
   * - H4
     - The change's description said the FFT's wait behind a waiting first
       beat becomes two beats shorter. It is one cycle shorter, because
       the two extra entries start the wait two cycles later and the
       registered ready ends it one cycle later.
     - low
     - Corrected in the core document. No budget depends on the figure.
     - document only

Review of the pipelined channel store
-------------------------------------

The channel store in six groups with registered request and read trees on
256 x 256 macros, which moves the output pass's snapshot writes three cycles
and its snapshots-done notices and output beats later, was reviewed from
its specification text, before its RTL, by a reviewer who had no part in
it. The review found no hang, overflow, stale read or lost write in the
store. It worked through a notice for the last bin of a symbol at N = 256,
CP = 16 and Df = 8 against tracking's snapshot store and walk, back-to-back
symbols at that size against the steady-state budget (184 cycles, 208 with
the bound of 32, against 256), the long-then-short pattern against the
channel-store bound (21 and 19 blocks of 24, with 472 cycles of margin
before the counts step up), read after write through the trees and across
the block hand-over, a reset or an abort with requests, reads, picks and
Hr values in flight, and the figures of the change (84 beats, 112 cycles,
56 and 400 macros and their areas), and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - The text no longer said when a bin takes its PN bit. At N = 256,
       Df = 8 and pilot offset 7 at full rate, bin 32 moves the PN address
       two cycles after bin 31 is taken, so a design that took the bit
       together with Hr, six cycles after the take, would use PN[63] for
       pilot 31 and write a wrong H back for bins 24 to 39.
     - medium
     - The bit is taken as the bin leaves the third taking stage, from the
       word its bin 32m captured there, and carried down the stages. The
       timing is stated once, under the output pass timing.
     - ``chest_pn_edge_df8`` (pilots at bins 32m + 29 to 32m + 31 at full
       rate), ``chest_hold_df9``
   * - I2
     - The Hr-queue example stalled ``chest_out`` at Df = 8 and said two
       beats wait in the queue during the stall, but the taking stages move
       until the hold queue is full, so they do not.
     - low
     - The text says when the taking stages hold (hold queue full and the
       last taking stage unable to move), and the example uses the
       400-cycle stall at Df = 32 with the queue full.
     - ``chest_hold_df32_stall``
   * - I3
     - The bound checker still asserted the snapshot write four cycles and
       the notice five cycles after the take, so both would fire on the
       first symbol, and the output-pass proof was set up for six taking
       stages.
     - low
     - The Tests section states seven and eight cycles. The checker asserts
       them, the proof runs with ten taking stages and adds the Hr queue's
       count.
     - every chest unit case, ``outp.sby``
   * - I4
     - The text said both stores use the wrapper's wide tiling, but the
       wrapper had none and the synthesis and layout macro lists named only
       the two old macros, which would leave the 256 x 256 macro a black
       box.
     - low
     - The specification names the wrapper's tile choice and the 128-word
       block in the lower half of the address. The macro's views join the
       layout configuration, the synthesis script and the macro models.
     - ``ram_macro``, ``chest_macro_*``, ``make pnr UNIT=mch_chest``
   * - I5
     - The interface's worked cases counted the channel store in units of
       256 bins (32 blocks for two bursts, 31 and 30 free blocks), though
       it has 24 blocks of 512 bins.
     - low
     - Restated as 16 blocks held, 15 and 14 free, and 294 cycles early.
     - document only

Review of the detection hold
----------------------------

The change compensates the loop's gain steps in the coarse detector's input
instead of blanking them (coarse detector document, Gain compensation, and
conditioner document, Offset).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - The reference was the offset at the arming. A window armed at the
       decision of a loud burst that held the loop keeps that burst's gain
       while the loop climbs back by tens of dB before the next burst. The
       compensated burst then falls under the absolute energy floor and
       times out (a 0 dB burst after 30 dB of recovery gave no beat above
       the floor). The other way round, a DC residual scaled up by a loop
       that stepped down since the arming can pass the floor.
     - high
     - The reference is taken again at the relatch sample, the first
       sample at or after O - (3N + 3CP) / 2, just ahead of everything that
       pass 0 reads. Steps between the arming and that sample no longer
       count. A loop that is still moving inside the window's own reach is
       compensated as before, which the floor sees on the compensated
       scale.
     - ``dcor_comp_steps`` (steps before and after the relatch sample).
       In the model, an N = 256, CP = 16 burst at 40 dB SNR, after the loop
       raised the gain by 62 to 73 codes between the arming and the burst,
       timed out at all 8 positions without the relatch and is found inside
       the CP with it.
       The reviewer's own scene was not run again.
   * - J2
     - The offset moved at n = L, five slots before the new word reaches the
       samples when L equals the front end's latency, and the settle
       samples, no longer blanked, carry the front end's ramp. Three -2 dB
       steps at N = 256, CP = 16, P = 32 put a noiseless burst at the start
       of the CP, and one -8 dB step late in the preamble
       (``cond_agc_n256_q3_8db``) was decided there too.
     - high
     - A step up moves the offset at the start of its blanking and a step
       down after it, so a settle sample is never compensated above the
       settled level. ``cond_agc_n256_q3_8db`` is decided at 16, and six
       -2 dB steps at CP = 16, P = 32 give 6 to 9 against 7 with the AGC
       off. With the loop stepping in almost every period of a long
       preamble (N = 4,096, CP = 56, P = 32, L + S = 40) the burst is still
       decided 16 to 24 samples ahead of its CP, which is listed as a known
       issue.
     - ``cond_agc``, ``cond_edges`` and ``cond_long_period`` (offset in every
       beat), the conditioner checker's offset assertions, the top-level
       AGC cases
   * - J3
     - The reference model still blanked the detector's input and had no
       loop offset, so top-level expected values followed the old rule.
     - high
     - The model takes the conditioner's unblanked output and offset and
       compensates in its coarse detector, from the documents, written by
       the verification side.
     - ``top_timeout_idle_rx`` and ``_sync`` and the top-level AGC cases
       against the model
   * - J4
     - Clearing and setting ``AGC_EN`` inside a window lets the loop move
       the offset by more than 512 codes from its reference, and the
       modular difference then flips sign.
     - low
     - None in the design. The conditioner document says that software
       changes ``AGC_EN`` only between windows, with the example.
     - document only
   * - J5
     - The figures of the first version lacked their own AGC-off baselines
       in some rows, gave one row as a single value, and left out the
       smallest legal CP at N = 4,096.
     - low
     - The detector document's table gives each scene with its baseline
       where it was run, marks the rest as not run, and adds N = 4,096,
       CP = 56 at P = 32, which fails as stated under J2.
     - document only
   * - J6
     - The README's known issue and the documents named no test of the
       compensation.
     - low
     - The known issue is rewritten, and the detector document names
       ``dcor_comp_steps``. The top-level cases with a step in each quarter
       and on one chain come from the verification side.
     - ``dcor_comp_steps``, the top-level AGC cases

Review of the DC estimate of a burst
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A window can be found for a burst whose position lies before the
       window's opening, because its curve's tail clears the threshold at
       the first position. A late window with the burst 116 positions
       before its opening left 84 preamble samples in the snapshot.
     - high
     - The snapshot time moves back by N + CP to open - 2(N + CP) - 32,
       beyond the reach of a burst's curve before the opening, but not
       before the arm time plus 32, so that the ports fix its slot. A late
       window could still bind a burst found from before its opening with
       samples up to that slot in its estimate, until the window's reach
       (L1 to L4) refused such bursts.
     - ``ctrl_dcsnap`` (snapshot time), the core checker's snapshot slot
       assertions, ``top_reach_late_k64_*``, ``_k150_*`` and ``_k300_*``
       (refused, with DC removal off because the model cannot place a late
       window's snapshot slot)
   * - K2
     - With the snapshot restored at the crossing, every sample of the
       burst before the crossing, half of the last short preamble's FFT
       window included, was corrected with the live estimate, which held
       the burst's own preambles.
     - high
     - The estimate of all chains is frozen from the slot after the
       snapshot slot until the window closes, and for a bound burst until
       its end time. The restore is gone.
     - ``cond_dc_snapshot``, ``ctrl_dcsnap``, the top-level DC cases
       against the model
   * - K3
     - A preset window's hold from its commit froze the estimate, so the
       snapshot depended on the commit cycle, which the ports fix only to
       within four cycles.
     - medium
     - The DC freeze and hold do not follow ``cond_hold``. The freeze
       starts at the snapshot slot of every window.
     - ``ctrl_dcsnap``, ``top_preset_alone_rx`` and ``_sync``
   * - K4
     - A worked case placed the crossing after the last pass's peak.
     - low
     - The worked case no longer depends on the crossing.
     - document only
   * - K5
     - A window abort after the crossing let the hold fall while the burst
       was still arriving. At N = 256, CP = 32 with one data symbol, the
       loop learned the rest of the short preamble and the whole full-band
       preamble, and the next burst one CP later took its snapshot with
       that preamble at about three quarters of its weight.
     - low
     - The DC hold of a bound burst lasts to its end time plus 1,024
       samples, after an abort or overflow as well, and does not follow
       the report.
     - ``ctrl_dcsnap`` (a report long before the end time)
   * - K6
     - A write that clears ``DC_EN`` during a burst's data clears the
       estimate at once, so the symbols after the write carry the front
       end's whole DC offset and the earlier ones none.
     - low
     - None in the design. The change takes effect in the next slot, as
       for every conditioner word, and the README lists it among the known
       issues.
     - not written

Review of the window's reach
----------------------------

The change refuses a window's peak when an edge search passes a higher
curve outside the window's reach, and gives every arming its lead from the
window's earliest opening (double correlator document, Decision and Why the
window has a reach, and controller document, Opening time). It was reviewed
before its RTL. The review also confirmed in the model that, with the
default span, no noiseless burst that the rule accepts is timed outside its
CP or begins at or before its snapshot slot, over every size at L(N), N/8
and N/4, one and five pairs, late windows and leads from 0 to 6,000, apart
from the case of L3.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A late window, or an on-time window with a lead below CP - 16, has a
       left allowance of only 16 positions. With noise the flat top of the
       curve moves its maximum by tens of positions, so a burst at the
       opening is refused. At N = 1,024, CP = 128 with the burst at the
       opening the model refused 15 % of 200 bursts at 0 dB on four
       chains, 18 % at -3 dB on one chain with five pairs and 38 % with one
       pair, and at 32 positions after the opening none, none and 4 %.
       Every refused burst was timed inside its CP without the rule.
     - high
     - Mended by the binding region (`Review of the binding region`_). A
       window now binds a burst by its decided position, whose early
       allowance a = min(CP/2, lead + 80) is CP/2 at this size for every
       lead, and a window armed late or just in time takes the older DC
       estimate.
     - ``target_timing_4ch_open_rx``, ``target_timing_1ch_k5_open_*``,
       ``target_offset_1ch_open_*``
   * - L2
     - A ``SPAN`` at or below CP + 1 left no tested position outside the
       reach. With ``SPAN`` = 128 at N = 1,024, CP = 128 a burst 300
       positions before a window of 256 was bound with a timing 337 samples
       after its CP start, and with ``SPAN`` = 16 the late window's burst
       300 positions before its opening was bound with 267 of its samples
       in the DC estimate.
     - medium
     - Both allowances are at most span - 1, and a search that finds no
       edge tests the position at its span limit as well, which then lies
       outside the reach whenever the peak sits at the window's first or
       last index.
     - ``dcor_bind_span``, ``top_reach_under_way_*`` (``SPAN`` = 64)
   * - L3
     - With K > 1 a burst one pair spacing before or after its window is
       bound through a neighbouring pair. At N = 256, CP = 32, K = 2, S = 2,
       W = 256 and start = d + 388, pass 0 sees pair 1, the curve peaks
       inside the window proper, and the burst is timed one spacing plus
       17 samples late, with 67 samples of its first pair in the DC
       estimate.
     - medium
     - Mended by the own-term check (`Review of the binding region`_),
       except where another burst's preamble fills the empty pass (M2).
     - ``top_pair_k2_k3_*`` and ``top_pair_k4_k5_*``, ``dcor_bind_pairs_k2`` to
       ``_k5``
   * - L4
     - A TIMEOUT report can now carry a peak above the threshold, which the
       interface's status list excluded.
     - low
     - The status list names the refused peak.
     - document only

Review of the binding region
----------------------------

The change decides a window from the midpoint of its edges within a binding
region, checks the first and last passes' own terms for K > 1, and gives a
window armed late or just in time an older DC estimate from checkpoints
(double correlator document, Decision, and conditioner document, DC
estimate of a burst). It was reviewed before its RTL, with the change's
decision written on the bit-true model's second correlation and geometry,
and the rule was amended as the Fix column says before the RTL was written.
With the default span the review found no noiseless burst outside its window
that the rule binds with a timing outside its CP, from 1,500 positions
before the opening to 1,500 after the window's end, at N = 256, CP = 32,
N = 1,024, CP = 128 and 256, and N = 4,096, CP = 96 and 1,024, in late
windows and with a lead of 1,000.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - With a ``SPAN`` below about N/2 the midpoint no longer shows where
       the burst lies. The peak region then starts at index 0 (g = span),
       and an edge that is not found is replaced by the span limit or by
       index 0, so the midpoint stays within span/2 of ip. At N = 1,024,
       CP = 128, ``SPAN`` = 64, W = 256, one noiseless pair 300 positions
       before the opening (lead 1,000, and a late window alike) gives
       ip = 0, Lf = 0, R = 9, pd = 4 - 31 = -27 and j = -91, which is at
       least -(64 + 64). The window is found with a timing 337 samples
       after the CP start, and 636 samples after it for a burst 600
       positions before. With ``SPAN`` = 16, bursts at O + 400 and
       O + 600, 145 and 345 positions after the end of an on-time window,
       are timed 32 and 232 samples before the CP start. In the late window the burst 600 positions before the
       opening starts at T - 535, before the checkpoint b (above T - 480),
       so the estimate also holds its samples. Over offsets of -1,500 to
       1,500 in steps of 25, bursts outside the window were bound outside
       their CP 76, 44 and 2 times with ``SPAN`` = 16, 64 and 128 at
       N = 1,024, CP = 128, and 142 down to 56 times with ``SPAN`` = 16
       to 320 at N = 4,096, CP = 1,024. The current rule binds none of
       them at these two sizes.
     - high
     - The peak allowance is g = min(CP, span - 1), and a window whose
       left scan or right search ends without crossing its edge fraction
       is refused, so the midpoint always comes from two real edges. The
       proposed guard index beyond the peak region was not taken: at
       N = 4,096, CP = 96 a noiseless curve is flat within a few percent
       over about 100 positions, and a guard would refuse a burst at the
       window's start whose maximum lies just beyond the region.
     - ``dcor_bind_far_span16``, ``dcor_bind_far_span64``,
       ``dcor_bind_sweep_span16``, ``_span64``, ``_span128``,
       ``dcor_bind_scan_zero``, ``top_reach_under_way_*``
   * - M2
     - The own-term check cannot refuse a burst one pair spacing outside
       its window when a neighbouring burst's preamble fills the other
       pass. N = 256, CP = 32, K = 2, S = 3 (Δ = 864), noiseless 256-QAM,
       W = 256, start = d - Δ - 100, and a burst A of one pair and one
       data symbol at the same level ending one CP before the burst, so
       that A's short preamble ends at d - Δ - CP. Pass 0 sees A's pair
       and pass 1 the burst's pair 0, e0 = eL = 22, j = 66 to 71, and
       the window is found with a timing 861 to 866 samples before the
       last pair's CP start. Pair 0 is taken for the last pair and pair
       1's preambles for data, under an OK report. The mirror case, with
       start = d + Δ - 100 and the next burst one CP after a burst of one
       data symbol, is found 892 to 896 samples late. The same holds at
       N = 1,024, CP = 128, S = 3, at N = 1,024, CP = 48, S = 5 (A with 3
       data symbols) and at N = 4,096, CP = 96, S = 3, whenever A has
       S - 2 data symbols. The change states that every offset of a
       whole spacing times out.
     - high
     - None. Both own terms are real preambles. The interface and double
       correlator documents state the exception with its geometry, and
       the README lists it among the known issues.
     - ``top_pair_neighbour_*`` (known failure)
   * - M3
     - Where CP/2 exceeds 80 + λ (CP above 160 in a late window), a burst
       at the opening that noise times early in its CP is refused. At
       N = 4,096, CP = 1,024, -3 dB on one chain, one pair, a late window
       (start = O - 200, W = 256) and the burst at d = O, 5 of 150 bursts
       gave TIMEOUT with j = -594 to -624, so d^ = O - 82 to O - 112,
       below O - 80. Their timing would have been 400 to 430 samples
       into the CP. With λ = 1,000 (a = 512) all 150 were found. At
       N = 1,024, CP = 256 none of 1,000 was refused, but the earliest
       d^ was d - 69, 11 positions inside the limit. The change's noisy
       sweeps used CP = 128 only, where a = CP/2 for every lead.
     - medium
     - Not mended. An early allowance of 144 with a checkpoint every 512
       sample times was tried in the model and bound noiseless bursts at
       CP = 256 that began up to 204 samples before the arming, with a
       timing past their CP, because the detector's sums count the samples
       before the arming as zero. G stays 80, where the late-window sweep
       times every bound burst inside its CP, and the README lists the
       loss at CP above 160.
     - ``mchmodel.timing_sweep --binding late,ontime`` (noiseless); the
       noisy loss is not a test
   * - M4
     - The change's figures for bursts bound in late windows are
       understated, and the reason given for G = 80 uses the wrong side of
       the CP. Noiseless bursts from d = E + 16 down to E - CP - 200 in
       steps of 3 (6 table sets, K = 1 and 5) are bound down to
       f - T = -159 at N = 4,096, CP = 1,024, -102 at N = 2,048, CP = 512,
       -84 at N = 1,024, CP = 256 and -30 at N = 1,024, CP = 128, against
       the stated -111 and -15. A snapshot at T + 32 would hold up to 191
       of the burst's samples, not 157. The claim b <= T - 224 still
       holds, 65 samples ahead. The bound d^ >= O - a needs
       a >= CP/2 - Late - 1, which is 7 at N = 4,096, CP = 1,024. The
       figure CP/2 - Early = 63 is the decision's latest position after
       d and governs the right end, so only noise justifies G.
     - low
     - The documents give the figures of the late-window sweep
       (``mchmodel.timing_sweep --binding late,ontime``), and the
       checkpoint period is 512, so the loaded estimate ends at
       T - 480 or earlier.
     - ``mchmodel.timing_sweep --binding late,ontime``
   * - M5
     - ``MCH_PASS_SPREAD`` = 2 on bit lengths is not a factor of about 4.
       It accepts S_0 = 2^20 against S_(K-1) = 2^23 - 1 (bit lengths 21
       and 23, a ratio near 8) and refuses S_0 = 2^20 - 1 against 2^22
       (20 and 23, a ratio just above 4). At -3 dB on one chain, N = 256,
       CP = 32, K = 2, 13 of 1,500 bursts sat at a difference of 2 and
       none at 3, so the margin is one step.
     - low
     - ``MCH_PASS_SPREAD`` = 3. Bit lengths that differ by at most 3 pass,
       so a ratio of 8 or less always passes and one of 16 or more is
       always refused. The documents state it in these terms.
     - ``dcor_bind_pairs_k2`` to ``_k5``, ``top_pair_k*``
   * - M6
     - The older estimate's load overrides ``cond_dc_hold``. A late window
       A bound at N = 256, CP = 32, ``SPAN`` = 64, W' = 16 decides
       about N + CP + 138 + W' + span = 506 samples after s_A, so the next
       window's s_B can lie less than 512 after s_A. Its checkpoint b_B
       then falls before s_A, and the load replaces A's frozen estimate
       in the middle of A's data, which the hold should keep to A's end
       plus 1,024.
     - low
     - As proposed: a held snapshot slot keeps its estimate and ignores the
       load.
     - ``cond_dc_old`` (unit, a held slot with the old bit)
