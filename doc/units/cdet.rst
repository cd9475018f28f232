Coarse detector
===============

The coarse detector (``mch_cdet``) turns the conditioned stream of the four
chains into the normalised multi-lag Schmidl-Cox metric M(d) and three
normalised complex lag correlations, one set per input sample. It follows
the multiple-correlation metric of *Timing and frequency synchronization in
ultra-high-speed OFDM links* (chapter 2, section 2.1): the short preamble
repeats four times, so the products at lags N/4, N/2 and 3N/4 all add up
coherently on its plateau. The double correlator consumes the metric and the
lags in the same order, one beat per input sample.

Everything is exact integer arithmetic up to the three magnitudes. Running
sums are cleared when a window is armed, and every delayed tap that was not
yet rewritten since then reads as zero. The sums therefore always equal
their windowed definition with every sample before the arming taken as zero,
and stale RAM contents or random initial state never reach the output.

Ports
-----

==================  ======  ==========  ========================================================
Port                Dir     Width       Description
==================  ======  ==========  ========================================================
cdet_in_valid       in      1           Conditioned sample of every chain (``cond_out_valid``)
cdet_in_time        in      64          Its absolute sample time
cdet_in_data        in      4 x 24      Samples before blanking {Q, I} (``cond_out_raw``)
cdet_in_offset      in      4 x 10      Loop offset per chain (``cond_out_offset``)
cdet_arm_valid      in      1           Reconfigure for the window of ``cdet_arm_ctx``
cdet_arm_ctx        in      MCH_CTX_W   Context of the armed window
cdet_arm_open       in      64          O, first position of pass 0's window (``ctrl_arm_open``)
cdet_rec_*          out/in              Record read port (controller document, Record store)
cdet_met_valid      out     1           One beat per input sample
cdet_met_time       out     64          Sample time d of the beat
cdet_met_first      out     1           First beat of the armed configuration
cdet_met_metric     out     18          M(d), unsigned, 16 fraction bits
cdet_met_lags       out     3 x 32      Normalised lags, lag k at [32(k-1) +: 32] as {Q, I}
==================  ======  ==========  ========================================================

Configuration
-------------

``cdet_arm_valid`` in cycle t asks the record store for the record of
``cdet_arm_ctx``. The record arrives in a cycle v, at most t + 10, and the
unit takes from it the FFT size N = 2^nlog2 (descriptor bits [19:16]), the
chain mask (bits [23:20]), the CP (bits [43:32]) and the energy floor
f = ``DET_FLOOR[15:0]`` (shadow word 15). It latches ``cdet_arm_open`` in
cycle t. Cycle v is the arming. The new configuration
starts with the first sample presented with ``cdet_in_valid`` in cycle v+2
or later. We call that sample index c = 0 and count every later sample.
Samples presented in cycles v-2 to v+1 give no beat, because the arming
flushes the delay line. Samples between ``cdet_arm_valid`` and the arming
run with the old configuration. Beats of earlier samples
still leave the pipeline with the old configuration, ahead of the beat
marked ``cdet_met_first``. The floor follows the same rule: every beat from
the one marked ``cdet_met_first`` on is compared with the new floor, and
every beat ahead of it with the floor of the previous arming. Before the
first arming after reset the unit runs with N = 256, all chains masked and
f = 0, and produces zero metrics. The record port holds one read, so an
arming must not come before the record of the previous arming has arrived.
The controller arms far apart, and the unit's checker asserts the rule.

Per-sample arithmetic
---------------------

For chain c the input r_c(d) is the compensated sample of the next
section, or zero when the chain's mask bit is clear. r_c(d) is also zero for
every d before the first sample of the configuration. A product a b* of two
complex integers is (a_I b_I + a_Q b_Q) + j (a_Q b_I - a_I b_Q).

Gain compensation
~~~~~~~~~~~~~~~~~

The AGC loop may step a chain's gain inside a preamble before the crossing
raises the hold. The unit therefore rescales every sample of a chain to the
loop offset of a reference sample, so that the loop's steps cancel. The
reference sample is the sample of index 0 for every sample before the
relatch sample, and the relatch sample itself from there on. The relatch
sample is the first sample of the configuration whose time is at least
R = O - (3N + 3CP) / 2, which can be the sample of index 0 itself. For chain
c, let o_ref be its ``cdet_in_offset`` in the reference sample and o its
offset in the current sample. Then:

#. k = o_ref - o, taken modulo 1,024 into [-512, 511] and then limited to
   [-96, 96].
#. e = floor(k / 12) and j = k - 12 e, so that -8 <= e <= 8 and
   0 <= j <= 11.
#. f = COMP[j] 2^(e + 8), with COMP[j] = floor(16384 10^(j / 40) + 1/2).
#. Each part v of the sample (I and Q) becomes
   sat12((v f + 2^21) >>> 22).

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
j      0      1      2      3      4      5      6      7      8      9      10     11
COMP   16384  17355  18383  19472  20626  21848  23143  24514  25967  27506  29135  30862
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

With k = 0 the sample passes unchanged. A code is 0.5 dB, so k = 4 after a
step of the loop from word 70 to 66 multiplies by 1.259 (20626 / 16384). The
factor 2 stands for 12 codes, which is 0.02 dB more than 6 dB, so k = 96
gives 48.16 dB instead of 48 dB. Presets and manual changes do not move o
(conditioner document, Offset), so they reach the metric as level steps.

The curve of pass 0 starts at B = O - span, its metric reaches N - 1 and
CP/2 - 1 samples further back, and span is at most N/2 + CP. So no metric
beat that pass 0 reads mixes samples from both sides of the relatch sample,
and the change of reference is invisible there. Taking the reference that
late keeps the compensated samples at the gain that the loop had just
before the burst, even when the window was armed long before it, for
example at the decision of a loud burst that held the loop while the
window's descriptor waited in the queue. Later passes keep the same
reference. The reference is taken again at every arming, so nothing carries
over from an aborted or timed-out window.

The samples of a settle period are not blanked here. The conditioner moves
the offset at the start of the blanking for a step up and after it for a
step down, so a sample of the front end's transition is compensated to a
level between the settled level and the level the step left behind, and
never above both. Every sum below, and everything compared with them (the
energy floor included), is formed from the compensated samples.

Sums over the enabled chains:

==========  ===================================================================  =========
Sum         Definition                                                           Width
==========  ===================================================================  =========
P1(d)       sum over c, n = 0 .. 3N/4-1 of r_c(d-n) r_c(d-n-N/4)*                 38 signed
P2(d)       sum over c, n = 0 .. N/2-1 of r_c(d-n) r_c(d-n-N/2)*                  38 signed
P3(d)       sum over c, n = 0 .. N/4-1 of r_c(d-n) r_c(d-n-3N/4)*                 38 signed
EF(d)       sum over c, n = 0 .. N-1 of abs(r_c(d-n))^2                           38
EH(d)       sum over c, n = 0 .. N/2-1 of abs(r_c(d-n))^2                         38
==========  ===================================================================  =========

They are kept as running sums. Each sample adds the products of r(d) with
the taps at N/4, N/2 and 3N/4 and subtracts the products that left the
window, recomputed from the taps (for P1 the term r(d-3N/4) r(d-N)*, for P2
r(d-N/2) r(d-N)*, for P3 r(d-N/4) r(d-N)*, for EF abs(r(d-N))^2 and for EH
abs(r(d-N/2))^2). No sum can overflow its width.

Magnitudes
~~~~~~~~~~

Each lag's magnitude is approximated from a = abs(Re P) and b = abs(Im P)
with h = max(a, b) and l = min(a, b)::

    mag = max(h, h - (h >> 3) + (l >> 1))

The approximation lies between -3.0% and +0.8% of the true magnitude. Its
error depends only on the phase of P, which is nearly constant across the
plateau of one burst, so it does not move the edges. Then
Q(d) = mag1 + mag2 + mag3.

Normalisation
~~~~~~~~~~~~~

The denominator is den = 2 EH(d), twice the energy of the last N/2
samples. The same denominator scales the lags.

Over the left half of the edge-search span, up to N/2 + CP samples before a
short preamble's last sample, the window of EH holds two periods of the
short preamble and nothing else, so a noiseless burst sees one constant
denominator over its left flank, whatever came before it. Over the right
half EH holds samples of the burst only.

EF only guards the metric where EH collapses. After the end of a burst EH
falls well before EF, and the random products of the burst's last samples
over a small 2 EH could form a false peak in an empty window. A beat is
therefore zeroed, metric and lags, when::

    EF(d) > 2 EH(d) + (EH(d) >> 1) + (EH(d) >> 2)

that is when EF exceeds 2.75 EH, so every beat from about N/5 samples after
a burst's end is zero until the energy settles again. On the left flank of
a burst that follows a louder one, EF also holds the older, louder samples
and the test zeroes the far part of the flank. With the reset left edge
this leaves the timing inside the CP up to the level step that the
interface document supports. Where a beat is not zeroed, the Cauchy-Schwarz
inequality over the four quarters of the window of EF gives Q <= 2.04 den,
so M stays below 2.1.

When den = 0, when den is below the energy floor (see below) or when the
test above holds, the metric and the lags are zero. Otherwise, with every
shift of a negative number an arithmetic (floor) shift:

#. k = floor(log2 den), 0 .. 37.
#. m = den >> (k - 17) for k >= 17, else den << (17 - k). m is in
   [2^17, 2^18).
#. Seed y0 = RECIP[(m >> 9) & 255] with
   RECIP[i] = floor(2^26 / (513 + 2 i) + 1/2), 17 bits.
#. Newton step: t = (m y0) >> 17, e = 2^18 - t, y = (y0 e) >> 17. y is below
   2^17 and approximates 2^17 / (m 2^-17).
#. Q' = Q >> (k - 15) for k >= 15, else Q << (15 - k), limited to
   2^18 - 1.
#. M(d) = min(2^18 - 1, (Q' y + 2^15) >> 16).
#. For each part v of P1, P2 and P3: v' = v >> (k - 15) for k >= 15, else
   v << (15 - k), limited to [-2^17, 2^17 - 1]. The normalised part is
   (v' y + 2^17) >> 18, limited to [-2^15, 2^15 - 1].

M(d) is Q / den with 16 fraction bits, and a normalised lag is P / den with
14 fraction bits. On the plateau of a noiseless short preamble M = 1.5 and
the lags have magnitudes 0.75, 0.5 and 0.25. The limits are never reached
with legal inputs and are there for safety.

Energy floor
~~~~~~~~~~~~

The metric is a ratio, so it does not see how weak its input is. A constant
input of any size, even one LSB, has M = 1.5 like a preamble plateau. In a
noiseless scene the DC removal leaves such a constant after every burst,
and an empty window would otherwise find it as a burst. We therefore zero
the metric where the input carries too little energy to be a burst.

With C the number of chains set in the window's chain mask (0 to 4) and f
the unsigned field ``DET_FLOOR[15:0]`` in LSB² per chain and sample, the
floor of the denominator is::

    floor_den = f C N          (exact, below 2^30)

When den < floor_den the metric and the three lags of the beat are zero,
exactly as for den = 0. Otherwise the beat is computed as above. Put another
way, a beat is zeroed when the mean energy per enabled chain and sample
over the N/2 samples of EH is below f. The comparison is exact, and f = 0
never zeroes a beat. floor_den is formed from the record in the cycles
after the arming, and the comparison sits in the second stage of the
normalisation next to the test for den = 0 and the test of EF against
2.75 EH, so the latency does not change. Blanked samples count as zero in
den but not in C.

The reset value is f = 1,024 (``DET_FLOOR`` = 0x0000_0400), an RMS of 32 LSB.
It was chosen from the following energies per chain and sample:

=================================================  =============  ================
Input                                              LSB²           Against f
=================================================  =============  ================
DC residual in an empty window after a burst,      up to 137      7.5 times below
noiseless
Noise of the -3 dB targets (RMS 362 against a      130,900        128 times above
burst RMS of 256)
Noise of the 0 dB four-chain target                65,500         64 times above
A burst at the targets' RMS of 256                 65,500         64 times above
Noise of a 30 dB scene                             65.5           16 times below
=================================================  =============  ================

The residual was measured with the reference model's conditioner, at its
reset registers and with the demodulator DC offsets of the top-level
scenes, on noiseless four-chain scenes at N = 256, 1,024 and 4,096 with an
empty window 2N to 2N + 4,096 samples after a burst. The window's own hold
freezes the DC estimate, so the residual stays constant across the window.
Every window that found its residual as a burst had a mean residual between
1.7 and 103 LSB² over the four chains, and 137 LSB² on the worst chain.

The sums start from zero at the arming, so just after it den counts only
the c samples received so far. At -3 dB on one chain den stays below
floor_den for about the first N/256 beats, but those beats already have
M = 0 and zero lags, because every tap at a lag of N/4 or more reads zero
while c < N/4. At c = N/4, the first beat whose lags can be non-zero, 2 EH
holds N/4 noise samples and stands 64 times above floor_den at -3 dB and 32
times at 0 dB. The mean energy of N/4 >= 64 noise samples never comes near
that factor below its expectation, so the floor leaves every beat of the
target scenes as it was.

A 30 dB scene has its noise below the floor, so beats of pure noise give
M = 0 there. A burst at the targets' level lifts den above the floor once
N/128 of its samples are inside the N/2 samples of EH. The beats that the
floor can still zero therefore lie within N/128 samples of the burst's
start, which is N + CP - 1 samples before the peak, and neither the edge
search nor the peak search reaches them. A residual DC above 32 LSB RMS, or
a wanted burst below it, needs a different ``DET_FLOOR``.

The table RECIP is generated into ``rtl/cdet/mch_cdet_recip.v`` by
``rtl/cdet/gen_recip.py``.

Memory
------

Each chain keeps its taps in one ``mch_ram_sp`` of 512 words of 192 bits.
An entry holds the four taps {r(d-N/4), r(d-N/2), r(d-3N/4), r(d-N)} of one
position, and a word holds two entries, so the depth used is N/8 words. The
sample at index c reads entry c mod N/4 and writes back
{r(d), r(d-N/4), r(d-N/2), r(d-3N/4)}. Because the RAM is single-port, the
word of an even entry is read when its first sample arrives and written back
in a later cycle that has no read, after the odd entry's sample (see the
delay-line engine ``mch_acq_pairram``). A tap at lag L reads as zero while
c < L.

Why the metric sees compensated, unblanked samples
---------------------------------------------------

With a short AGC period the loop can step several times in one short
preamble. In the scene ``cond_timeout_idle`` (N = 256, CP = 32, P = 64,
L = 16, S = 24, 12 dB SNR, four chains) the third burst's preamble sees
three steps of -2 dB each on every chain, 28, 92 and 156 samples after the
start of its CP, and the crossing comes at 156. With the blanked zeros that
the metric saw before, the burst was decided 3 samples ahead of its CP. The
blanking is the larger part of that. Its 24 zeros come every 64 samples,
which is N/4, so they line up at all three lags and remove 72 of the 256
samples from the plateau's windows. EF then outweighs 2 EH, the plateau of
M drops from 1.41 to 1.15, and the left edge of T moves 32 samples earlier
while the right edge moves 3. A hold that rises earlier, on a lower arming
threshold, cannot cover a step in the first quarter of the preamble,
because the metric needs N/4 samples of the preamble before it starts to
rise. Holding from T = thr/4 on, the same burst is decided 11 samples ahead
of its CP.

The settle samples need care once they are no longer zero. The new word
reaches the samples five slots after n = L when L equals the front end's
latency, and the front end then ramps between the two gains. Compensated
with the new offset from n = L, the samples of a step down come out too
loud by up to the step, and a single -8 dB step late in the preamble
(``cond_agc_n256_q3_8db``) was decided at the very start of the CP. The
conditioner therefore moves the offset after the blanking for a step down.
A reference taken at the arming instead of the relatch sample lost whole
bursts. In the six-step scene of the table below the loop raised the gain
by 62 to 73 codes on the noise between the arming and the burst, so the
burst, compensated back to the arming's gain, was quantised away and the
window timed out at all 8 positions, with or without the energy floor. The
floor, which is absolute, would misjudge such samples as well.

The figures below come from the bit-true model with these variants applied
to a copy of it, in samples after the start of the short preamble's CP
(within 1 to CP is inside). They were taken with the earlier denominator
max(2 EH, EF), edges x = 0.25 and y = 0.15 and the earlier CP lower bounds,
and have not been measured again with the present ones. Each scene has four chains, L = 16, S = 24, and a
front end of latency 16 and settle 16. Ranges come from moving the burst
against the loop's period:

.. list-table::
   :header-rows: 1
   :widths: 40 8 8 16 14 14

   * - Scene
     - N
     - CP
     - Before
     - This unit
     - AGC off
   * - ``cond_timeout_idle``, third burst, P = 64, 12 dB SNR
     - 256
     - 32
     - -3
     - 11
     - 15
   * - ``cond_agc_n256_q0`` to ``q3``, one step each, P = 256, 15 dB SNR
     - 256
     - 32
     - not run
     - 14 to 17
     - not run
   * - ``cond_agc_n256_q3_8db``, one -8 dB step at 235, P = 256, 15 dB SNR
     - 256
     - 32
     - 7
     - 16
     - not run
   * - Six steps of -2 dB, 8 positions, P = 32, 40 dB SNR
     - 256
     - 16
     - 2 to 14
     - 6 to 9
     - 7
   * - ``cond_agc_n4096_q0``, one step, P = 256, 15 dB SNR
     - 4,096
     - 128
     - not run
     - 68
     - 66
   * - A step in almost every period, 4 positions, P = 32, 12 dB SNR
     - 4,096
     - 56
     - -14, 93, two timeouts
     - -24 to -16
     - 13 to 15

The last row is outside the CP with either input. With P = 32 and
L + S = 40 the loop measures only the last 8 slots of a period, steps in
almost every period, and three quarters of a long preamble are settle
samples. Without a DC offset in that scene the compensated timing is -17
and -16 against 15 and 13 with the AGC off, so the settle samples cost
about 30 samples there. The scene's DC offset scales with the gain, and
the DC estimate follows a step only over about 2^k slots, while the
snapshot loaded at the rise stays at the gain it was taken at (conditioner
document, DC estimate of a burst). That costs about 6 samples more. A DC
loop that rescaled its accumulator and snapshot at every step removed the
DC part in the model, and is not part of this design.

The compensation holds over the rest of the window from the relatch
sample. A gain that rises by many codes after it scales the samples down
and quantises them more coarsely, and one that falls drives them into the
12-bit limit, as the ADC itself would have clipped them at the old gain. A
limited periodic preamble stays periodic, so the plateau survives. Beyond
96 codes (48 dB) the rest of a step reaches the metric as before. Later
passes of a window with K > 1 keep the reference of pass 0, so a loop that
moves by tens of dB between preamble pairs scales them the same way.

The double correlator's unit testbench runs this unit too. Its case
``dcor_comp_steps`` has loop steps in both preambles of two windows, an
offset that wraps below zero, a step past the 96-code limit and steps
before and after the second window's arming that its relatch sample takes
in, all checked beat by beat against a transcription of this document.

Timing
------

The unit takes one sample per cycle and never stalls. A beat leaves exactly
``MCH_ACQ_CDET_LATENCY`` = 23 cycles after its sample was presented, and
beats keep the order and spacing of the input. ``cdet_met_time`` is the input time of
the sample whose sums the beat carries.

The double correlator's record of the metric starts with the beat marked
``cdet_met_first``, not after a warm-up. Until N samples of the new
configuration have passed, the sums are those of a signal that was silent
before the arming, which is exact when the previous burst has ended and
conservative otherwise.
