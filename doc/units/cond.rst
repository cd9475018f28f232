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
cond_dc_snap_valid     in    1             Pulse: ``cond_dc_snap_time`` is a window's snapshot time
cond_dc_snap_time      in    64            Sample time of the DC snapshot slot
cond_dc_restore        in    1             Pulse: every chain's DC accumulator returns to its snapshot
cond_dc_hold           in    1             DC hold, common to all chains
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
   subtracted). A slot is held when ``cond_dc_hold`` is high, which holds
   all chains at once (see `DC estimate of a burst`_). The hold is sampled
   in the cycle after the slot's input cycle, when the slot is in the DC
   stage. With DC_EN low, ``y = x`` and acc and its
   snapshot are cleared. A disabled chain keeps acc and its snapshot
   cleared.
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

The burst controller raises a chain's hold at the coarse detector's
crossing, which comes about CP + N/2 samples after the start of the burst
(672 samples at N = 1,024 and CP = 128). By then the loop has integrated
several hundred samples of the preamble, mostly the short preamble's
subcarrier nearest DC, and an estimate frozen at that point would be
subtracted from the rest of the burst as a false DC offset. After
derotation it lands on the transmitted bin at minus the carrier offset,
inside the band, where the channel estimate cannot follow it and the noise
variance counts it. At 30 dB SNR and N = 1,024 that raised the mean noise
variance by 1.5 dB and single bursts by up to 5 dB.

We therefore subtract from a burst an estimate taken before its first
sample, and we keep the burst's samples out of the estimate afterwards. The
burst controller sends, for every window it arms, a snapshot time
s = open - N - CP - 32 (controller document, DC snapshot and restore). A
burst's window position is the last sample of its first short preamble
(interface document, Job descriptors), and the window's positions begin at
``open``, so a burst whose position lies in the window has no sample before
open - N - CP + 1, 33 samples after s. Each chain keeps one snapshot
``snap`` of each accumulator, 28 bits, cleared with acc. (A burst found at
the window's first position whose true position lies more than 32 samples
before ``open`` can have samples before s. Such a burst belongs to an
earlier window.)

**Snapshot.** A ``cond_dc_snap_valid`` pulse in cycle p makes
``cond_dc_snap_time`` the pending snapshot time from cycle p + 1, and
replaces a time that is still pending. The snapshot slot is the first slot
presented in cycle p or later whose sample time is at least the pending
time. In the cycle after the snapshot slot's DC stage, the snap of every
chain takes acc, which then includes the snapshot slot's own update (or
its frozen value, when the slot is held), and the time is no longer
pending. A pulse in the cycle of the snapshot slot's DC stage does not stop
that snapshot, and its own time is pending afterwards. The controller's
timing makes the snapshot slot the slot with sample time s whenever the
sample time advances by one per slot.

**Restore.** A ``cond_dc_restore`` pulse in cycle r loads every chain's acc
with its snap at the end of cycle r. A slot in the DC stage in cycle r
forms y from acc as it was. The controller sends the pulse for every
crossing of an armed window, in the cycle in which the crossing raises
``cond_dc_hold`` (and ``cond_hold``), so that slot is the first one held by
the crossing.

**DC hold.** The controller raises ``cond_dc_hold`` at a crossing, together
with the restore, and keeps it high for as long as the hold of that
crossing's window stays set (until the burst's end time, or until the
window closes without a detection). It is the OR of these holds over all
windows in flight, whatever their chain masks.

**Clear.** In a cycle with DC_EN low, or with the chain disabled, acc and
snap are cleared, whatever else happens in that cycle. Reset clears acc,
snap and the pending time. A snapshot and a restore in the same cycle
exchange acc and snap. The controller never sends them that close, because
a crossing comes at least N/2 + 76 samples after its window's snapshot
slot.

A burst that is detected therefore goes through these steps:

#. Up to the snapshot slot the loop learns as usual. The snapshot holds
   nothing of the burst.
#. From the snapshot slot to the crossing the loop learns the burst's
   preambles, every pair before the last and the last up to the crossing.
#. At the crossing acc returns to the snapshot, and the held slots from the
   crossing to the burst's end time subtract that estimate and leave acc
   as it is.
#. When the hold falls, the loop resumes from the snapshot, so nothing of
   the burst from the snapshot slot to its end stays in the estimate.

The end time comes from the decided timing, and the DC stage sees the fall
8 samples after it (controller document, At the ports). A burst timed d
samples early inside its CP therefore leaves its last d - 8 data samples,
and never a preamble sample, to the loop.

The DC hold is common to all chains because a burst reaches every antenna,
including chains outside its mask. Back-to-back bursts may differ in their
masks, and a chain that learned from an earlier burst outside its mask would
carry that burst's preamble into a later burst that uses the chain.

The DC hold starts at the crossing and not with ``cond_hold``, because a
window with ``preset`` set raises its AGC hold at its commit, whose cycle
depends on when the window before it closed. A DC hold from the commit would
make the snapshot, and every estimate after it, depend on that cycle. From
the crossing on, the DC hold and the restore fall on samples that the
crossing places, and the snapshot slot on the sample s, so the estimate
depends on samples only. Until its crossing a preset window's chains keep
learning, as any other window's do.

When an earlier burst still holds at the snapshot slot, the snapshot
copies the frozen estimate, which is clean because it was restored at that
burst's own crossing. If that hold is still high at the crossing, acc has
not moved since the snapshot and the restore changes nothing. Otherwise
the loop learned the gap and the new burst's preambles after the fall, and
the restore drops them.

A window that closes without a crossing (a timeout or an abort before the
crossing) sends no restore, and the loop keeps what it learned, because no
burst was detected. A clear between the snapshot and the crossing clears
snap as well, so the burst gets the cleared estimate rather than its own
preamble. The estimate is in input units at the gain of the snapshot slot,
so a gain step between the snapshot and the burst leaves it at the old gain.
A burst that no window detects is learned like any other signal.

Worked cases
~~~~~~~~~~~~

The cases below assume one sample per cycle and the sample times of the
controller document (At the ports), where a crossing's hold is seen by the
DC stage from sample c + 44 for a crossing at sample c.

* One burst after 6,000 samples of silence, N = 2,048, CP = 32, K = 2,
  S = 2, window position d = 6,000 (a window that is not late). Then
  s = 6,000 - 2,080 - 32 = 3,888, and the burst's first sample is 3,921.
  The crossing comes in the last pass, near the second pair's short
  preamble, about 2 x 2,080 + 1,024 samples after d. Slot c + 44 is held and
  formed from acc as it was, and from slot c + 45 on every slot of the
  burst subtracts the estimate of slot 3,888.
* K = 5 with S = 255 and N = 4,096, CP = 1,024. The crossing comes about
  4 x 255 x 5,120 + 3,072 samples after the burst's start. The snapshot
  register keeps slot s for as long as that takes.
* Back-to-back bursts one CP apart. Burst A is bound and held until its
  end time e, and the DC stage sees its hold low from sample e + 8. The
  next window is armed at A's decision. Its burst B starts at e + CP, and
  with B's position at the window's start s = e + CP - 33. For CP up to 40
  the snapshot slot is held and copies A's frozen estimate. For a larger CP it copies that estimate plus what
  the loop learned from e + 8 to s, which is silence between the bursts.
  B's preamble is learned from e + 8 on and dropped at B's crossing.
* A window that opens late, with arm time T. Then open = T + N + CP + 64
  and s = T + 32, later than any slot the conditioner can still compare
  when the time arrives (controller document, DC snapshot and restore).
* A window with ``preset``. Its AGC hold rises at its commit, but the DC
  hold does not, so the snapshot slot s is an unheld slot unless an
  earlier burst holds. At the crossing the restore and the DC hold come as
  for any window, although ``cond_hold`` is already high.
* A timeout without a crossing, and an abort before the crossing: the
  snapshot is taken if its slot comes before the next window's time
  arrives, and nothing loads it. An abort after the crossing: the restore
  has happened, the hold falls two cycles after the abort is acted on, and
  the loop resumes from the snapshot.
* An earlier burst's hold still high at the crossing: acc equals snap, and
  the restore changes nothing.
* DC_EN written low and high again about 100 samples before a burst. If
  DC_EN is low at the snapshot slot, snap is zero. If it goes low after the
  snapshot slot, snap is cleared then. If it is high again before the
  snapshot slot, snap holds what the loop learned since, which is no
  sample of the burst. In each case the restore gives the burst no sample
  of its own preamble.
* Reset in mid-burst clears acc, snap, the pending time and every hold of
  the controller, so the next burst gets the estimate learned from the
  reset to its own snapshot slot.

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
document). While ``cond_dc_hold`` is high the DC estimates of all chains
are frozen, and while a chain's own ``cond_hold`` is high its AGC loop makes
no update. Presets and a manual gain change still apply.

Inside the block the conditioner's inputs and its gain output are wired
straight to the ports: ``s_adc_*`` and ``sample_time`` are its inputs,
``agc_gain`` is ``cond_agc_gain`` and ``agc_hold`` is ``cond_hold``. For a
slot presented on ``s_adc_*`` in cycle c, the events fall in these cycles:

=====================================================  ==============
Event                                                  Cycle
=====================================================  ==============
Bit of ``cond_tvalid_err``                             c + 1
``agc_hold`` sampled for the slot's DC stage           c + 1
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
==========================  ====================================================

Every test also holds chain 3 for 600 of every 1,200 cycles, raises the DC
hold for 700 of every 2,100 cycles, and sends snapshot times and restores.
``cond_dc_snapshot`` works the rules of `DC estimate of a burst`_ one by
one: a pending time replaced before its slot, a time already passed, a
snapshot slot that is held, a restore with the chains held and unheld, an
AGC hold without the DC hold and the reverse, a snapshot and a restore in
one cycle, DC_EN low across a snapshot and across a restore, and tvalid
gaps around the snapshot slot. Chain 2 is disabled throughout. The expected values come from
``gen_cond.py``, which implements this document.

The unit tests hold the RTL to this document but cannot show that the
estimate is a good one. The top-level tests of the verification plan
(Corner cases, DC estimate of a burst) compare the RTL with the reference
model on the bursts that exposed the preamble content: several pairs after
silence, back-to-back bursts on four chains with different masks, and a
clear of DC_EN shortly before a burst. They check that the noise variance
stays at its floor and every bin is decoded.

Reset
-----

Reset clears the pipeline, the DC accumulators, their snapshots, the
pending snapshot time, the meter and the AGC state (the loop offset and its pending
sum included), and sets every gain word to 64
(the ``CTRL.GAIN`` reset value). So
``cond_agc_gain`` shows 0x40 on every chain while reset is asserted and in
the first cycle after its release, and keeps that value until the first
step. The first slot after reset never raises ``cond_time_err``.
