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
cdet_in_data        in      4 x 24      Samples {Q, I}, 12-bit signed parts
cdet_in_blank       in      4           Blank flags, a blanked sample counts as zero
cdet_arm_valid      in      1           Reconfigure for the window of ``cdet_arm_ctx``
cdet_arm_ctx        in      MCH_CTX_W   Context of the armed window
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
chain mask (bits [23:20]) and the energy floor f = ``DET_FLOOR[15:0]``
(shadow word 15). Cycle v is the arming. The new configuration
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

For chain c the input r_c(d) is the 12-bit complex sample, or zero when the
chain's mask bit is clear or its blank flag is set. r_c(d) is also zero for
every d before the first sample of the configuration. A product a b* of two
complex integers is (a_I b_I + a_Q b_Q) + j (a_Q b_I - a_I b_Q).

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

The denominator is den = max(2 EH(d), EF(d)). Within N/2 + CP samples of a
short preamble's last sample the N/2-sample window of EH holds samples of
the burst only, whatever precedes or follows the burst, so a noiseless burst
sees one constant denominator over the whole edge-search span. EF bounds the
metric by 3 where EH collapses, for example after the end of a burst. The
same denominator scales the lags.

When den = 0, or den is below the energy floor (see below), the metric and
the lags are zero. Otherwise, with every shift of a negative number an
arithmetic (floor) shift:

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
way, a beat is zeroed when the mean energy per enabled chain and sample,
taken over the N samples of EF or twice over the N/2 samples of EH, is below
f. The comparison is exact, and f = 0 never zeroes a beat. floor_den is
formed from the record in the cycles after the arming, and the comparison
sits in the second stage of the normalisation next to the test for den = 0,
so the latency does not change. Blanked samples count as zero in den but
not in C.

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
