Burst controller
================

The burst controller (``mch_ctrl``) owns everything software sees: the
AXI4-Lite register file, the two table sets, the descriptor queue and the
burst reports. Between those two streams it keeps one context slot per
descriptor in flight. A slot is taken when the descriptor leaves the queue,
holds the descriptor, the shadow registers and later the binding, and is
freed when the descriptor's report has been accepted. Windows are served one
at a time in descriptor order, and reports leave in the same order.

The register map, the table-set layout and the field definitions are in
:doc:`../registers`. This document gives the controller's operation, its
arithmetic and the order of events, cycle by cycle where verification needs
it.

Submodules
----------

==========================  ====================================================
Module                      Contents
==========================  ====================================================
``mch_ctrl``                Unit top: descriptor queue, arming, slot states,
                            jobs and aborts
``mch_ctrl_regs``           AXI4-Lite slave, immediate and shadow registers,
                            sticky status, interrupt, table-write decode
``mch_ctrl_tables``         Both table sets, their read ports and the register
                            read-back
``mch_ctrl_ctx``            Record store: the two record RAMs, the read
                            arbiter and the response register
``mch_ctrl_arm``            Descriptor checks, window opening time
``mch_ctrl_hold``           Per-slot AGC hold and gain preset, DC snapshot
                            time, close and hold
``mch_ctrl_report``         Per-slot results, slot-order queue, report
                            register
``mch_ctrl_fifo``           Small flop FIFO used for the descriptor queue and
                            the slot-order, job and read queues
``mch_rec_client``          A reader's side of the record port, instantiated by
                            the units that read records
==========================  ====================================================

Context slots
-------------

There are ``MCH_CTX_NUM`` slots. Each slot is in one of five states:

==========  ===================================================================
State       Meaning
==========  ===================================================================
FREE        Available for the next descriptor
CHECK       The descriptor was taken from the queue and is being checked
ARMED       The window is open (the detector and double correlator search it)
BOUND       A burst was detected, and it is being read and demodulated
DONE        The report is complete and waits for its turn
==========  ===================================================================

The record of a slot (``mch_ctx.vh``) holds the whole 256-bit descriptor,
the 16 shadow words, and the binding (timing, fractional offset, peak, flags
and the binding-valid bit). Its descriptor and shadow part is written in the
cycle the slot is taken, and the binding is cleared in that cycle and written
at detection. The records are kept in the record store (see `Record
store`_), and a unit reads a record once per burst through its read port.

Besides the record, each slot keeps its report fields (status, g, fine
timing, noise variances, slips, stuffs, delivered symbols, flags) and the
flags ``rdone`` and ``odone``. These are cleared when the slot is taken.

Descriptor queue
----------------

The queue holds 8 descriptors in flops. ``s_desc_tready`` is high when the
queue holds fewer than 8, so a push and a pop in the same cycle on a full
queue is refused (the pop frees the entry for the next cycle). A descriptor
pushed in the cycle that the head is taken is stored behind the remaining
entries and is never taken in that cycle, because the head is taken from the
queue's registered head entry.

Arming
------

The head descriptor is taken from the queue (the capture cycle) when all of
these hold in the same cycle:

* the queue is not empty and ``CTRL.ENABLE`` is one,
* no window is open, which means no slot is in CHECK or ARMED and the abort
  guard (see `Abort`_) has expired,
* some slot was FREE in the previous cycle.

The lowest-numbered slot that was FREE in the previous cycle is taken (the
choice is registered), so a slot freed by a report's acceptance can be taken
from the second cycle after it. In the capture cycle the slot's
record latches the descriptor and the 16 shadow words as they are at the
start of that cycle, so a register write accepted in the capture cycle is
not seen by this slot and applies to the next window. The slot enters CHECK
and its index is appended to the slot-order queue, which decides the order
of reports. Every descriptor, legal or not, takes a slot, so INVALID and
LATE reports keep their place in the report order.

The report queue has room for every context in flight plus one by
construction: reports are built from their slots, and the slot-order queue
has ``MCH_CTX_NUM`` entries, one per slot.

The checks and the opening time are computed in a pipeline. Its last
cycle, the commit cycle, comes ``MCH_ARM_LAT`` = 6 cycles after the capture
cycle, and in it the slot leaves CHECK:

* to DONE with status INVALID if any rule below fails,
* to DONE with status LATE if the window has nothing left,
* otherwise to ARMED, and ``ctrl_arm_valid`` is high for the commit cycle
  with the other arming outputs (see `Opening time`_).

The new state holds from the cycle after the commit cycle.

Descriptor rules
~~~~~~~~~~~~~~~~

With N = 2^nlog2 and the fields of the descriptor, a descriptor is legal
when all of these hold:

#. 8 <= nlog2 <= 12.
#. CP is a multiple of 8 and L(N) <= CP <= N/4.
#. 1 <= W <= 2,048.
#. 1 <= K <= 5.
#. S >= 2 when K > 1 (S is not checked when K = 1).
#. The chain mask is not zero.
#. 1 <= ndata (the 12-bit field cannot exceed 4,095).
#. U is even and 2 <= U <= N - 2.
#. 8 <= Df <= 32 and 1 <= P <= 16.
#. Pass overlap, for K > 1 only: W + 2 * span <= S * (N + CP).

The modulation and the table set have no illegal value. Reserved
descriptor bits are not checked, and they are stored in the record as
received.

L(N) is the smallest CP at which noiseless timing stays inside the CP,
with a margin of max(4, N/256) samples, for every table set tried at the
reset edge fractions and back-off (double correlator document, Back-off and
CP lower bound over table sets). It is a property of the acquisition
algorithm, so it is a constant of the design (``MCH_CP_LOW_*`` in
``mch_desc.vh``) and never above N/8:

======  =====  =====  ======  ======  ======
N       256    512    1,024   2,048   4,096
L(N)    32     32     48      64      96
======  =====  =====  ======  ======  ======

For example, CP = 32 is legal at N = 256 and 512 only, and N = 4,096 with
CP = 64 gives an INVALID report.

Buffer backlog
~~~~~~~~~~~~~~

No legal descriptor can overrun the burst buffer on its own, so there is no
backlog rule. The throughput budget of the interface document (Throughput
and latency) gives the largest backlog of one burst as

B = N + CP + W + span + span/2 + 192.

Its first read sample lies at most N + CP samples before its window
position, the position lies at most W - 1 samples after the window start,
and the decision and fractional estimate come at most max(span/2 + 92, 107)
cycles after the sample at the window end plus the right span (double
correlator and fractional estimator documents). The job reaches the burst
buffer at most 15 cycles after the decision (see `Jobs`_), inside the
192. Every term grows with
its field. With N = 4,096, CP = 1,024, W = 2,048 and span = 3,072,
B = 5,120 + 2,048 + 3,072 + 1,536 + 192 = 11,968 samples, which leaves 4,416
samples of the 16,384-sample buffer for output stalls, more than the 2,048
that the architecture's stall margin asks for. Back-to-back bursts are
covered by the same budget, not by a descriptor rule.

Opening time
~~~~~~~~~~~~

The arm time T is the most recent ``ctrl_now`` that was valid, up to and
including the capture cycle (zero after reset if none was valid). With
warm-up = N + CP + ``MCH_WARMUP_EXTRA`` and ``MCH_WARMUP_EXTRA`` = 64:

* ``late`` = (T + warm-up > start)
* ``open`` = T + warm-up if late, otherwise start
* the window has nothing left when late and T + warm-up >= start + W.

An armed window is searched from ``open`` to start + W - 1 (double
correlator document, Geometry). A late window therefore keeps only the
positions of its descriptor's window that are left at its opening, and the
last rule above arms it only while one is left.

T + warm-up is the window's earliest opening E. The lead of an arming is
the number of positions from E to ``open``:

* ``lead`` = min(``open`` - E, 4,095), which is zero for a late window.

The double correlator uses it to limit how far before ``open`` a bound
burst's curve may peak (double correlator document, Decision). For example,
with T = 10,000, N = 1,024 and CP = 128, E = 10,000 + 1,216 = 11,216. A
start of 12,000 opens on time with lead 784, a start of 20,000 with lead
4,095 (8,784 saturated), and a start of 11,000 opens late at 11,216 with
lead 0.

All sums are 64-bit and unsigned. No 64-bit difference is formed for the
lead. Its 12 bits are the low bits of start - E, and it saturates when
start >= E + 4,096, which is compared in 32-bit halves like ``late``.
``MCH_WARMUP_EXTRA`` covers the 6 cycles
from the capture to ``ctrl_arm_valid`` and leaves 58 samples for the
detector's and double correlator's own pipelines after ``ctrl_arm_valid``.
Those units must produce a valid metric for position ``open`` from that
budget. The arm flag ``late`` becomes the report flag ``late_open``.

The arming outputs leave the pipeline's last registers and are valid in
the commit cycle only:

======================  =====  ==============================================
Output                  Width  Meaning
======================  =====  ==============================================
``ctrl_arm_valid``      1      Pulse: a window entered ARMED
``ctrl_arm_ctx``        6      Its slot
``ctrl_arm_open``       64     ``open``
``ctrl_arm_late``       1      ``late``
``ctrl_arm_lead``       12     ``lead`` (``MCH_ARM_LEAD_W`` bits)
======================  =====  ==============================================

The coarse detector takes the pulse, the context and ``open``, and the
double correlator takes every arming output.

Detection
---------

A decision (``ctrl_dec_valid``) counts only when ``ctrl_dec_ctx`` names a
slot in ARMED. Any other decision is ignored. For a counted decision the
binding fields (timing, fractional offset, peak, flags) are written into the
record in that cycle, and then:

* status OK: the binding-valid bit is set, the slot enters BOUND and the
  slot is appended to the job queue.
* any other status: the slot enters DONE with that status (TIMEOUT in
  practice). Its report carries the tag, the status and the peak.

Either way the window is closed from the next cycle, so the next descriptor
can be captured one cycle after the decision.

Jobs
----

The job queue holds bound slots in order. When the queue is not empty, the
output register is empty and no job read is outstanding, the controller's
job reader asks the record store for the head's record. When the record
arrives the head leaves the queue and the output register is loaded:

=====================  ==========================================================
Output                 Value
=====================  ==========================================================
``ctrl_job_ctx``       The slot
``ctrl_job_start``     The bound timing
``ctrl_job_nlog2``     Descriptor nlog2
``ctrl_job_cp``        Descriptor CP
``ctrl_job_ndata``     Descriptor ndata
``ctrl_job_chains``    Descriptor chain mask
``ctrl_job_wstart``    Descriptor window start
``ctrl_job_doppler``   Descriptor Doppler pre-compensation
``ctrl_job_ramp``      Descriptor ramp
``ctrl_job_frac``      The bound fractional offset
=====================  ==========================================================

The burst buffer and the derotator take these fields with the job, so
neither reads a record. The output holds valid and data until
``ctrl_job_ready``. A decision in cycle d pushes the job queue, its read is
asked from d + 2 (the request is registered), and ``ctrl_job_valid`` rises
at the latest in d + 15 (the bound of `Read port`_ plus one cycle to load
the register), or in d + 6 when the port is idle. An accepted job is appended to the read queue, whose
head is the burst being read. Each ``ctrl_rdone_valid`` pops the read queue,
so the burst buffer must finish its jobs in the order it accepted them.

Results
-------

The result inputs are taken only when their context is BOUND. Any other
result is ignored. The last value received wins.

=================  =====================================================
Input              Stored for the report
=================  =====================================================
``ctrl_g_*``       g, and ``ctrl_g_flags`` ORed into the flags
``ctrl_chres_*``   fine timing, noise variances, flags ORed
``ctrl_trres_*``   slips and stuffs
``ctrl_rdone_*``   status (OK, OVERFLOW or ABORT), flags ORed, sets rdone;
                   pops the read queue
``ctrl_odone_*``   delivered symbols (``nsym``), sets odone
=================  =====================================================

A BOUND slot enters DONE in the cycle after both rdone and odone are set.
Every job accepted by the burst buffer must therefore be followed by exactly
one ``ctrl_rdone`` and one ``ctrl_odone`` for its context, including a burst
cut short before it sent any output beat, and every other result of a burst
must arrive before its ``ctrl_odone``.

The conditioner's error pulses set the report flags ``tvalid_err`` (any bit
of ``ctrl_tvalid_err``) and ``time_err`` (``ctrl_time_err``) of every burst
they hit. A burst counts as hit by a pulse that comes between its arming and
its read-done, that is, in a cycle in which its slot is ARMED, or BOUND with
the burst's ``ctrl_rdone`` not seen in an earlier cycle. The ``ctrl_rdone``
cycle itself counts. A pulse in CHECK, the commit cycle included, does not
count, because the window opens a full warm-up later. A pulse after the
read-done does not count either, because every sample of the burst has been
read by then, so the error can only touch later bursts. The sticky status
bits are set whatever the slots do.

For example, with burst A read done in cycle 5,000 and its last output beat
in cycle 5,600, a sample-time jump in cycle 5,200 flags the burst armed
after A but not A itself. A window that closes without a detection reports
no flags (see `Reports`_), even when a pulse came while it was ARMED.

Reports
-------

When the head of the slot-order queue is DONE, the report register is
empty and no report read is outstanding, the controller's report reader
asks the record store for the head's record. In the cycle the record
arrives the report is built from it and from the slot's results, the slot
leaves the slot-order queue, and the report shows on ``m_rpt_tdata`` in the
next cycle. The read is asked with a registered request, so a report shows
5 to 14 cycles after its slot became DONE, and the next report can be asked
for in the second cycle after an acceptance. The slot
stays DONE until its report is accepted (``m_rpt_tvalid`` and
``m_rpt_tready``) and is FREE from the next cycle.

=========  ==============================================================
Status     Fields
=========  ==============================================================
OK         every field
OVERFLOW   every field, ``nsym`` as delivered
ABORT      every field that arrived; for an aborted window tag and
           status
TIMEOUT    tag, status, peak
INVALID    tag, status
LATE       tag, status
=========  ==============================================================

Fields not listed are zero. The ``ctx`` field is the slot, and it is set in
every report whose burst was bound. The interface document gives the rule
that checks it at the ports. The flags of a report are the OR of the arm
flag ``late_open``, the decision flags, ``ctrl_g_flags``,
``ctrl_chres_flags``, ``ctrl_rdone_flags`` and the conditioner error flags.

Abort
-----

A write to ``ABORT`` with bit 0 (``WINDOW``) set closes the open window. The
request is acted on in the cycle after the write's acceptance. If a slot is
ARMED in that cycle and no decision for it is counted in the same cycle, the
slot enters DONE with status ABORT, the abort guard starts, and
``ctrl_abort_valid`` is high with the slot's context in the next cycle, two
cycles after the acceptance. A window still in CHECK is not aborted. While
the guard runs (``MCH_ABORT_GUARD`` = 128 cycles) no descriptor is captured,
which lets a decision already inside the fractional estimator drain. Such a
decision is ignored because the slot is no longer ARMED. The first capture
after a window abort can come 128 cycles after the ``ctrl_abort_valid``
cycle, so the next ``ctrl_arm_valid`` is at least 134 cycles after it. The
double correlator must send no decision for an aborted context once it has
seen the abort, and the fractional estimator must not hold a decision longer
than the guard.

Bit 1 (``BURST``) ends the burst being read: if the read queue is not empty
in the cycle after the write's acceptance, ``ctrl_abort_valid`` is high in
the next cycle with the read queue's head context. The burst buffer ends
that burst at its next symbol boundary and reports ABORT through
``ctrl_rdone``. If the read queue is empty, or its head's ``ctrl_rdone``
arrives in that same cycle, no pulse is sent and the write has no effect.

When both bits are set, the window abort is sent first and the burst abort
one cycle later. The burst buffer and double correlator share
``ctrl_abort_*`` and must ignore a context they are not serving.

Meeting events
--------------

===============================================  ==========================================================
Events in one cycle                              Outcome
===============================================  ==========================================================
Shadow register write and capture                The slot latches the old value, the write applies to the
                                                 next window
Shadow register write and decision               No effect on the decided burst: its shadow copy was
                                                 latched at capture
Descriptor push and capture                      The head is taken, the new descriptor queues behind
Descriptor push on a full queue and capture      Refused (``s_desc_tready`` low), pushed next cycle
Table write and capture of a descriptor naming   SLVERR, nothing is written
its set
Table write and the acceptance of the last       SLVERR (the set is still in use in that cycle)
report naming its set
Window abort and counted decision                The decision wins, the abort does nothing
Burst abort and ``ctrl_rdone`` of that burst     The burst ends with its own status, no abort pulse
Burst abort and overflow                         The burst buffer's ``ctrl_rdone`` status is reported
Completion of a later slot before an earlier     The later slot waits in DONE until the earlier report
one                                              has been accepted
===============================================  ==========================================================

AGC hold
--------

Each slot has a hold bit. It is set:

* in the commit cycle of an ARMED window whose descriptor sets ``preset``,
* at ``ctrl_cross_valid`` when ``ctrl_cross_ctx`` is ARMED.

The bit is set at the end of the cycle of the event. A preset window is held
from its arming, ahead of its opening, so the AGC loop cannot step away from
the preset gain between the preset and the opening.

It is cleared:

* when the window closes without a detection (decision other than OK, or a
  window abort),
* when the slot becomes FREE,
* for a bound burst, at the burst's end time. At the decision the
  controller computes

  end = timing + N + (1 + ndata) * (N + CP)

  (the sample after the last data sample), with a registered 13 x 13
  multiply and two 32-bit additions, in 4 cycles. The time is compared with
  ``ctrl_now`` as two registered 32-bit halves. If the decision falls in
  cycle d and cycle t is the first cycle from d + 3 on with
  ``ctrl_now_valid`` and ``ctrl_now`` >= end, the hold bit is cleared at
  the end of cycle t + 2.
  For example, timing 10,000 with N = 256, CP = 32 and ndata = 3 gives
  end = 10,000 + 256 + 4 * 288 = 11,408.

In every case the bit is cleared at the end of the cycle of the event, or of
cycle t + 2 for the end time. ``ctrl_hold[c]`` is the registered OR over
slots of the hold bit ANDed with the descriptor's chain-mask bit c, so it
follows a slot's hold bit by one cycle. A decision without a preceding
crossing binds the burst but sets no hold.

A descriptor with ``preset`` set loads a pending preset in its commit cycle:
gain = descriptor bits [183:176] and the chains of its mask. A later one
replaces a pending preset that was not applied. From the cycle after the
commit cycle, a pending chain c is released in the first cycle in which no
other slot's hold bit covers it, and ``ctrl_preset_valid[c]`` is high for one
cycle in the next cycle, with ``ctrl_preset_gain``. With no other hold this
is two cycles after the commit cycle, the cycle in which the window's own
hold rises on ``ctrl_hold``. When another burst holds the chain until the end
of its cycle t + 2 above, the preset goes out in cycle t + 4, together with
the fall of that burst's contribution to the hold. A pending preset is
dropped if its slot closes without a detection or is freed.

The window's own hold never delays its preset. The conditioner applies a
preset whatever the hold, because the hold only stops its loop, and the
window's own hold is already high when its preset arrives.

At the ports
~~~~~~~~~~~~

``agc_hold`` is ``ctrl_hold`` and ``ctrl_now`` is the conditioner's output
time, whose beat leaves five cycles after the sample was presented. With
the conditioner document's timing, and with a sample on ``s_adc_*`` in every
cycle, this gives:

===========================================  ===================================
Event                                        ``agc_hold`` (chains of the mask)
===========================================  ===================================
``ctrl_cross_valid`` in cycle x              rises in cycle x + 2
Commit of a preset window in cycle m         rises in cycle m + 2
Bound burst decided in cycle d, sample       falls in cycle c + 9, unless another
``end`` presented in cycle c >= d - 2        slot holds the chain
Bound burst decided in cycle d, sample       falls in cycle d + 7, unless another
``end`` presented before cycle d - 2         slot holds the chain
Decision other than OK in cycle d            falls in cycle d + 2
Window abort acted on in cycle a             falls in cycle a + 2
Report accepted in cycle r                   falls in cycle r + 2
===========================================  ===================================

With no other hold on the chain, a preset's word shows on ``agc_gain`` two
cycles after ``agc_hold`` rises for the window (the conditioner applies it
at the slot presented in cycle m + 3 - 4 = m - 1). For example, a preset
window committed in cycle 1,000 raises ``agc_hold`` in cycle 1,002 and the
preset word is on ``agc_gain`` from cycle 1,004, with the slot presented in
cycle 999 as its step slot.

In samples, with one sample per cycle, the same rules read as follows. A
slot's DC stage samples ``ctrl_dc_hold``, which falls with a bound burst's
hold, one cycle after the slot is presented, and its update samples the
hold four cycles after.

* A bound burst's hold is seen low by the DC stage from sample end + 8 and
  by the update from sample end + 5. When sample end was presented before
  cycle d - 2, the two see it low from the samples presented in cycles
  d + 6 and d + 3.
* ``ctrl_cross_valid`` comes X = 38 cycles after the conditioner's beat of
  the crossing's sample s leaves (double correlator document, Last pass), so
  the hold is seen high by the update from sample s + 41.
* A preset's step slot is sample T + 10, where T is the arm time of
  `Opening time`_ (the conditioner's output time in the capture cycle). For
  a window that opened late, T = open - N - CP - ``MCH_WARMUP_EXTRA``, so the
  step slot is sample open - N - CP - 54.

The commit cycle is ``MCH_ARM_LAT`` cycles after the capture, which depends
on when the previous window closed. A model that cannot follow it can still
check the rules above at the ports: every fall of a bound burst's hold is
exact, and a preset window's rise and preset step come before its window
opens.

DC snapshot time and hold
~~~~~~~~~~~~~~~~~~~~~~~~~

The conditioner freezes the DC estimate of all chains from a slot before
any sample of the armed window's burst until that burst has ended
(conditioner document, DC estimate of a burst). The controller tells it
where the window's bursts can begin, when the window closes, and which
bursts are bound. These outputs leave ``mch_ctrl_hold`` from registers.

=========================  =====  ====================================================
Output                     Width  Meaning
=========================  =====  ====================================================
``ctrl_dc_snap_valid``     1      Pulse: a window entered ARMED
``ctrl_dc_snap_time``      64     Its snapshot time s, valid with the pulse
``ctrl_dc_snap_old``       1      Valid with the pulse: s is the second term, so the
                                  conditioner loads an older estimate
``ctrl_dc_close``          1      Pulse: the armed window closed
``ctrl_dc_hold``           1      DC hold of the bound bursts, all chains
=========================  =====  ====================================================

For a window that enters ARMED in commit cycle m, ``ctrl_dc_snap_valid`` is
high in cycle m + 3 with

  s = max(open - 2(N + CP) - ``MCH_DC_SNAP_AHEAD``, T + ``MCH_DC_SNAP_AHEAD``),
  with ``MCH_DC_SNAP_AHEAD`` = 32,

where T is the arm time of `Opening time`_ and the first term counts as
lower than the second where it is negative. ``ctrl_dc_snap_old`` is high
with the pulse when s is the second term, that is, when the first term is
not above it. INVALID and LATE descriptors send nothing. The first term
keeps the snapshot ahead of any burst that the window can find by its
curve's tail from before ``open`` (conditioner document, DC estimate of a
burst). The second keeps the snapshot slot a sample that the ports fix,
because the slots before it may already have passed the conditioner's DC
stage when the time arrives, and which slot that is depends on the commit
cycle. For a late window, open = T + N + CP + 64, so s = T + 32. The time is
formed in 32-bit halves over three cycles: the two differences from
``ctrl_arm_open``, the arming pipeline's N + CP and the arm time captured
with the descriptor, then the compare, which also gives
``ctrl_dc_snap_old``.

The conditioner compares s from the slot presented in cycle m + 3, which is
capture + 9. Sample T was presented at the latest in capture - 5, because
``ctrl_now`` is the conditioner's output time, so that slot's time is at
most T + 14 when the time advances by one per slot, and the snapshot slot is
the slot with time s. The exception is a capture before any ``ctrl_now``
was valid since reset, where T = 0 while the samples may carry any time.
There s can have passed, and the snapshot slot is then the first slot
presented from cycle m + 3 on. No subtraction can wrap into a time that is
taken: a negative first term loses to the second.

A window binds a burst whose decided window position d^ lies from
open - a to the window's last position plus CP/2, where
a = min(CP/2, lead + 80) (double correlator document, Decision). The first
term is above the second only when open - T exceeds 2(N + CP) + 64, that
is, when the lead exceeds N + CP, and then a = CP/2. A burst timed inside
its CP has d^ at most CP/2 - 1 after its window position d, so a bound one
has d >= open - CP + 1, and its first sample d - N - CP + 1 lies at least
N + 34 samples after s.

Under the second term the lead is at most N + CP, and the binding region
can reach back past the arming, so a bound burst can begin before T. The
late-window sweep of the reference model (``mchmodel.timing_sweep
--binding late,ontime``, one noiseless burst every 3 positions from E + 16
down to E - CP - 200) binds bursts that begin up to 156 samples before T.
Its on-time windows, armed with a lead of 300, bind bursts that begin up to
138 samples before T. Both figures are at N = 4,096, CP = 1,024 with one
pair, and the estimate of slot s = T + 32 would hold up to 188 samples of
such a burst. ``ctrl_dc_snap_old`` therefore makes the conditioner load the
estimate of its checkpoint b = 512 floor(s/512) - 512 instead. That slot is
at most T - 480, so the loaded estimate holds none of these bursts
(conditioner document, DC estimate of a burst).

``ctrl_dc_close`` is high in cycle x + 2 when the armed window closes in
cycle x: a counted decision of any status in x, or a window abort acted on
in x. For a window that closes without a detection, this is the cycle in
which its hold, if a crossing set it, falls on ``ctrl_hold``.

Each slot has a DC bit besides its hold bit. It is set at a counted
decision with status OK and cleared by the burst's end time alone, through
a second enable of the end-time compare that the slot's other clears do
not touch. An abort or an overflow, whose report can be accepted and whose
slot can be taken again before the end time, therefore leaves the DC bit
set until then, and a new binding of the slot restarts its compare with the
new end time. ``ctrl_dc_hold`` is the registered OR of the DC bits of all
slots, without the chain masks, held on for ``MCH_DC_TAIL`` = 1,024
samples after each DC bit falls. It rises in cycle x + 2 for a decision in
cycle x, the cycle of the window's close, so the conditioner's freeze hands
over to it with no gap. If cycle t is the first cycle with
``ctrl_now_valid`` and ``ctrl_now`` >= end, the DC bit falls at the end of
cycle t + 2, and, with no other DC bit set, ``ctrl_dc_hold`` falls in cycle
u + 2, where u is the 1,024th cycle with ``ctrl_now_valid`` from cycle
t + 3 on. With a sample in every cycle that is cycle t + 1,028, and the DC
stage sees the hold low from sample end + 1,032. The tail covers the
samples of a burst that was timed early inside its CP, up to the largest
legal CP. A preset commit and a crossing set no DC bit.

Interrupt and sticky status
---------------------------

A report's acceptance sets ``IRQ_STATUS.REPORT`` and the bit of its status
(TIMEOUT, INVALID, LATE, ABORT, OVERFLOW). The conditioner's pulses set
``TVALID_ERR`` and ``TIME_ERR`` and the bits of ``CHAIN_ERR``. ``irq`` is
registered: it is high in the cycle after any enabled bit is set.

High-water marks
----------------

``BUF_PEAK`` (registers document) is kept in the register file. The burst
buffer's backlog arrives registered on ``ctrl_buf_backlog`` and is compared
with its mark every cycle. The number of slots in use, the count also shown
in ``STATUS``, is registered once before its compare to keep the 32-slot
count off the compare's path.

Reset
-----

Every control register, queue pointer, slot state, hold bit and sticky bit is
reset by ``rst_n``. Records and table contents are not reset. While
``rst_n`` is low, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
and ``s_desc_tready`` are forced low, and every valid output is a reset
register, so nothing is accepted or offered. The first cycle with ``rst_n``
high accepts an AXI4-Lite access and a descriptor.

Number of contexts
------------------

A slot is held from its capture until its report is accepted, and a report
leaves only after the burst's last output beat. During an output stall
nothing leaves, so every burst detected during the stall keeps its slot. A
burst whose samples are overwritten is lost anyway, so the slots only have to
cover the bursts that the burst buffer and the pipeline behind its reader
can hold at once. Then a burst is refused a slot only after the stall has
outlasted the buffer.

The shortest legal burst has N = 256, the smallest legal CP, one pair and
one data symbol, that is three symbols of N + CP samples. With
L(256) = 32 and bursts one CP apart, a burst starts every
3 x 288 + 32 = 896 samples. During a long output stall the reorder store
keeps taking data symbols until the channel store is full, and only then
does the FFT wait and the reader stop. These bursts can hold a slot:

=====================  ======  ================================================
Where                  Bursts  Bound
=====================  ======  ================================================
Burst buffer           20      16,384 samples ahead of the reader meet at most
                               floor((16,383 + 863) / 896) + 1 bursts of 864
                               samples
FFT                    7       4,144 samples in flight, three windows (768
                               samples) per burst, so floor((4,143 + 767) /
                               768) + 1
Past the FULL window   25      every such burst holds at least one of the
                               channel store's 24 blocks until its last
                               output pass ends, and one more can wait in the
                               channel estimator for its terminator
Output queue           1       the equalizer's or symbol output's queue holds
                               fewer than 32 beats
Next window            1       armed at the previous decision, before its
                               samples arrive
Burst being read       -1      counted both in the buffer and in the FFT
Total                  53
=====================  ======  ================================================

So ``MCH_CTX_NUM`` = 56 and ``MCH_CTX_W`` = 6, which is also the width of
the report's ``ctx`` field [30:25]. The slot-order, job and read queues have
one entry per slot, so the report queue holds 56 reports. The reorder store
of 48 blocks does not enter the count: with 24 bursts past their FULL window
the 25th FULL window waits at the FFT output, so the store never holds data
of more than 24 short bursts. The bound is not tight (a burst past its FULL
window has no window left in the FFT, and the buffer figure assumes the
smallest legal CP). The count rests on the channel store's block count and
must be worked again whenever the channel store changes.

For example, take N = 256, CP = 32, one pair and one data symbol, W = 16, a
burst every 896 samples. About seven slots are in use with every sink ready.
An output stall adds one slot per 896 samples. The reorder and channel
stores take the data symbols of about 22 bursts, after which the FFT waits,
the reader stops and the buffer fills. The buffer overflows with about 50
slots in use, so the oldest buffered burst ends with an overflow report
while slots are still free. With 32 slots the same stall ran out of slots
after about 25 x 896 = 22,400 cycles, while the buffer was nearly empty,
and the next bursts were lost with LATE reports.

The RTL works for any ``MCH_CTX_NUM`` from 2 to 64. Every per-slot structure
is sized by ``MCH_CTX_NUM`` and every slot index by ``MCH_CTX_W``, which is
also the width of the context field of the window tag.

Before the record store, each slot kept its record in flops, 880 bits per
slot, read by ten registered one-cycle ports with 32-to-1 multiplexers.
Synthesized alone at the slow corner (``make synth UNIT=mch_ctrl``), that
controller grew from 223,004 cells (39,892 um^2) at 16 slots to 339,554
cells (58,241 um^2) at 32 slots with the table read-back, and synthesis's
estimate met the 2,222 ps clock by 26 ps (25 ps at 16 slots). Most of the
growth was the records and their ports.

Record store
------------

The records of all slots are kept in two single-port RAMs behind the RAM
wrapper, both addressed by the slot. A unit reads the fields it uses once,
when it takes a burst, through one registered read port with a round-robin
arbiter, and keeps its own copy per burst it holds in flight.

Organisation
~~~~~~~~~~~~

The record keeps its layout (``mch_ctx.vh``) and is split over the two RAMs:

==============  ===========  =================================================
RAM             Size         Written
==============  ===========  =================================================
Descriptor      56 x 768     at the capture: the descriptor and the 16 shadow
                             words
Binding         56 x 128     at the capture with zeros, and at a counted
                             decision with timing, fractional offset, peak,
                             flags and the binding-valid bit
==============  ===========  =================================================

The controller keeps in flops only what its own logic needs for every slot
at once: the table set and chain mask of each slot (table busy, hold masks),
the binding-valid bit, and the state, status, flags and result fields it had
before. The armed window's N, CP and data symbol count, which the hold's end
time needs at the decision, come from registers of the arming pipeline,
because only one window is open at a time. Everything else is read through
the port below, the controller's own reads included (`Jobs`_, `Reports`_).

Readers
~~~~~~~

Seven readers share the port:

=====  ============  ===========================  =============================================  ======
Index  Reader        Takes the burst at           Fields                                         Copies
=====  ============  ===========================  =============================================  ======
0      cdet          ``ctrl_arm_valid``           nlog2, chain mask                              1
1      dcor          ``ctrl_arm_valid``           its configuration, and for the fractional      1
                                                  estimator nlog2, CP, K, S, start, Doppler,
                                                  ramp and FRAC_WEIGHTS
2      ioff          the SHORT window's first     table set, chain mask, fractional offset       1
                     beat
3      chest         the SHORT window's first     the fields of its own document, and the        1
                     beat                         modulation and LLR_SCALE for the last stage
4      track         the pilot walk's first       U, Df, P, CP, table set, chain mask,           1
                     record of the burst          TRK_LOOP, TRK_HYST
5      job load      the job queue's head         the job outputs of `Jobs`_                     \-
6      report build  the slot-order queue's head  tag, peak, timing, fractional offset           \-
                     when DONE
=====  ============  ===========================  =============================================  ======

The other units read no record. The fractional estimator takes its fields
from the double correlator with the decision (``dcor_dec_*``). The burst
buffer takes its fields with the job, and the derotator takes its own
(Doppler, ramp, nlog2, fractional offset) at the job handshake and keeps two
copies, the burst being derotated and the next job. The reorder buffer uses
no record field. The equalizer and the symbol output get the modulation,
LLR_SCALE and chain mask from the channel estimator along with its output.
So no wait for a record falls on the sample or bin stream.

Read port
~~~~~~~~~

Every reader has a request and shares one response bus:

=====================  ====  =====================================================
Signal                 Dir   Meaning
=====================  ====  =====================================================
``<unit>_rec_req``     in    Request, held high until granted
``<unit>_rec_ctx``     in    Slot to read, stable while the request is high
``ctrl_rec_grant``     out   One bit per unit reader, high in the cycle the
                             request is taken
``ctrl_rec_valid``     out   One bit per unit reader, high ``MCH_REC_LAT`` = 3
                             cycles after its grant
``ctrl_rec_data``      out   The record (``MCH_CTX_REC_W`` bits), shared by all
                             readers, valid in the cycle of ``ctrl_rec_valid``
=====================  ====  =====================================================

A request may stay high after its grant with the next slot of the same
reader. The arbiter grants at most one request per cycle, round robin over
the seven readers in index order, starting after the reader granted last.
The granted slot is registered as the RAMs' address, both RAMs are read in
the next cycle, and their output registers drive ``ctrl_rec_data`` three
cycles after the grant. A capture or a decision is registered in the same
way and writes the RAMs in the next cycle, so no request is granted in a
capture cycle or in any cycle with ``ctrl_dec_valid`` (the decision's own
check is kept off the grant path), and a read granted after a write sees
the written record.

A request raised in cycle r is granted at the latest in r + 9 and its data
arrives at the latest in r + 12. The round robin lets each of the six other
readers in once, and at most three write cycles fall into such a wait: a
decision in cycle d, a capture in d + 1, and, when that descriptor is
INVALID or LATE, the next capture in d + 8. For example, with every reader
asking and reader 6 last in turn, a TIMEOUT decision in r, captures in r + 1
and r + 8, and six grants in r + 2 to r + 7, reader 6 is granted in r + 9.
The acquisition readers never meet a write, because no capture happens while
a window is open and the window's decision comes long after its arming, so
their data arrives at the latest in r + 9. A reader built on
``mch_rec_client`` raises its request the cycle after its take event.

A read never meets the write of its own slot. A unit reads a slot only
after the slot was armed (six cycles after its capture) or bound (after the
decision that wrote the binding), and a slot is captured again only after
its report has been accepted, when every read for it has been served. A
reset drops the reads in flight with the requests, grants and the round-robin
pointer.

Copies in the units
~~~~~~~~~~~~~~~~~~~

``mch_rec_client`` is a reader's side of the port. A take event with its
slot appends an entry to a small in-order queue of per-burst copies, the
entries are requested in order, and each arriving record is stored through
the unit's own selection of fields (a continuous assignment from
``ctrl_rec_data``). The unit sees the oldest entry, whether its fields have
arrived, and pops it when it is done with the burst. The queue depth is the
number of copies in the table above. A take on a full queue is allowed only
in the cycle of a pop.

The detector's arming is the cycle its record arrives, at most 10 cycles
after ``ctrl_arm_valid``, and samples before it count as zero. Its first
configured sample is therefore at most sample T + 17, against the T + 65
that the metric at ``open`` needs (`Opening time`_). The double
correlator's record arrives at most one cycle after the detector's, because
it follows the detector in the round robin, so it is configured well before
the detector's first beat.

Cost
~~~~

At 56 slots the two RAMs hold 56 x 896 bits, 49 kbit, tiled by the wrapper
from fakeram7_256x32 macros: 24 for the descriptor part and 4 for the
binding part, each using 56 of its 256 rows. The flop records and the ten
registered read ports with their multiplexers go, and an arbiter of seven
requests and the 881-bit write register take their place. The per-burst
copies in the units hold only the fields each unit uses.

Synthesized alone at the slow corner (``make synth UNIT=mch_ctrl``), the
controller with the record store at 56 slots has 132,876 cells
(36,588 um^2, the 28 macros included), against 339,554 cells (58,241 um^2)
with the flop records at 32 slots, and synthesis's estimate meets the
2,222 ps clock by 2 ps. The synthesis document lists both runs.

Verification
------------

The unit testbench (``dv/unit/ctrl``) drives ``mch_ctrl`` alone. Simple
models stand in for the detector chain (arm, crossing, decision), the burst
buffer (jobs, ``ctrl_rdone``), the integer offset, channel estimator and
tracking results, and the output stage (``ctrl_odone``). The expected
reports, opening times, hold and preset cycles and descriptor verdicts are
computed in the testbench from this document and the register document.
The bound checker ``mch_ctrl_chk`` checks the AXI4-Lite and AXI4-Stream
handshakes, the reset outputs, slot use, report order, the zero flags of
TIMEOUT, INVALID and LATE reports, and the opening, late flag and lead of
every arming against the captured descriptor and arm time, and
``mch_ctrl_fifo_chk`` checks every queue for overflow and underflow. On the
record port it checks that grants are one-hot and never fall in a write
cycle, that a request holds with a stable slot until its grant, that
``ctrl_rec_valid`` follows each grant by exactly ``MCH_REC_LAT`` cycles and
the request by at most 12, and that no FREE or CHECK slot is read.
``mch_rec_client_chk`` checks every client: one response per grant, no take
on a full queue without a pop, and no pop of an empty queue.

==============  ===========================================================
Test            Contents
==============  ===========================================================
basic           Descriptors to reports, record contents, BUILD, interrupt
invalid         Every descriptor rule broken once, legal corners, CP on
                and below L(N) for every size, span register values 0,
                16 and above N/2 + CP
timeout         TIMEOUT report, hold from a crossing to the timeout
hold            Hold until the burst's end time, preset held back by
                another burst's hold
dcsnap          Snapshot time and cycle for windows that open on time,
                late and with a preset, none for INVALID and LATE ones,
                close at decisions of every status and at a window abort,
                DC hold from an OK decision to the burst's end time, none
                from a preset commit or a crossing, and a reset between
                arming and snapshot time
shadow          Register write and descriptor push in the capture cycle,
                register write in the decision cycle
tables          Loads of both sets, SLVERR and nothing written on a set in
                use, including a write in the capture cycle, free-set loads
abort           Window abort and guard, burst abort, abort against the
                decision and against the burst's own ``ctrl_rdone``
order           Completions out of descriptor order, LATE and partly late
                windows
reset           Reset in mid-traffic, outputs in reset, a write and a
                descriptor in the first cycle after release
regs            Reset values, unmapped addresses, read-only words, W1C
                and interrupt, conditioner words
bufpeak         BUF_PEAK backlog and slot marks, a clear beside a new
                value, the cycle a read observes
readback        First and last word of every table of both sets read
                back, bits not held, the v staging word, gaps, a set in
                use, a table read beside a write of the same word, a
                register read beside a write of the same register
queue           Full descriptor queue, push against capture, every slot in
                use
errflags        Conditioner error flags in live slots only
errspan         Error flags at the edges: a pulse in the commit cycle and
                one after the read-done are not counted, one in the first
                ARMED cycle and one in the ``ctrl_rdone`` cycle are, and a
                window abort after errors reports no flags
random          Random legal, illegal, late and timed-out descriptors with
                random backpressure on jobs and reports, also with a sample
                time that is valid in about three cycles of four
rec_arb_worst   Every unit reader asking all the time, a TIMEOUT decision
                and two INVALID captures one after the other, each read
                checked against its slot's record and the wait bound
lead            Leads of 0, 5, 4,095 and more, late windows, carries and
                borrows between the 32-bit halves, and random arm times,
                each with the arm time held at a chosen value
==============  ===========================================================

In every test the detector's and double correlator's readers read each
armed slot in the cycle after ``ctrl_arm_valid``, and each of the other
three unit readers reads a bound slot at its job handshake with a
probability of one half. Every record returned is compared with the
testbench's plan of that slot's descriptor, shadow words and binding, and
the job outputs with the same plan.

All tests pass with ``MCH_CTX_NUM`` = 56, the value in the shared
definitions. The runs at 8 and 64 slots with local copies of the
definitions, and the line and branch coverage of the controller (340 points
reached at 32 slots), were made before the record store and have not been
repeated. Toggle coverage has not been run. ``rec_client`` and
``rec_client_fast`` (``dv/unit/ctrl/tb_rec_client.sv``) drive three clients
of depths 1, 2 and 4 with random takes and pops against the port model of
``dv/tb/mch_tb_rec_store.sv``, which also serves the unit testbenches, and
check every copy against the record its slot held. The queue, ordering and
slot-ownership properties are proved to a bounded depth at 2 and 4 slots, as
listed in ``dv/formal/README.rst``.
