Core and unit boundaries
========================

The core (``mch_core``) connects every unit up to the channel estimator's
output, and both top modules put their last stage after it. We keep every
unit boundary registered: a stream between two units is registered on its
valid and on its ready, so no timing path runs from the logic of one unit
into the logic of another in the same cycle. The core does this with one
small block, the skid stage (``mch_skid``), placed on every valid/ready
stream between units. Pulses without a ready (g, go, fine shift, snapshot
writes and snapshot-done, frequency, slip, results, decisions, arming and
abort) leave their units from registers.

Skid stage
----------

A skid stage holds up to two beats. Its input ready and its output valid
are register outputs. It takes a beat whenever it has a free entry, so the
producer sees only a register, and it presents the older beat to the
consumer, so the consumer's ready, combinational or not, ends at the
stage's registers. With the consumer always ready a stream passes at one
beat per cycle with one cycle of latency.

=========================  ============================================
Port                       Meaning
=========================  ============================================
``skid_in_valid``          Producer's beat
``skid_in_ready``          The stage has a free entry (register)
``skid_in_data``           Beat payload
``skid_out_valid``         The stage holds a beat (register)
``skid_out_ready``         The consumer takes it
``skid_out_data``          Oldest beat held
=========================  ============================================

Beats leave in the order they entered, none is lost or duplicated, and the
output holds valid and data stable while it is not taken. While ``rst_n`` is
low both valids and the input ready are low, so nothing transfers, and the
first cycle after release takes a beat. The bound checker
(``dv/checkers/mch_skid_chk.sv``) asserts these rules and the occupancy,
and it is bound to every instance.

Streams
-------

=================================  ==========================================
Stream                             Stage
=================================  ==========================================
burst buffer reader to derotator   one skid stage
derotator to FFT                   one skid stage
FFT to its four consumers          fork of four skid stages (below)
reorder buffer to tracking         one skid stage
tracking to channel estimator      one skid stage
channel estimator to last stage    one skid stage
=================================  ==========================================

The controller's job stream to the burst buffer gets no stage: its valid is
a register and its ready is the reader's idle state, and a job must stay in
the controller until the reader takes it, so that an abort can still drop
it there.

The walk port between tracking and the reorder buffer has no ready. Its
request is registered in tracking and again in the reorder buffer before
the RAM address, and its answer comes from a register.

Controller to conditioner
-------------------------

The controller drives the conditioner's hold, preset and DC snapshot inputs
straight from its registers, with no stage, because the cycle of each one
is part of the conditioner's specification:

=========================  =========================  =======================================
Controller output          Conditioner input          Content
=========================  =========================  =======================================
``ctrl_hold``              ``cond_hold``              AGC hold per chain, also ``agc_hold``
``ctrl_preset_valid``      ``cond_preset_valid``      Gain preset per chain
``ctrl_preset_gain``       ``cond_preset_gain``       Preset word
``ctrl_dc_snap_valid``     ``cond_dc_snap_valid``     An armed window's snapshot time
``ctrl_dc_snap_time``      ``cond_dc_snap_time``      Snapshot time s (64 bits)
``ctrl_dc_snap_old``       ``cond_dc_snap_old``       s is the second term, load the older estimate
``ctrl_dc_close``          ``cond_dc_close``          The armed window closed
``ctrl_dc_hold``           ``cond_dc_hold``           DC hold of the bound bursts
=========================  =========================  =======================================

The controller document (DC snapshot time and hold) gives the cycles and the
conditioner document (DC estimate of a burst) what the conditioner does
with them.

Controller to acquisition
-------------------------

The arming and the window abort also go straight from the controller's
registers, to the coarse detector and the double correlator, with no stage:

=====================  =========================  =========================  ==============================
Controller output      Coarse detector input      Double correlator input    Content
=====================  =========================  =========================  ==============================
``ctrl_arm_valid``     ``cdet_arm_valid``         ``dcor_arm_valid``         A window entered ARMED
``ctrl_arm_ctx``       ``cdet_arm_ctx``           ``dcor_arm_ctx``           Its slot
``ctrl_arm_open``      ``cdet_arm_open``          ``dcor_arm_open``          Its opening (64 bits)
``ctrl_arm_late``      \-                         ``dcor_arm_late``          The window opened late
``ctrl_arm_lead``      \-                         ``dcor_arm_lead``          Its lead (12 bits)
``ctrl_abort_valid``   \-                         ``dcor_abort_valid``       A window or burst abort
``ctrl_abort_ctx``     \-                         ``dcor_abort_ctx``         The aborted slot
=====================  =========================  =========================  ==============================

The controller document (Opening time) defines the arming outputs, and the
burst buffer takes the abort as well.

FFT output fork
---------------

The FFT output goes to four consumers: the reorder buffer, the integer
offset search, the channel estimator and tracking. Each has its own skid
stage. The FFT's output register passes a beat on when all four stages have
a free entry, so ``fft_out_ready`` is the AND of four register outputs.
Each consumer then takes the beat from its own stage with its own ready,
and the consumers may be up to two beats apart. A consumer that holds a
window's first beat (the reorder buffer with a full store, the integer
offset search while the grid-store bank it is to write is lent out) fills
its stage, and the FFT waits one cycle later.

The channel estimator has a two-entry input skid of its own behind its
stage, so it can be up to four beats behind the other consumers. When it
takes a first beat that must wait (no channel-store blocks, for example),
the skid takes one more beat and its stage fills with the next two, so the
FFT waits from the third cycle after that take. Once the estimator uses the
waiting beat, the FFT moves again two cycles later. The wait is therefore
one cycle shorter than with a single stage, and the FFT never waits for the
estimator in a cycle in which it would not have waited before.

No wait at the FFT output
-------------------------

With every sink of the block ready, the FFT output must never wait. The
budget in the interface specification shows why no consumer holds in that
case. The core's bound checker (``dv/checkers/mch_core_chk.sv``) keeps a
flag that stays set while the output sink and the report sink have been
ready in every cycle since reset. While it is set, the checker asserts that
every valid FFT output beat is passed on in the cycle it is presented
(``fft_out_valid`` implies ``fft_out_ready``). It also records the peak
backlog of the burst buffer, the samples written but not yet read, sampled
whenever the reader issues a read, and the number of cycles the FFT output
waited while armed. Both are printed once per test, from the checker's final
block, as these two lines::

    core: peak burst-buffer backlog 2728 samples
    core: FFT output waits with every sink ready 0 cycles

An abort, or a window tagged bad because it lost samples, disarms the
assertion until the next reset, because the end of such a burst can
legitimately hold a preamble window while its terminator waits.
