Double correlator
=================

The double correlator (``mch_dcor``) finds the timing of a burst inside the
arrival window of its descriptor. It correlates the coarse metric with
itself across half a cyclic prefix, which turns the plateau of M into a
single peak at the last sample of the short preamble, and accumulates that
curve over the K preamble pairs of the burst. On the last pass it finds the
peak, a right edge while the curve streams past and a left edge by a short
backward scan of the stored curve. The timing is the midpoint of the two
edges less a back-off. A window is found only when the peak reaches the
threshold, neither edge search is cut short of its span limit without an
edge, the decided position lies in the window's binding region and, for
K > 1, the first and last passes both see a pair of the burst at the peak.
This keeps bursts that lie before or after the window from being timed on
its flank. The method is the double Schmidl-Cox
correlation with its fractional edge rule and the averaging over preambles
of *Timing and frequency synchronization in ultra-high-speed OFDM links*
(chapter 2, sections 2.2 and 2.3).

Ports
-----

==================  ======  ==========  ========================================================
Port                Dir     Width       Description
==================  ======  ==========  ========================================================
dcor_met_*          in      beat        Coarse detector output: valid, time, first, metric, lags
dcor_arm_valid      in      1           Arm the window of ``dcor_arm_ctx``
dcor_arm_ctx        in      MCH_CTX_W   Context of the window
dcor_arm_open       in      64          O, first position of pass 0's window
dcor_arm_late       in      1           The window opened after its start (copied to the flags)
dcor_arm_lead       in      12          Lead λ of the opening (see Configuration)
dcor_abort_valid    in      1           Abort ``dcor_abort_ctx``
dcor_abort_ctx      in      MCH_CTX_W   Context to abort
dcor_rec_*          out/in              Record read port (controller document, Record store)
dcor_hold_valid     out     1           Pulse at the first threshold crossing of the last pass
dcor_hold_ctx       out     MCH_CTX_W   Its context
dcor_dec_valid      out     1           Decision pulse, once per armed window
dcor_dec_ctx        out     MCH_CTX_W   Context of the window
dcor_dec_found      out     1           Window found: threshold, edges, burst bound
dcor_dec_timing     out     64          Timing (see Decision), zero when not found
dcor_dec_peak       out     16          Mean product at the peak, 12 fraction bits
dcor_dec_lags       out     3 x 48      Accumulated lags, lag k at [48(k-1) +: 48] as {Q, I}
dcor_dec_flags      out     16          ``late_open`` (bit 0) and ``window_clamp`` (bit 9)
dcor_dec_cfg        out     146         The fractional estimator's fields of the window's
                                        record, packed from bit 0: nlog2 (4), CP (11), K (3),
                                        S (8), start [31:0], Doppler (32), ramp (32) and
                                        FRAC_WEIGHTS [23:0]
==================  ======  ==========  ========================================================

Configuration
-------------

``dcor_arm_valid`` in cycle t asks the record store for the record of
``dcor_arm_ctx``, and the unit latches from it in the cycle after it arrives
(at most t + 10, one cycle after the detector's record at the latest):

=========  =====================  ================================================
Name       Source                 Meaning
=========  =====================  ================================================
N          descriptor [19:16]     FFT size 2^nlog2
CP         descriptor [43:32]     Cyclic prefix, a multiple of 8 from L(N) to N/4
W          descriptor [55:44]     Window length, 1 to 2,048
K          descriptor [30:28]     Preamble pairs, 1 to 5 (0 counts as 1, above 5 as 5)
S          descriptor [63:56]     Pair spacing in symbols
x          EDGE_X [15:0]          Left-edge fraction, unsigned, 16 fraction bits
y          EDGE_Y [15:0]          Right-edge fraction, unsigned, 16 fraction bits
cN         BACKOFF [15:0]         Back-off per sample of N, signed, 16 fraction bits
cCP        BACKOFF [31:16]        Back-off per sample of CP, signed, 14 fraction bits
span       SPAN [11:0]            Edge-search span, 0 or above N/2 + CP selects N/2 + CP
thr        THRESH [17:0]          Detection threshold on the mean product, 16 fraction bits
=========  =====================  ================================================

DET_SCALE is not used by this unit.

``dcor_arm_open``, ``dcor_arm_late`` and ``dcor_arm_lead`` are latched in
cycle t with the arming. The lead λ is the number of positions from the
window's earliest opening E = T + N + CP + 64 to its opening O, where T is
the arm time of the controller's Opening time. It is saturated at 4,095
(``MCH_ARM_LEAD_W`` = 12 bits) and is zero for a late window, which opens at
E. The unit uses it only for the early allowance of the binding region (see
Decision).

The window record starts with the beat marked ``dcor_met_first``. Beats
before it, and every beat while no window is armed, are ignored.

The unit takes an arming in any state. ``dcor_arm_valid`` in cycle t closes
a window that is still open at once, like an abort, and the closed window
sends no decision. From cycle t+1 until the record arrives the unit is in its
arming state, and in every cycle of that state it flushes the position,
second-correlation, curve and edge pipelines and stops the peak divider. A
divide that an earlier window left running, because it was aborted or
replaced after its pass end, therefore never reaches the new window. A
divide starts only in the cycle after a pass end of the open window, seen
while it streams, and not when an arming or an abort meets that pass end in
the same cycle. The new window's decision thus always waits for the divide
of its own pass end, and it leaves between 51 and max(span/2 + 36, 51)
cycles after its end beat (see Decision) however soon the arming came after
an abort or another window's pass end.

For example, a window whose pass ended in cycle p has its divide running
until p + 34. Before the guard, an arming in p + 20 let that divide's done
pulse in p + 34 mark the new window ready, and the new window then decided
three cycles after its own pass end with the old quotient as its peak. Now
the divider stops in p + 21, and the new window decides 51 cycles or more
after its own end beat. An arming within 35 cycles of an abort behaves the
same way.

The arming is not deferred, so the detector and this unit still start the
new window together and the first beat of the new configuration is never
missed.

One rule is left to the sender of armings. The record port holds one read,
so an arming must not come before the record of the previous arming has
arrived, which is at most 10 cycles after that arming. Two armings 11 or
more cycles apart always meet the rule. The coarse detector's record port
has the same rule.

The controller never uses the guard. It arms only when no window is open and
at least 134 cycles after a window abort (controller document, Abort), and
the proof ``spacing_ctrl.sby`` shows that each of its armings finds the unit
and its divider idle, so behaviour at the block's ports does not change. The
proof ``dcor_guard.sby`` shows that no window is marked ready by a divide
that it did not start itself. The simulation checker
``mch_formal_dcor_bound_chk.sv`` asserts the same property and the record
rule at this unit's ports.

Geometry
--------

The window searches the positions from its opening O to the end of its
descriptor's window, start + W - 1. That is W' = start + W - O positions,
and W' = W for a window that opens on time (O = start). A late window
searches fewer, and a burst decided past start + W - 1 + CP/2 is not bound
(see Decision), even when it lies within W positions of the opening. The
controller arms a late window only while at least one position is left
(controller document, Opening time), so W' is 1 to W, and the unit forms it
from the low 12 bits of start, W and O when the record is loaded.

With Δ = S (N + CP), the base B = O - span and the range length
L = W' + 2 span, rounded up to an even number, pass k (k = 0 .. K-1) covers
the positions B + kΔ + i for i = 0 .. L-1. Index i is the curve index. The
window proper is i = span .. span + W' - 1, and the lag index is
j = i - span. L is at most 8,192 and W' at most 2,048. For K > 1
the controller guarantees L <= Δ, so passes never overlap.

The lags are recorded from g positions before the opening to the end of the
window proper, that is i = span - g .. span + W' - 1 or j = -g .. W' - 1,
where g = min(CP, span - 1) is the peak allowance (see Decision). Record
entry j + g holds lag index j, and the record has W' + g <= 3,072 entries.

For example, a window with start = 10,000 and W = 1,024 that opens late at
O = 10,600 has W' = 424 and searches positions 10,600 to 11,023 in pass 0.

Second correlation
------------------

Let M(d) be the metric beat of position d, and M(d) = 0 for every position
before the beat marked first. The unit keeps::

    prod(d) = (M(d) M(d - CP/2)) >> 16
    S(d)    = sum of prod(d - n) for n = 0 .. CP/2 - 1

as a running sum in 30 bits, cleared at the first beat, with the subtracted
term prod(d - CP/2) recomputed from the taps. S has 16 fraction bits. On the
plateau of a noiseless burst M = 1.5, so the peak of S is 2.25 CP/2.

The taps come from a shift-word delay line in one ``mch_ram_sp`` of 256
words of 72 bits. An entry is {M(d - CP/2), M(d - CP)}, a word holds two
entries, and the depth used is CP/4 words. It is read once and written once
per pair of samples (``mch_acq_pairram``).

Accumulation
------------

The curve RAM (``mch_ram_sp``, 4,096 words of 2 x 37 bits) holds
T_k(i) = T_(k-1)(i) + S(B + kΔ + i), with T_(-1) = 0. A position that the
stream never delivered (before the first beat, or in passes before the
first delivered one) counts as zero. The unit does not write those
positions. It remembers the pass and index of the first delivered position
and masks every read below it to zero, which gives the same result as
writing zeros. T fits in 32 bits for K <= 5.

Beside T each entry keeps e0(i), the bit length of pass 0's own term
S(B + i) in 5 bits (``MCH_ACQ_E0_W``). The bit length of 0 is 0 and that of
any other v is the number of bits up to its leading one, so e0 <= 30. Pass
0 writes it, later passes carry it, and a masked entry carries 0, the bit
length of a position that pass 0 never delivered. The bit length has its
own register stage ahead of the write-back.

The lag RAM (``mch_ram_sp``, 2,048 words of 2 x 120 bits, ``MCH_ACQ_LAG_WORDS``)
accumulates the three normalised lags over the lag record in the same way,
with the same masking of positions never delivered. Each part is kept as a
20-bit signed sum, which cannot overflow for K <= 5. On the ASAP7 macros the
word is tiled from seven 2,048 x 39 macros in one row.

Both RAMs take one read and one write per pair of positions, so the unit
takes one beat per cycle. Positions come from the beat times. If the sample
time jumps forward inside a range, the skipped positions keep whatever the
RAMs held before. The controller flags such a burst with ``time_err``.

A word is written back once its odd entry has passed, or after its even
entry alone when that entry ends a run, and the odd entry then keeps what
the word held. Every curve run ends on the odd index L - 1, but a lag run
ends at record entry W' + g - 1, which is even when W' + g is odd. The unit
therefore marks the lag request of j = W' - 1 as the end of its run, so that
the last entry of a record of odd length (W' = 1 and g = 16, for example) is
written in every pass.

Last pass
---------

The last pass (k = K-1) sees T(i) = T_(K-1)(i) as it is written. With
``thr_det = thr K CP/2``:

* **Hold.** At the first i of the pass with T(i) >= thr_det the unit pulses
  ``dcor_hold_valid`` once, exactly ``MCH_ACQ_HOLD_LATENCY`` = 38 cycles
  after the cycle in which the sample at position B + (K-1)Δ + i was
  presented at the coarse detector's input.
* **Peak.** The peak is the first maximum of T over the positions of the
  peak region (see Decision) that the last pass delivers, at index ip. It
  may lie up to g positions outside the window proper.
* **Right edge.** The right edge R is the first i in ip+1 .. ip + span with
  T(i) < frac(y, T(ip)). The search runs as the curve streams, and restarts
  whenever the peak moves. When no position qualifies, R = ip + span, its
  span limit. Positions after the last one delivered are not searched, and
  a search that runs out of them before reaching ip + span without an edge
  is cut.
* **Left edge.** After the pass, a backward scan reads the curve from ip-1
  down to max(ip - span, 0), two positions per cycle. The left edge Lf is
  the last i before the peak, that is the largest i in that range with
  T(i) < frac(x, T(ip)). When no position qualifies, Lf = ip - span, its
  span limit. For ip < span the scan stops at index 0, and a scan that
  finds no edge there is clamped.
* **Own terms.** With the peak the unit registers e0(ip) and
  eL(ip) = bitlen(S(B + (K-1)Δ + ip)), the bit length of the last pass's own
  term there.

Here ``frac(f, v) = f (v >> 16) + ((f (v & 0xFFFF)) >> 16)``, which equals
floor(f v / 2^16) and is formed with two 16 x 16 products.

Decision
--------

In the setup cycles the unit forms two allowances and the peak region::

    g = min(CP, span - 1)                  peak allowance
    a = min(CP/2, λ + 80)                  early allowance
    peak region = span - g .. span + W' - 1 + g

The 80 is ``MCH_REACH_EARLY``. The peak region lies inside 1 .. L - 2.
After the left scan the unit forms::

    mid = (Lf + R) >> 1
    pd  = mid - z
    j   = pd - span

The window is found when all of these hold:

* T(ip) >= thr_det,
* the left scan was not clamped and the right search was not cut (see Last
  pass), so an edge that takes its span limit lies a full span from ip,
* -(a + CP/2) <= j <= W' - 1,
* K = 1, or e0(ip) and eL(ip) differ by at most ``MCH_PASS_SPREAD`` = 3.

With d^ = O + j + CP/2, the position that the decision gives the burst's
pair 0, the third rule binds a burst when d^ lies from O - a to
start + W - 1 + CP/2. This is the binding region. A timing inside the CP
puts d^ within CP/2 of the burst's own position d. With a = CP/2 every burst
inside the window proper whose decision lies inside its CP is therefore
bound. The last rule always holds when one own term is at most 8 times the
other, and never when it is 16 times the other or more.

For example, take N = 256, CP = 32, the default span of 160, an on-time
window of W = 128 and a lead of 1,000. Then g = min(32, 159) = 32,
a = min(16, 1,080) = 16, the peak region is indices 128 .. 319 (positions
O - 32 to start + W - 1 + 32), and a found window has j from -32 to 127.
With the reset registers z = 8, and a noiseless burst is decided 8 to 22
positions before its own position d, since t - z = 10 to 24 at this size
(see the table in `Back-off and CP lower bound over table sets`_). A burst
at d = O - 8 is
decided at j = -30 to -16 and is found, with its lags read at its own j,
which the record holds. A burst at d = O - 40 would be decided at j = -62 to
-48 from its own edges, and the binding sweep (`Why the window has a
reach`_) binds no burst at this size further before the opening than
d = O - 15.

A found window then has::

    timing = B + (K-1)Δ + pd - (N - 1)

The peak of S sits on the last sample of the short preamble, so pd is the
decided position of that sample in the last pass and ``timing`` is the
absolute sample index of the first sample of the last pair's short-preamble
FFT window, which the burst buffer takes as the job start. A timing inside
the CP means timing in [s, s + CP] for a short preamble whose CP starts at
s.

The lags are read at lag index max(j, -g), which is record entry
max(j, -g) + g, and j < -g sets the ``window_clamp`` flag. A found window
has j <= W' - 1, and it can only have j < -g when span - 1 < CP, since
otherwise j >= -(a + CP/2) >= -CP = -g. For example, with a ``SPAN`` of 16
at CP = 32 we get g = 15 and a = 16, and a burst decided at j = -20 is found
with its lags read at j = -15 and ``window_clamp`` set. Each 20-bit part is
sign-extended to 24 bits on ``dcor_dec_lags``.

``dcor_dec_peak`` is min(2^16 - 1, floor(T(ip) / (8 K CP))), the mean
product M M at the peak per pass with 12 fraction bits. It is formed by a
bit-serial divider.

When the window is not found, the decision carries ``found`` = 0, the peak
and the flags, and zero timing and lags. A window refused by a clamped or
cut edge search, the binding region or the own terms sends the same
decision as one below the threshold, with its own peak word, so its report
is a TIMEOUT. When the peak
region received no beat at all in the last pass the peak is zero.

The unit registers g, a, the peak region's bounds, the record length
W' + g and the lowest lag index -(a + CP/2) in the setup cycles. The stream
compares each index with the peak region one stage before it compares the
value with T(ip). The scan's clamp is registered with its start, and the
right search's cut with the pass end. The range of j, the record entry and
the own terms are checked in registered steps alongside the midpoint, so the
checks need no extra read or cycle.

The pass ends with the beat of index L-1 of the last pass, or with any beat
past it, and ``pass_done`` follows 15 cycles after that beat reached the
unit. The divider starts in the next cycle and is done 33 cycles later, and
the decision waits for it, so the decision leaves no earlier than 51 cycles
after the beat. A window whose peak is below the threshold decides exactly
then. With a peak at or above it, found or refused, the left scan starts
20 cycles after the beat and stops at the
first word that holds the edge, after at most span/2 + 1 reads, and the
last read's result, the midpoint and the lag read take 15 more cycles. The
decision therefore leaves between 51 and max(span/2 + 36, 51) cycles after
the beat. The 51 is 15 cycles to the pass end, one to the divider's start,
33 to its done pulse, one to the ready flag and one to the decision. Both
bounds are proved (``dv/formal``, ``dcor_bound.sby``).

The coarse detector hands a sample's beat to this unit 23 cycles after the
sample was presented at its input (the hold pulse's 38 cycles less this
unit's 15). The decision therefore leaves between 74 and
max(span/2 + 59, 74) cycles after the sample at the end of the range, that
is the window end plus the right span. The fractional estimate follows
exactly 33 cycles later, between 107 and max(span/2 + 92, 107) cycles after
that sample, which is the figure the controller's backlog rule must use. The
unit testbench checks every decision of an input without gaps against
max(span/2 + 60, 74), one cycle looser in the span term, and
``dcor_span_bound`` comes within that cycle. It also holds every hold pulse
to its 38 cycles.

Back-off
--------

The back-off z is computed once per window, in the setup cycles after the
arming, from the burst's own N and CP and the two coefficients of BACKOFF::

    zN = cN 2^nlog2              (exact, 2^-16 samples)
    zC = 4 cCP CP                (exact, 2^-16 samples)
    z  = (zN + zC + 2^15) >> 16  (samples, signed, rounded half up)

cN and cCP are the raw signed fields, so cN covers [-0.5, 0.5) and cCP
[-2, 2). The size term is a shift by nlog2 and the CP term one 16 x 12
product with registered operands, followed by one adder stage and the
rounding, so nothing is divided. z lies within ±6,144 for every word and
within ±4,096 for legal CP values. For example, the reset word 0x18A0_FB80
(cN = -1,152 / 2^16, cCP = 6,304 / 2^14) gives z = 8 at N = 256, CP = 32,
z = 20 at CP = 64, z = 0 at N = 1,024, CP = 48, z = 31 at CP = 128 and
z = -35 at N = 4,096, CP = 96. A negative z moves the decision later than
the edge midpoint, and nothing in the unit assumes z >= 0.

A noiseless burst lands t samples after the start of its CP for z = 0, and it is inside the CP for z from t - CP to t - 1. The offset t
grows with N, because the flanks of M scale with N, and with CP, so z is a
fraction of each. One coefficient pair then serves every numerology, and
back-to-back bursts of different sizes need no register write between them.
The reset edges and coefficients come from the sweep over table sets in the
last section.

Abort
-----

``dcor_abort_valid`` for the armed context closes the window at once,
including a left scan in progress, and no decision is sent. An abort for any
other context is ignored. An arming in the same cycle as an abort takes
precedence, and the abort then has no further effect.

The scan and lag reads are registered requests, so each is issued one cycle
before it reaches the RAM. Neither is issued in a cycle in which an abort or
an arming closes the window, which keeps every read inside the state that
asked for it.

Why the window has a reach
--------------------------

The window reaches beyond its own positions, because a burst at either end
of the window proper must keep its own peak and edges. Its curve maximum
does not say where it lies. Noise moves the maximum of a curve's flat top by
tens of positions, and at N = 4,096 with a small CP even a noiseless curve
stays close to its maximum over a wide top. The edges sit on the flanks,
where the curve is steep, and their midpoint is what a timing inside the CP
rests on. We therefore search the peak over the peak region, g positions
wider than the window proper on each side, and let the midpoint decide
whether the window binds the burst.

An edge search that ends at its span limit keeps the midpoint near the
peak. That is right when the peak is the burst's own. With a ``SPAN`` well
below N/2 + CP and low edge fractions (a span of 64 with 0.25 and 0.15, for
example) both searches of a burst inside the window can end at their
limits, and the midpoint then lands on the burst's own peak. It is wrong when the peak sits at an end
of the peak region on the flank of another burst, which lies before or after
the window. The curve there still rises towards the region's end, and a
midpoint near ip would bind that burst with its timing outside the CP. The
ends of the peak region lie less than a span from the ends of the range
(g < span), so exactly there the left scan reaches index 0 before its limit
or the right search reaches the range's end before its limit. A window is
therefore refused when a search that found no edge was clamped or cut, and
found with the limit as its edge otherwise. A peak at the first index of the
peak region has ip - span = -g, which is negative for every span above 1.

The lag record reaches g positions before the opening for the same reason.
A burst bound before the opening is decided at j < 0, and its lags must be
read there, on its own plateau. Read at the opening they would lie past the
end of its short preamble's plateau.

For K > 1 the curve sums the passes. A burst one pair spacing Δ before or
after its window meets the window's passes with all its pairs but one, so
the curve peaks inside the window proper. Pass 0 or pass K-1 then sees the
burst only where it has no pair (filler, data or silence), and its own term
at the peak is far smaller than the other's. The own-term check refuses
these windows. It cannot refuse a burst whose missing pair is replaced by a
neighbouring burst's preamble. For example, at N = 256, CP = 32, K = 2 and
S = 3, take a window with start = d - Δ - 100, one spacing before a burst B
at position d, and a burst A of one pair and one data symbol that ends one
CP before B. Pass 0 then sees A's pair and pass 1 sees B's pair 0. Both own
terms are those of real preambles, and the window binds B one spacing away
from its own position. This is listed as a known issue.

The early allowance a keeps the conditioner's DC estimate free of every
bound burst. The snapshot slot is s = max(O - 2(N + CP) - 32, T + 32)
(controller document, DC snapshot time and hold). When its first term
governs, a bound burst decided inside its CP has d >= O - CP + 1, so it
begins after s. When the second term governs, the window was armed late or
just in time and can bind a burst that began before T. Its snapshot slot
then takes the older estimate of a checkpoint at T - 480 or earlier
(conditioner document, DC estimate of a burst), which holds none of the
burst's samples. Where CP/2 exceeds λ + 80 the allowance stays smaller
than CP/2, so that a bound burst begins late enough for its timing to stay
inside its CP (below).

A bound burst that began before the arming has its first samples zero in
the detector's sums, which moves its curve, and its timing, later. The
binding sweep of the reference model measures how far. Every burst is
noiseless on one chain with its own table set and carrier offset and every
register at reset, one burst per window position d in steps of 3, at
CP = L(N), N/8 and N/4 and K = 1 to 5 at S = 2, with W = 256. A late window
(start = E - 200) sweeps d from E + 16 down to E - CP - 200, and an on-time
window with a lead of 300 sweeps d from O - CP - 100 to O + W + CP + 100.
Of 31,840 bursts, 13,162 were bound. Every burst inside the window proper
was found, every bound burst was timed inside its CP, and the bound bursts
began no earlier than 156 samples before the arm time T (one pair at
N = 4,096, CP = 1,024 in a late window), which leaves 324 samples to the
checkpoint. A larger allowance binds bursts that began further before T.
At λ + 144 the same sweep times one-pair bursts at CP = 256 that began
about 200 samples before T past the end of their CP. From ``dv/model``::

    PYTHONPATH=. python3 -m mchmodel.timing_sweep --binding late,ontime

Why the record starts at the arming
-----------------------------------

The curve could start recording only once the metric had warmed up (N + CP
samples after the arming). A large-FFT window armed right after a short
small-FFT burst then gets a curve of zeros well inside its left span. For
example, a burst at N = 256, CP = 32, W = 256 closes at about sample 720, and
the next burst at N = 4,096, CP = 256 starting at 1,184 is armed there. Its
metric is warm only from 5,072 while its peak is at 5,536, so the backward
scan would stop at the first zero, 464 samples before the peak, while the
true crossing lies at least N/4 + CP/2 = 1,152 before it. Because the
detector's sums already treat every sample before the arming as zero, we
record from the first beat instead. The curve then has the burst's own shape
whenever the arming came before the burst.

Why the metric uses the half-symbol energy
------------------------------------------

With the usual denominator EF(d), the energy of the last N samples, the left
flank of the curve depends on what came before the burst. After silence EF
falls along with the correlation, which widens the left flank. At N = 1,024,
CP = 32, x = 0.25 and y = 0.15 the bit-true reference with EF alone puts the
edges 427 before and 357 after the peak, but 299 before when an equally
strong burst ends one CP earlier. The midpoint moves from 35 samples before
the peak to 29 after it, more than the CP, so no back-off suits both. The
detector therefore divides by 2 EH, where EH is the energy of the last N/2
samples. Within the largest span of N/2 + CP on either side of the peak
that window holds samples of the burst only, so the curve of a noiseless
burst has one shape whatever precedes it, and one back-off suits both
bursts. The same normalised curve serves the threshold. EF only matters
where EH collapses, after the end of a burst, and there the detector zeroes
every beat whose EF exceeds 2.75 EH, which keeps the end of a burst from
forming a false peak.

A louder burst before raises EF over the far part of the left flank, and
beyond a step of a few dB the test zeroes that part of the flank. With the
reset left edge at 0.8125 of the peak, the left edge lies close enough to
the peak that the timing stays inside the CP up to a step of 9 dB (next
section).

Back-off and CP lower bound over table sets
-------------------------------------------

The reset edges and back-off coefficients were chosen from a sweep of the
bit-true model over random table sets. Each burst is noiseless on one chain
after silence, with its own table set, data and carrier offset (uniform over
±34 spacings, and every tenth burst at the ±2 wrap), and is decided with a
back-off of zero. Every table set is swept with one to five pairs at the
smallest spacing (S = 2), where the short preamble of each later pair
follows the full-band preamble of the pair before. We call t the decided
window start less the start of the last pair's short-preamble CP. With a
back-off z the burst is inside its CP exactly when t - CP <= z <= t - 1, so
over many table sets the usable z lies between the largest t less CP and
the smallest t less one.

Both flanks of the curve carry products with a full-band preamble, which
change with the table set. On the right flank these are the products with
the pair's own full-band preamble, and a right edge close to the peak
(y = 0.95, ``EDGE_Y`` = 0xF333) sees little of them. On the left flank of a
later pair they are the products with the full-band preamble of the pair
before, and they weigh most far down the flank, so at x = 0.25 they spread
t of two to five pairs several times as far as that of one pair. The reset
left edge therefore sits high on the flank, at x = 0.8125
(``EDGE_X`` = 0xD000). A high left edge also stays clear of the
part of the flank that a louder burst before can zero (coarse detector
document, Normalisation).

The margin asked on both sides of the CP is max(4, N/256) samples, because
the spread grows with N. We set L(N) one multiple of 8 or more above the
smallest CP at which a fitted word keeps that margin over 80 table sets, at
every size but 4,096. The reset ``BACKOFF`` word 0x18A0_FB80
(cN = -0.0176, cCP = 0.3848) keeps the margin at every row from L(N) up
over 300 table sets. Among such words it has the widest margins of those
with z = 29 to 31 at N = 1,024, CP = 128, which keeps the decisions of the
noisy targets near the middle of the CP. The table gives
300 table sets per size, each with one to five pairs (1,500 bursts a row),
with the earlier edges x = 0.25, y = 0.15 for comparison. Early and late
are the samples to spare at the start and the end of the CP with the reset
edges and back-off:

=====  =====  ==============  ======  ==============  ======  ====  =====  ====
N      CP     t, old edges    Spread  t, new edges    Spread  z     Early  Late
=====  =====  ==============  ======  ==============  ======  ====  =====  ====
256    24     16 to 51        35      11 to 23        12      5     6      5
256    32     31 to 54        23      18 to 32        14      8     8      9
256    64     63 to 89        26      47 to 63        16      20    21     26
512    24     23 to 71        48      4 to 22         18      0     2      3
512    32     30 to 76        46      10 to 30        20      3     5      6
512    64     67 to 105       38      42 to 59        17      16    21     25
512    128    130 to 165      35      100 to 117      17      40    51     59
1,024  40     51 to 118       67      7 to 33         26      -3    4      9
1,024  48     57 to 119       62      13 to 42        29      0     6      12
1,024  128    143 to 195      52      87 to 114       27      31    45     55
1,024  256    272 to 327      55      203 to 231      28      81    106    121
2,048  56     97 to 185       88      0 to 39         39      -14   3      13
2,048  64     105 to 208      103     1 to 44         43      -11   9      11
2,048  256    303 to 378      75      182 to 217      35      63    102    118
2,048  512    558 to 633      75      412 to 460      48      161   213    250
4,096  64     187 to 300      113     -41 to 12       53      -47   5      5
4,096  96     209 to 351      142     -4 to 44        48      -35   17     30
4,096  512    628 to 730      102     375 to 429      54      125   208    249
4,096  1,024  1,123 to 1,227  104     827 to 897      70      322   449    504
=====  =====  ==============  ======  ==============  ======  ====  =====  ====

Note that z is negative for the smallest CPs of the large sizes, so the
decision moves later than the edge midpoint there. The descriptor's lower
bound L(N), which the controller enforces (a shorter CP gets an invalid
report), is at most N/8 at every size:

======  ===  ===  =====  =====  =====
N       256  512  1,024  2,048  4,096
L(N)    32   32   48     64     96
======  ===  ===  =====  =====  =====

The sweep is ``mchmodel.timing_sweep`` in the reference model. From
``dv/model``::

    PYTHONPATH=. python3 -m mchmodel.timing_sweep --tables 300 --pairs 1,2,3,4,5

prints this table for every swept CP (every multiple of 8 up to 64, then
96, 128, 192, 256, 512, N/8 and N/4) and the smallest CP at which the reset
word keeps its margin, which is at most L(N). ``--fit`` fits a word
instead, ``--backoff WORD`` evaluates another one, and
``--before`` and ``--after`` name the edge words compared. Its last line
gives the spread of the curve's maximum less the burst's window position d
over all these bursts, -10 to +12.

A louder burst before
~~~~~~~~~~~~~~~~~~~~~

The second sweep puts a burst of another size before each burst, with its
own table set, three QPSK data symbols and a CP of N/8 of its own size,
ending one of its own CPs before the burst starts, and at a level step of 0
to 12 dB above it. The detector's sums start before the louder burst, which
is the worst case. The window is 14 positions long and opens 7 before the
peak. The table gives t - z with the reset registers over 40 table sets at
L(N), N/8 and N/4 of each size, and in brackets the bursts outside the CP:

=====  =====  ============  ============  ============  ============  ===============
N      CP     0 dB          4.4 dB        6 dB          9 dB          12 dB
=====  =====  ============  ============  ============  ============  ===============
256    32     14 to 22      14 to 22      14 to 22      14 to 22      14 to 22
256    64     28 to 37      28 to 37      28 to 37      28 to 37      28 to 37
512    32     12 to 22      12 to 22      12 to 22      12 to 22      12 to 22
512    64     28 to 39      28 to 39      28 to 39      28 to 39      28 to 43
512    128    63 to 74      63 to 74      62 to 74      63 to 77      63 to 85
1,024  48     16 to 38      14 to 38      13 to 38      16 to 38      15 to 39
1,024  128    58 to 79      58 to 79      58 to 79      58 to 90      58 to 101
1,024  256    125 to 143    122 to 143    125 to 146    125 to 170    125 to 178
2,048  64     27 to 53      27 to 54      26 to 56      26 to 58      27 to 72 (6)
2,048  256    121 to 147    118 to 148    116 to 148    126 to 182    126 to 204
2,048  512    251 to 281    251 to 281    250 to 298    261 to 359    261 to 378
4,096  96     32 to 69      31 to 72      27 to 73      30 to 77      27 to 129 (14)
4,096  512    249 to 291    242 to 292    239 to 293    256 to 376    297 to 432
4,096  1,024  526 to 567    523 to 570    530 to 611    591 to 713    636 to 762
=====  =====  ============  ============  ============  ============  ===============

Every burst stays inside its CP up to a step of 9 dB, which is the step
that the interface document supports. From ``dv/model``::

    PYTHONPATH=. python3 -m mchmodel.timing_sweep --tables 40 --steps 0,4.4,6,9,12
