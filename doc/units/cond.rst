Input conditioner
=================

The conditioner (``mch_cond``) takes the four ADC streams, removes DC,
corrects IQ imbalance, meters the signal for software and runs one AGC loop
per chain. It never stalls. A sample slot exists in every cycle in which any
enabled chain presents a valid sample, and every slot comes out of the unit
exactly 5 cycles later as one beat of ``cond_out_*`` carrying all four
chains and the slot's sample time.

All arithmetic below is on two's-complement integers. ``>>>`` is an
arithmetic shift right (floor), and ``sat12(x)`` clamps x to [-2048, 2047].

Ports
-----

=====================  ====  ============  ===============================================
Port                   Dir   Width         Description
=====================  ====  ============  ===============================================
cond_adc_data          in    4 x 24        ADC samples {Q, I}, chain c at [24c +: 24]
cond_adc_valid         in    4             tvalid per chain
cond_adc_time          in    64            Sample time of the samples presented
cond_chain_en          in    4             Enabled chains (``CTRL`` of the block)
cond_cfg               in    4 x 256       Conditioner words 0 to 7 of each chain
cond_hold              in    4             AGC hold per chain
cond_preset_valid      in    4             Load ``cond_preset_gain`` into the chain's gain word
cond_preset_gain       in    8             Preset gain word
cond_dc_snap_valid     in    1             Pulse: ``cond_dc_snap_time`` is an armed window's snapshot time
cond_dc_snap_time      in    64            Sample time of the window's DC snapshot slot
cond_dc_snap_old       in    1             With ``cond_dc_snap_valid``: the snapshot slot loads the older estimate
cond_dc_close          in    1             Pulse: the armed window closed, its DC freeze ends
cond_dc_hold           in    1             DC hold of bound bursts, common to all chains
cond_agc_gain          out   4 x 8         Gain word per chain, to the front end
cond_out_valid         out   1             One conditioned slot
cond_out_time          out   64            Its sample time
cond_out_data          out   4 x 24        Conditioned samples {Q, I}
cond_out_blank         out   4             The chain's sample is blanked (and zero)
cond_out_raw           out   4 x 24        Conditioned samples before blanking {Q, I}
cond_out_offset        out   4 x 10        Loop offset of each chain's sample
cond_tvalid_err        out   4             Pulse: enabled chain missing from a slot
cond_time_err          out   1             Pulse: sample time did not advance by one
cond_stat              out   4 x 160       Read-only words GAIN, PWR, I2, Q2, IQ per chain
=====================  ====  ============  ===============================================

Input checks
------------

A slot exists when ``cond_adc_valid & cond_chain_en`` is not zero. In a
slot, an enabled chain whose tvalid is low gets a zero sample and its bit of
``cond_tvalid_err`` pulses. A disabled chain always gets a zero sample, and
its output is forced to zero with ``cond_out_blank`` low.

The unit keeps the expected time of the next slot. In a slot whose
``cond_adc_time`` differs from it, ``cond_time_err`` pulses, except for the
first slot after reset. Either way the expected time becomes
``cond_adc_time + 1``, so the counter resynchronises to the input at once.
``cond_out_time`` is always the input's sample time of that slot. The
tvalid error pulses in the cycle after the slot's input cycle and the time
error two cycles after it, because the time is compared from the input
register. The expected time is kept as two 32-bit halves, so the check needs
no 64-bit carry.

Datapath
--------

Per chain and per component (I and Q separately), with x the 12-bit input:

1. DC removal (``CTRL.DC_EN``). The accumulator ``acc`` (28 bits, reset to
   zero) gives ``dc = acc >>> k`` with k = ``DC.SHIFT``. The output is
   ``y = x - dc`` (14 bits). Then ``acc = acc + y``, except in a slot that
   is held, when acc keeps its value (the estimate is frozen but still
   subtracted), and in a snapshot slot that loads the older estimate. A
   slot is held by an armed window's freeze or by ``cond_dc_hold``, which
   hold all chains at once (see `DC estimate of a burst`_). Both are
   applied in the slot's DC stage, the cycle after its input cycle. With
   DC_EN low, ``y = x`` and acc is cleared. A disabled chain keeps acc
   cleared.

   Two checkpoint registers C1 and C0 (28 bits each) keep older values of
   acc. A slot whose sample time has its low 9 bits zero
   (``MCH_DC_CKPT_LOG2``) is a checkpoint slot, and in its DC stage C0
   takes C1 and C1 takes acc as it stood before the slot's update. The
   snapshot slot of a window whose old bit is set then loads acc from C0,
   as it stands after that step (so from C1 when the snapshot slot is a
   checkpoint slot too), unless the slot is held. The slot's own y uses
   the acc it entered with. C1 and C0 are cleared with acc.
2. IQ correction (``CTRL.IQ_EN``), with the Q2.14 coefficients of ``IQ_A``
   and ``IQ_B``:

   ``i' = sat12((a11*y_i + a12*y_q + 8192) >>> 14)``

   ``q' = sat12((a21*y_i + a22*y_q + 8192) >>> 14)``

   With IQ_EN low, ``i' = sat12(y_i)`` and ``q' = sat12(y_q)``.
3. Blanking. A blanked sample (see AGC) leaves as zero with its
   ``cond_out_blank`` bit set. ``cond_out_raw`` carries the same slot's
   value before the blanking, which is zero only for a disabled chain. The
   coarse detector takes that copy together with ``cond_out_offset`` (see
   Offset below), and every other user takes the blanked one.

The DC accumulator never overflows for a constant k up to 15, because
``acc`` stays within ``2^k * 2048`` of zero. When ``DC.SHIFT`` is lowered
while acc holds a large estimate, dc and y are cut to 14 bits and acc
(acc + x - dc) to 28 bits, each wrapping in two's complement. Software
must therefore change ``SHIFT`` only while ``DC_EN`` is low, which clears
acc.

Latency is 5 cycles: input register, DC stage, products, sums, then
saturation and blanking into the output register.

DC estimate of a burst
----------------------

A loop that keeps learning during a burst takes in its preamble, mostly the
short preamble's subcarrier nearest DC, and subtracts it from the rest of
the burst as a false DC offset. After derotation it lands on the
transmitted bin at minus the carrier offset, inside the band, where the
channel estimate cannot follow it and the noise variance counts it. The
same happens with an estimate frozen at the coarse detector's crossing,
about CP + N/2 samples into the last pair, and with an estimate that still
holds part of an earlier burst's preamble, because its time constant is
2^k slots.

We therefore freeze the estimate of all chains before the burst begins and
keep it frozen until the burst ends. The burst controller sends, for every
window it arms, a snapshot time s = open - 2(N + CP) - 32, but never
earlier than T + 32, where T is the window's arm time, and marks it old when
the second term T + 32 applies (controller document, DC snapshot time and
hold). A burst's window position is the last sample of its first short
preamble (interface document, Job descriptors). Under the first term every
noiseless burst that the window binds begins after s, and the estimate of
slot s holds none of its samples.

Under the second term the window opens late or was armed at most N + CP
positions ahead of its opening, and it can bind a burst that began before T,
up to 156 samples before it in the reference model's sweep (controller
document, DC snapshot time and hold). The estimate of slot s would then hold
up to 188 of the burst's samples. The snapshot slot of such a window
therefore loads C0 (see Datapath), the estimate of the checkpoint slot
b = 512 floor(s/512) - 512. When the sample time advances by one per slot, b
lies at least 512 and fewer than 1,024 slots before s, and with s = T + 32
it is at most T - 480, so the loaded estimate holds no sample of the burst
either. A burst bound this way still has its samples from its first sample f
up to s corrected with the live estimate of each slot, which has taken in
the burst's earlier samples. That touches at most its first s - f samples,
which in the sweep are at most 188 and always fewer than the burst's CP.
From slot s + 1 on the burst is corrected with the loaded estimate.

**Snapshot slot.** A ``cond_dc_snap_valid`` pulse in cycle p makes
``cond_dc_snap_time`` the pending time and ``cond_dc_snap_old`` its old bit
from cycle p + 1, and replaces a pair that is still pending. The snapshot
slot is the first slot presented in cycle p or later whose sample time is at
least the pending time. The slot's own output is formed as usual. With the
old bit clear it is learned as usual, and with the old bit set it loads C0
into acc. Either way a slot that is held keeps acc. From the next slot on,
the window freeze holds every chain's acc, and the time is no longer
pending. The controller's timing makes the snapshot slot the slot with
sample time s whenever the sample time advances by one per slot.

**Close.** A ``cond_dc_close`` pulse in cycle r ends the window freeze and
drops a pending time at the end of cycle r. A slot in its DC stage in cycle
r is still held by the freeze. The controller sends the pulse when the armed
window closes, by a decision of any status or a window abort.

**DC hold.** ``cond_dc_hold`` holds every chain's acc while it is high. The
controller raises it for a bound burst in the same cycle as the close of its
window, and keeps it high until 1,024 samples after the burst's end time,
even when an abort or an overflow ended the burst's report earlier,
because its samples keep arriving until then. It is the OR over all bound bursts in flight,
whatever their chain masks.

A slot is held when the window freeze or ``cond_dc_hold`` holds it in its
DC stage. The freeze does not depend on ``cond_hold``, so a window with
``preset`` set, whose AGC hold rises at a commit cycle that samples do not
fix, freezes at s like any other. A pulse of ``cond_dc_snap_valid`` in the
cycle of a snapshot slot's DC stage does not stop that freeze or change that
slot's load, and a close in the cycle of a snapshot slot's DC stage wins
over the freeze. The controller never sends these that close together.

A snapshot slot that is held keeps acc and ignores its old bit, and the
freeze then holds that value. This happens when the window is armed while a
bound burst's ``cond_dc_hold`` is high. The held estimate was frozen before
that earlier burst, so it holds nothing of the new window's bursts, and a
load would change the earlier burst's estimate in the middle of its data.

**Clear.** In a cycle with DC_EN low, or with the chain disabled, acc, C1
and C0 are cleared whatever else happens. The freeze, the pending time and
its old bit belong to the unit and are kept. Reset clears acc, C1, C0, the
pending time, its old bit and the freeze.

A burst that is bound therefore sees these steps:

#. Up to the snapshot slot s the loop learns as usual. Under the first
   term nothing of the burst has arrived.
#. Slot s keeps learning under the first term. Under the second it loads
   the estimate of checkpoint b, which holds no sample of the burst.
#. From slot s + 1 the estimate that slot s left is frozen on every chain,
   and every later sample of the burst, its preambles included, is
   corrected with it.
#. At the decision the window freeze hands over to ``cond_dc_hold`` with
   no gap, and the estimate stays frozen to 1,024 samples past the
   burst's end time.
#. When ``cond_dc_hold`` falls, the loop resumes from the estimate that
   slot s left, so no sample of the burst enters it.

The end time comes from the decided timing, which can lie up to CP samples
early inside the CP, so the burst's last samples can arrive up to CP
samples after it. The 1,024 samples, the largest legal CP, keep them out
too. With a zero DC offset even a few data samples would pull acc below
zero, and dc = acc >>> k then reads -1 LSB, which is N LSB at the bin
nearest minus the carrier offset.

The hold is common to all chains because a burst reaches every antenna,
including chains outside its mask. Back-to-back bursts may differ in their
masks, and a chain that learned from an earlier burst outside its mask would
carry that burst's preamble into a later burst that uses the chain.

A window that closes without a detection drops the samples from s to its
close as well, so an empty window holds the loop for up to
N + CP + 32 + W + 2 span + (K - 1) S (N + CP) samples plus the decision
time. With K = 5, S = 255 and N = 4,096 that is about 5.2 million samples. The
loop learns only from samples outside every armed window's span and every
bound burst, so with windows back to back the estimate stays at the value
frozen before the first of them.
A clear during a freeze leaves the cleared estimate frozen, so a burst
shortly after a clear gets that estimate rather than its own preamble. The
estimate is in input units at the gain of slot s (of slot b for an old
snapshot), so a gain step between then and the burst leaves it at the old
gain. A burst that no window finds is learned like any other signal.

Worked cases
~~~~~~~~~~~~

The cases below assume one sample per cycle.

* One burst after 8,000 samples of silence, N = 2,048, CP = 32, K = 2,
  S = 2, window position d = 8,000 in a window that opens there. Then
  s = 8,000 - 4,160 - 32 = 3,808, and the burst's first sample is 5,921.
  Every sample from 3,809 on, both pairs and the data, is corrected with
  the estimate of slot 3,808, which holds only silence.
* K = 5 with S = 255 and N = 4,096, CP = 1,024. The freeze lasts from s
  through the four earlier pairs, about 4 x 255 x 5,120 samples, to the
  decision and then the burst's end time.
* Back-to-back bursts one CP apart. Burst A is bound, so ``cond_dc_hold``
  is high until its end time e and the DC stage sees it low from sample
  e + 8. The next window is armed at A's decision and its burst B starts
  at e + CP. With B's position at the window's start,
  s = e + CP + N + CP - 1 - 2(N + CP) - 32 = e - N - 33 for B's N, which
  lies inside A, so the snapshot slot is held by A and the
  freeze continues A's frozen estimate. B is corrected with an estimate
  that holds nothing of A or B, on every chain, and the loop learns
  nothing between the bursts. When A is short enough that the second term
  T + 32 applies, s still lies inside A's hold, and the held snapshot slot
  ignores its old bit.
* A window that opens late, with arm time T = 10,000, N = 4,096 and
  CP = 1,024. Then open = T + N + CP + 64 = 15,184 and s = T + 32 = 10,032,
  the second term, so the snapshot is old. The checkpoint slots before s are
  9,216 and 9,728, and slot 10,032 loads the estimate that checkpoint 9,216
  took, which holds slots up to 9,215. A noiseless burst that the window
  binds begins at 9,844 (T - 156) or later in the sweep. Its samples up to
  10,032 are corrected with the live estimate, and every later one with the
  estimate of slots up to 9,215. With T = 9,696 the snapshot slot 9,728 is
  itself a checkpoint slot, and it loads what checkpoint 9,216 took as well.
* A window with ``preset``. Its AGC hold rises at its commit, and the loop
  keeps learning until s, as for any window.
* A timeout or an abort, with or without a crossing. The freeze runs from
  s to the close two cycles after the decision (or after the abort is acted
  on), and the loop then resumes from the estimate that slot s left. A
  window that closes before its snapshot slot drops its pending time and
  never freezes.
* DC_EN written low and high again about 100 samples before a burst. If
  DC_EN goes high again before s, the estimate at s holds what the loop
  learned since, which is no sample of the burst. If it is low at s or
  later, the frozen estimate is the cleared one. An old snapshot loads the
  estimate of checkpoint b instead, which is the cleared one whenever
  DC_EN was low in the DC stage of slot b or later, because a clear
  empties C1 and C0 and only one checkpoint slot lies between b and s.
* Reset in mid-burst clears acc, the freeze, the pending time and every
  hold of the controller, so the next burst gets the estimate learned from
  the reset to its own snapshot slot.

A time jump on the input (``cond_time_err``) moves the snapshot slot to the
first slot at or past s, which can be a different sample, and the burst is
flagged ``time_err``.

Power meter
-----------

With ``CTRL.METER_EN`` set, the meter of each chain sums, over 2^m output
slots (m = ``METER.LOG2LEN`` clamped to 8..16), the output values i and q of
step 3 (blanked samples count as zero): ``S_pwr = sum(i^2 + q^2)``,
``S_i2 = sum(i^2)``, ``S_q2 = sum(q^2)``, ``S_iq = sum(i*q)``. At the end of
each window the words are replaced by

``PWR = S_pwr >> (m - 8)``, ``I2 = S_i2 >> (m - 8)``,
``Q2 = S_q2 >> (m - 8)``, ``IQ = S_iq >>> (m - 8)``

that is, the mean over the window in units of 2^-8 LSB^2 (floor). ``IQ`` is
signed. When the window's last slot is presented in cycle c, a register read
accepted in cycle c + 8 or later returns the new words. A window starts
with the first slot after METER_EN is set, and with METER_EN low the sums
are cleared and the words keep their last values (zero after reset).

The five read-only words per chain, in ``cond_stat`` order:

=====  ========  ========================================================
Word   Bits      Content
=====  ========  ========================================================
GAIN   [7:0]     Current gain word
GAIN   [8]       Hold of the chain
GAIN   [9]       A sample of the chain is being blanked
GAIN   [31:16]   Number of gain steps since reset, modulo 2^16
PWR    [31:0]    Mean of i^2 + q^2, unsigned, 2^-8 units
I2     [31:0]    Mean of i^2, unsigned, 2^-8 units
Q2     [31:0]    Mean of q^2, unsigned, 2^-8 units
IQ     [31:0]    Mean of i*q, signed, 2^-8 units
=====  ========  ========================================================

AGC loop
--------

The gain word is in steps of 0.5 dB, a higher word meaning more gain. After
reset it is 64, the ``CTRL.GAIN`` reset value. Every event of the loop
happens at an output slot, so the loop is exact in slot counts whatever the
tvalid pattern. We call the cycle in which a slot is in the sums stage, four
cycles after its input cycle and one cycle before its beat leaves on
``cond_out_*``, the slot's event cycle. The loop of each chain works through
these steps at every slot, in this order.

**Period.** Slots are counted modulo P = ``AGC_TIMING.PERIOD`` (values below
32 act as 32). The slot with count 16 is the update slot and the slot with
count P-1 is the period's last slot. While ``AGC_EN`` is low the count is
held at zero, so the first slot after ``AGC_EN`` is set has count 0.

**Gain.** The slot's new gain word is the first that applies of:

#. ``CTRL.GAIN`` while ``AGC_EN`` is low,
#. the pending preset word (see below),
#. ``clamp(gain + s, 0, 255)`` at the update slot, when a decision is
   pending and the chain's ``cond_hold`` is low in the event cycle,
#. the old word.

A slot whose new word differs from the old one is a step, and it is called
the step slot. The new word is on ``cond_agc_gain`` from the cycle after the
event cycle, which is the cycle in which the step slot's beat leaves.

**Settle.** Let n be the number of output slots since the last step slot,
counting the step slot as 0. It saturates at 2^18 - 1, which is also its
value after reset. The slot is blanked when L <= n < L + S, where L is
``AGC_TIMING.LATENCY`` and S is ``AGC_SETTLE.SETTLE``. A blanked sample
leaves as zero with its ``cond_out_blank`` bit set. A new step restarts n,
so a step during the settle period extends it.

**Offset.** Each chain keeps a loop offset o and a pending sum q, both 10
bits wide and taken modulo 1,024. Where its sign matters, q is read as a
signed number from -512 to 511. In a step slot whose new word comes from
rule 3, q takes q + (new word - old word). In a step slot whose new word
comes from rule 1 or rule 2 (a manual change or a preset), q is cleared.
Then o takes o + q and q is cleared in a slot whose n equals L while q is
positive, and in every slot whose n equals L + S. ``cond_out_offset``
carries o as it stands after these rules in the slot, in the beat of that
slot.

So o sums the loop's own steps in gain codes. A step up moves o in the
first slot of its settle blanking, and a step down in the first slot after
it. The new word shows on ``agc_gain`` five cycles after its step slot and
the front end applies it at least L samples after that, so the settle
samples carry a mix of the two gains. With this rule the coarse detector
compensates them with whichever offset makes them quieter, and no sample of
the transition comes out louder than the settled level. With S = 0 both
rules fall in the same slot, and with L = 0 a step up moves o in its own
slot. A preset or a manual change sets a level on purpose and does not move
o. When a second step comes before the first has moved o, o moves once, by
the sum of the updates since the last manual change or preset. A disabled
chain keeps o and q cleared, and its ``cond_out_offset`` is zero.

The offset of a window stays within 255 codes of its reference (coarse
detector document, Gain compensation) because the word is limited to 0 to
255. That no longer holds if software clears and sets ``AGC_EN`` inside a
window. For example, three round trips in which the loop climbs from 64 to
255 after ``CTRL.GAIN`` = 64 was restored move o by 573, which the detector
reads as -451 codes. Software should change ``AGC_EN`` only between windows.

**Measure.** The slot adds i^2 + q^2 of its output (step 3 of the datapath)
to the period sum ``S`` and one to the count ``C`` when its count is at
least 16 and n >= L + S. Such a slot is never blanked. At the period's last
slot, S and C (that slot included) are passed to the decision and cleared.
While ``AGC_EN`` is low S and C stay zero. S fits in 40 bits and C in 16
bits for every period.

**Decision.** With ``log2a(0) = 0`` and, for x >= 1, ``log2a(x) = 256*p +
f`` where p = floor(log2 x) and f is the 8 bits below the leading one (x
shifted so that its leading one lands at bit 8, bits [7:0]), the error is

``e = TARGET - (log2a(S) - log2a(C))``

in Q8.8 log2 units of mean power. If C is zero or ``|e| <= 8 * DEADBAND``
the step is zero. Otherwise the step in gain codes is
``s = (6*e + (e >>> 6) + 128) >>> 8`` (about 3.01 dB per log2 unit,
0.5 dB per code), clamped to [-MAXSTEP, MAXSTEP]. The decision is pending
from the period's last slot to the next update slot, where it is used or,
with the hold high, dropped. It is cleared while ``AGC_EN`` is low, so the
first update slot after ``AGC_EN`` is set never steps. The decision takes
nine cycles, which is always less than the 17 slots to the update slot.

**Preset.** A ``cond_preset_valid`` pulse in cycle p makes
``cond_preset_gain`` the chain's pending preset. It is applied at the first
slot whose event cycle is p + 1 or later, and wins over an update in that
slot. The hold has no effect on a preset: the controller sends a window's
preset while that window's own hold is already high, and the preset must
still land. A pulse while ``AGC_EN`` is low is ignored, and a pending preset
is dropped when ``AGC_EN`` goes low. A second pulse before the application
replaces the word. A pulse in the event cycle of an application stays
pending for the next slot.

The front end applies a word at least L input samples after it changes. The
input samples run ahead of the output by the unit's latency, so the settle
blanking starts no later than the new gain reaches the samples.

For example, with P = 64, L = 5, S = 10 and a step at the update slot
(count 16) of some period, slots 21 to 30 of that period are blanked, slots
31 to 63 are measured (33 slots), and the next update slot, 17 slots later,
uses the decision on those 33 slots. If the step takes the word from 70 to
66, q becomes -4 in slot 16, and o falls by 4 in slot 31, the first slot
after the blanking. A step from 66 to 70 would move o in slot 21 instead.

Hold and timing at the ports
----------------------------

The hold is set by the burst controller (see the AGC hold section of its
document). A chain's ``cond_hold`` stops its AGC loop only. The DC estimate
follows the freeze and hold of `DC estimate of a burst`_. Presets and a manual gain change still apply.

Inside the block the conditioner's inputs and its gain output are wired
straight to the ports: ``s_adc_*`` and ``sample_time`` are its inputs,
``agc_gain`` is ``cond_agc_gain`` and ``agc_hold`` is ``cond_hold``. For a
slot presented on ``s_adc_*`` in cycle c, the events fall in these cycles:

=====================================================  ==============
Event                                                  Cycle
=====================================================  ==============
Bit of ``cond_tvalid_err``                             c + 1
DC freeze, checkpoint, load and ``cond_dc_hold``       c + 1
applied (DC stage)
``cond_time_err``                                      c + 2
A read of ``CHAIN_ERR`` or ``IRQ_STATUS`` accepted     c + 2
from this cycle shows the tvalid error
``irq`` high for the tvalid error (bit enabled)        c + 3
A read accepted from this cycle shows the time error   c + 3
``agc_hold`` sampled for an update (event cycle)       c + 4
``irq`` high for the time error (bit enabled)          c + 4
A step of the slot shows on ``agc_gain``               c + 5
The slot's beat leaves on ``cond_out_*``               c + 5
=====================================================  ==============

So a model that watches the ports can place every step: a change of a
chain's ``agc_gain`` word in cycle t is a step at the slot presented in
cycle t - 5, and blanking and measurement follow from the step slots. A
step that the model's own loop does not predict must be a preset, and the
burst controller's document gives when a preset is sent.

Registers
---------

Conditioner words per chain, at ``COND_BASE + 0x40*c + 4*word``. Field
positions and reset values:

========== ======= ========== ======= ==============================================
Word       Bits    Field      Reset   Meaning
========== ======= ========== ======= ==============================================
CTRL       [0]     DC_EN      1       DC removal on
CTRL       [1]     IQ_EN      0       IQ correction on
CTRL       [2]     AGC_EN     0       AGC loop on
CTRL       [3]     METER_EN   1       Power meter on
CTRL       [15:8]  GAIN       0x40    Gain word with AGC_EN low, and after reset
DC         [3:0]   SHIFT      10      Leaky integrator shift k
IQ_A       [15:0]  A11        0x4000  I from I, Q2.14 signed
IQ_A       [31:16] A12        0       I from Q, Q2.14 signed
IQ_B       [15:0]  A21        0       Q from I, Q2.14 signed
IQ_B       [31:16] A22        0x4000  Q from Q, Q2.14 signed
AGC_TARGET [15:0]  TARGET     0x1200  log2 of the target mean power, Q8.8 (18.0)
AGC_TARGET [23:16] DEADBAND   0x10    Dead band, Q3.5 log2 units (0.5, about 1.5 dB)
AGC_TARGET [31:24] MAXSTEP    4       Largest step per update in gain codes
AGC_TIMING [15:0]  PERIOD     1024    Update period P in samples (at least 32)
AGC_TIMING [31:16] LATENCY    64      Front-end latency L in samples
AGC_SETTLE [15:0]  SETTLE     64      Settle period S in samples
METER      [4:0]   LOG2LEN    16      Meter window 2^m samples, m clamped to 8..16
========== ======= ========== ======= ==============================================

Bits not listed read as written and have no effect. The conditioner's words
are not shadowed. A write accepted in cycle t reaches ``cond_cfg`` in cycle
t + 1 and the unit's own configuration registers in cycle t + 2. The slot
presented in cycle t + 1 is the first to use the new word in every stage.
Slots presented earlier that are still in the pipeline can see it in
their later stages (the IQ products of the slot presented in cycle t, for
example).

Verification
------------

The unit testbench (``dv/unit/cond``) replays per-cycle stimulus (random
tvalid gaps, a disagreeing chain, sample-time jumps, hold, presets and a
manual gain change on a chain without AGC) and compares every output, gain
word and error pulse in every cycle, and the meter snapshots, with values
computed from this document by ``dv/unit/cond/gen_cond.py``. The AGC step
itself comes from the reference model. The bound checker
(``dv/checkers/mch_cond_chk.sv``) asserts the fixed latency, blanked and
disabled samples being zero, the tvalid error pulses and gain changes only
at output slots. It also asserts that ``cond_out_raw`` equals
``cond_out_data`` in every slot that is not blanked, and that a chain's
``cond_out_offset`` moves only in the beat of a slot whose n equals L or
L + S. The unit testbench
compares ``cond_out_raw`` and ``cond_out_offset`` in every beat as well.

==========================  ====================================================
Test                        Contents
==========================  ====================================================
cond_agc                    Short AGC periods (64 to 112 slots), steps, settle
                            blanking, a preset while the chain is held
cond_long_period            Periods of 1,024 slots
cond_very_long_period       Periods of 36,000 slots, with the loud part of the
                            signal in slots beyond 32,768, which must be
                            measured
cond_edges                  Gain words driven into both clamps, IQ outputs into
                            both saturations, meter lengths below 8 and above
                            16, and a chain with its meter off
cond_dc_snapshot            The DC snapshot slot, window freeze, close and DC
                            hold, case by case
==========================  ====================================================

Every test also holds chain 3 for 600 of every 1,200 cycles, raises the DC
hold for 700 of every 2,100 cycles, and sends snapshot times and closes.
``cond_dc_snapshot`` works the rules of `DC estimate of a burst`_ one by
one: a pending time replaced before its slot, a time already passed, a
snapshot slot that is held, a close before the snapshot slot, a close in
the snapshot slot's cycle, a close that hands over to the DC hold, an AGC
hold without the DC hold and the reverse, DC_EN low across a snapshot slot
and during a freeze, and tvalid gaps around the snapshot slot. Chain 2 is
disabled throughout. The expected values come from ``gen_cond.py``, which
implements this document.

The unit tests hold the RTL to this document but cannot show that the
estimate is a good one. The top-level tests compare the RTL with the
reference model on bursts that expose preamble content in the estimate:
several pairs after silence, back-to-back bursts on four chains with
different masks, and a clear of DC_EN shortly before a burst.

Reset
-----

Reset clears the pipeline, the DC accumulators and their checkpoints, the
pending snapshot time with its old bit and the window freeze, the meter and
the AGC state (the loop offset and its pending sum included), and sets every
gain word to 64 (the ``CTRL.GAIN`` reset value). So ``cond_agc_gain`` shows
0x40 on every chain while reset is asserted and in the first cycle after its
release, and keeps that value until the first step. The first slot after
reset never raises ``cond_time_err``.
