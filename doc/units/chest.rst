Channel estimator
=================

The channel estimator (``mch_chest``) turns the last preamble pair of a burst
into a smoothed channel estimate H per chain and bin, estimates each chain's
noise variance and the fine timing, and then keeps H up to date from the
pilots of every data symbol while it hands each corrected data bin, with its
H, to the equalizer or the sync-only formatter.

We keep the full-band preamble in a preamble store as it leaves the FFT.
Once the integer offset unit has found g, the channel pass reads the band
twice. The first sweep measures the timing ramp that the window lead puts on
the least-squares estimate. The second forms the estimate again, combines it
with the short preamble's at the grid bins, removes the measured ramp,
smooths across frequency, restores the ramp and writes the result into the
channel store. Data symbols then come back from tracking in natural order,
and each one's output pass reads H, updates it from the symbol's pilots and
writes it back. The channel store is allocated by FFT size in blocks, so a
new burst's channel pass never touches the estimate that earlier bursts are
still using.

Conventions
-----------

Bin numbering, the FFT sign, the direction of the integer offset and the
meaning of a QPSK table code are those of the integer offset document. In
short, the subcarrier transmitted at bin k is received at bin (k + 4g) mod N,
and a code b1 b0 is the point ((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2). All bins
in this document are transmitted bins. A bin is used when its signed index
s satisfies 1 <= abs(s) <= U/2, with U the descriptor's used band. The quarter
of bin k is k >> (n - 2), with N = 2^n.

H is referenced to the level of the full-band preamble, whose points have
unit modulus. The short preamble's grid points carry twice that amplitude,
because it puts the same power into a quarter of the bins, so its estimate
is halved. Data points at unit average power are then equalized by H
directly.

**Timing ramp.** The transmitter builds each symbol with the inverse
transform, so its body is s(m) = sum of X[k] exp(+j*2*pi*k*m/N) / N, and the
cyclic prefix extends it to negative m. A window that starts tau samples
early takes y(n) = s(n - tau), and the forward FFT turns this delay into
Y[k] = X[k] exp(-j*2*pi*k*tau/N). The estimate of a flat channel therefore
carries the ramp exp(-j*2*pi*k*tau/N) over the transmitted bins k, and its
phase falls by 2*pi*tau/N from one bin to the next. The offset 4g moves the
ramp to the received bins unchanged and adds only the constant phase of the
window start (see `Rotation of the short preamble`_).

Arithmetic helpers: ``>>`` is an arithmetic shift (floor), ``rnd(x, s)`` is
``(x + 2^(s-1)) >> s``, and ``sat(x, w)`` clamps x to w-bit two's complement.
Complex values are (re, im) = (I, Q), and every operation on them is done per
component unless a product is written out.

Per-burst setup
---------------

At the first beat of a burst's SHORT window the unit asks the controller's
record store for the burst's context record, and when the record arrives it
keeps the fields below in one copy. The copy moves into the burst's working
registers at the first beat of its FULL window, which therefore waits at the
head of the input skid (see `Input skid`_) until the record has arrived. That wait
never happens in operation, because the read takes a few cycles and the
SHORT window has N >= 256 beats. A SHORT window whose burst ends before its
FULL window (a bad window) leaves its copy behind, and the next SHORT window
drops it.

==========  ==================================================================
Value       Source
==========  ==================================================================
n, N        Descriptor ``nlog2``
CP          Descriptor ``cp``
U           Descriptor ``used``
mask        Descriptor ``chains``
Df          Descriptor ``pspace``
P           Descriptor ``pper``
tset        Descriptor ``tset``
c1, c2, c3  ``CE_FIR0[11:0]``, ``CE_FIR0[27:16]``, ``CE_FIR1[11:0]``, signed
s           ``CE_UPDATE[3:0]``, the pilot update shift
B           ``PILOT_BOOST[15:0]``, unsigned, the pilot level in units of 2^-14
T           ``FINE_THRESH[11:0]``, unsigned
mod         Descriptor ``mod``, for the last stage
LS          ``LLR_SCALE[15:0]``, for the last stage
==========  ==================================================================

The unit does not read ``BACKOFF``. From these values it derives the noise
scale of the taps, the reciprocal of the pilot level and the first two pilot
offsets while the full-band preamble is stored, the rotation of the short
preamble once g is known, and the rotated smoother taps after the first
sweep, as defined in the sections below.

**Sine table.** Wherever this document needs cos and sin of an angle
2*pi*e/4096 (e = 0 to 4,095), it uses the first-octant table, for i = 0 to
512:

* C[i] = floor(65536 * cos(2*pi*i/4096) + 0.5)
* S[i] = floor(65536 * sin(2*pi*i/4096) + 0.5)

With q = e >> 10 and r = e mod 1,024, take (c, t) = (C[r], S[r]) if
r <= 512 and (S[1024 - r], C[1024 - r]) otherwise. Then (cos, sin) is
(c, t), (-t, c), (-c, -t) or (t, -c) for q = 0, 1, 2 or 3. Both are 18-bit
signed values with 16 fraction bits.

Flow and channel-store blocks
-----------------------------

Bursts are numbered in the order their SHORT windows reach the FFT output,
counting from 0 after reset, and burst number i sends its pilot snapshots to
tracking's half p = i mod 2 (the burst parity that tracking counts too). The
channel store is allocated by size. It holds 24 blocks of 512 bins per chain,
and a burst of size N takes max(1, N/512) consecutive blocks in ring order
(block numbers modulo 24) at the first beat of its FULL window. The burst's
first block B is its base, and its word w (bins 4w to 4w + 3) lies in block
(B + w div 128) mod 24 at address w mod 128. The per-burst state of the
output passes (N, pilot spacing and pattern, the pilot reciprocal, the update
shift, the noise variances, and the chain mask, modulation and LS for the
last stage) is kept in 24 entries indexed by B. A burst keeps its blocks
until its last output pass ends, so no two bursts in flight share an entry.
Only the parity, the table set and B itself are kept per context slot, and
each bin on ``chest_cy`` finds its burst's entry through B of its context.
The table set is taken from the bin's context in the take cycle, together
with B.

Blocks are freed in burst order when the burst's last output pass ends, so
the free blocks always follow the allocation pointer and one count of free
blocks describes them. The first beat of a FULL window waits at the head of
the input skid while any of these holds:

* fewer blocks are free than its size needs,
* the channel pass of the previous burst has not finished, because there is
  only one preamble store, or
* a terminator beat of an earlier burst (see `Bad windows`_) has not been
  sent yet.

The first beat of a SHORT window also waits while such a terminator is
pending, so at most one is ever queued. A burst that ends with a bad window
takes no blocks.

Every other beat is used as soon as it reaches the head. The data symbols of a burst wait in the
reorder buffer until ``chest_go_valid`` for the burst, so the output passes
of a burst never overlap its own channel pass, and the pass of one burst and
the output pass of another always use different blocks.

Example: burst A (N = 4,096) takes blocks 0 to 7, and bursts B1, B2 and B3
(N = 256) take blocks 8, 9 and 10 while A's symbol is still leaving. The
next A' takes blocks 11 to 18 without waiting, because A's blocks are not
needed yet. Three bursts of N = 4,096 fill the store, and a fourth burst
then waits until the first one's last output pass has ended.

Input skid
----------

Every FFT beat enters a two-entry skid before any other logic of the unit,
so that ``chest_in_ready`` comes straight from a register and no path runs
from an input port to it. ``chest_in_ready`` is high while the skid holds at
most one beat. The unit works on the skid's head, which is the offered beat
itself when the skid is empty, and it uses a beat in the cycle it reaches
the head unless the beat is a first beat that must wait (see above). A beat
that is not held up is therefore used in the cycle it is taken on
``chest_in_take``, as it was before the skid existed.

When a first beat must wait, it stays at the head and the next beat taken
fills the second entry, so ``chest_in_ready`` is low from the following
cycle until the head is used. The upstream can thus hand over two beats of a
waiting window before ready falls, and ready can then be low on any beat,
not only on a first one. Once the head is used, ``chest_in_ready`` is high
again in the next cycle, and beats are still used one per cycle. The skid
keeps one beat after a wait until the upstream leaves a gap, and during that
time every beat is used one cycle after it is taken.

For example, the first beat F0 of a FULL window is taken in cycle t while
the previous burst's channel pass still runs. F1 is taken in cycle t + 1 and
``chest_in_ready`` is low from cycle t + 2. If the pass ends so that F0 is
used in cycle u, F1 is used in cycle u + 1, ``chest_in_ready`` is high in
cycle u + 1 and F2, taken then, is used in cycle u + 2.

The timing figures of this document count from the cycle a beat is used.
Seen from ``chest_in_take`` they grow by at most one cycle, and the bound of
N + 160 cycles on the results still holds from the take of the FULL window's
last beat, because the pass and its results need fewer cycles than that.

Full-band preamble store
------------------------

The preamble store is a single-port RAM of 1,024 words per chain, four bins a
word. Bin k of the FULL window goes to word k mod (N/4), lane k >> (n - 2)
(lane l at bits [32l +: 32], {Q, I}). In the FFT's bit-reversed order the
four bins of a word leave in four consecutive beats, so the unit collects
them and writes one word every four beats. It relies on that order: the beats
of a FULL window at output positions 4q to 4q + 3 must carry bins with one
value of k mod (N/4). The window is stored as received, before g is known.

Channel pass
------------

The pass starts when the burst's g has arrived (``chest_g_valid`` for its
context) and the FULL window has been stored. It sweeps the band twice in the
same order. A sweep visits every transmitted bin k once, two bins per cycle,
in two halves of N/4 steps. In half p and step w (0 to N/4 - 1) stream 0
takes bin k = w + p*N/4 and stream 1 takes bin k = w + (p + 2)*N/4, so each
stream runs through one quarter in increasing order. For bin k the received
bin is r = (k + 4g) mod N, read from word r mod (N/4), lane r >> (n - 2) of
the preamble store.

The slope sweep forms F (step 1) at every bin and the slope sum T (step 2),
and the angle of T (step 3) then sets the tap rotation (step 4). The
smoothing sweep forms F again and carries out steps 5 to 10 with the rotated
taps. For every chain c in the mask and every bin k:

**1. Full-band LS.** With Y2 the stored bin r and b1 b0 the X2 code of bin
k:

* u.re = (1 - 2 b0) Y2.re + (1 - 2 b1) Y2.im
* u.im = (1 - 2 b0) Y2.im - (1 - 2 b1) Y2.re
* F = rnd(u * 23170, 15), 17-bit

**2. Slope sum.** For every chain in the mask and every used bin k whose
neighbour k - 1 is a used bin in the same quarter, the 40-bit sum T gains

* ((F[k].re F[k-1].re + F[k].im F[k-1].im) >> 12,
  (F[k].im F[k-1].re - F[k].re F[k-1].im) >> 12)

**3. Angle and fine timing.** After the slope sweep the angle of T is found
by a vectoring CORDIC:

1. m = max(abs(T.re), abs(T.im)). If m = 0 the angle is 0. Otherwise with L the
   bit length of m and sh = max(0, L - 15), x = T.re >> sh and
   y = T.im >> sh.
2. If x < 0, then x = -x, y = -y and a = -32768, otherwise a = 0.
3. For i = 0 to 13, using the values before the step: if y >= 0 then
   x = x + (y >> i), y = y - (x >> i), a = a + A[i], else
   x = x - (y >> i), y = y + (x >> i), a = a - A[i], with
   A = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1
   (A[i] = floor(65536 atan(2^-i) / (2 pi) + 0.5)).
4. The angle alpha is a wrapped to 16-bit two's complement, in 2^-16 cycles
   per bin.

The window lead is tau = -alpha * 2^(n - 8) (samples, 8 fraction bits),
because a window that starts tau samples early gives H the ramp
exp(-j*2*pi*k*tau/N) (see `Conventions`_), whose phase falls by tau/N cycles
per bin. Note that -alpha reaches +32,768 when alpha is -32,768. With a
multipath channel tau is the lead before the channel's mean delay. We aim the
data windows at the middle of the CP, so the fine timing is fine =
sat(tau - 128 CP, 16), the amount by which the windows should move later. A
window that leads by CP/2 reads a fine timing near zero, and one that leads
by less reads a negative value that moves the windows earlier. With r =
rnd(fine, 8) the data windows are shifted when abs(r) > T, and the flag
``fine_shift`` is then set.

No precision of the fine timing is promised beyond this arithmetic. Step 2
floors every term of T, so each part of T carries a bias of up to one LSB per
term whatever the burst's level. That bias turns the angle further the
weaker the burst, so the error of a noiseless burst's fine timing grows as
its level falls, and a weak burst can read a fine timing samples away from
its lead less CP/2.

**4. Tap rotation.** The smoother works on H with the measured ramp
exp(+j*2*pi*k*alpha/65536) removed and restores it afterwards. Removal,
smoothing and restoration together give neighbour k + i the tap
c_i exp(-j*2*pi*i*alpha/65536) and neighbour k - i its conjugate. With the
angles

* e_i = ((i * alpha + 8) >> 4) mod 4,096, for i = 1, 2, 3,

in units of 2*pi/4096, the burst's rotated taps are

* a_i = rnd(c_i * cos(e_i), 16), b_i = rnd(c_i * sin(e_i), 16)

so that the tap of neighbour k + i is a_i - j b_i. For example a flat channel
seen through a window 64 samples early at N = 1,024 gives alpha = -1,024,
e_1 = -64 (4,032), and a tap turned by +22.5 degrees that undoes the ramp's
fall from bin k + 1 to bin k.

**5. Short-preamble LS** (grid bins k = 4m only). With Y1 the grid store's
bin for received grid index (m + g) mod (N/4) and b1 b0 the X1 code of grid
index m, form v from Y1 as u was formed from Y2, and then

* Sh.re = rnd(v.re * Kr - v.im * Ki, 16)
* Sh.im = rnd(v.re * Ki + v.im * Kr, 16)

with the burst's rotation K = exp(+j*theta) / (2 sqrt(2)):

* e = (g * CP * 2^(14 - n)) mod 4,096, which is theta in units of
  2*pi/4096
* Kr = rnd(cos(e) * 23170, 16), Ki = rnd(sin(e) * 23170, 16)

**6. Combined LS.** Hc = rnd(F + Sh, 1) at a used grid bin when the short
preamble is not dropped (see `AGC steps`_), Hc = F at any other used bin,
and Hc = 0 at unused bins. Hc is 17-bit.

**7. Smoothing.** The centre tap is c0 = 1024 - 2 (c1 + c2 + c3), so the
smoother has unit gain at DC. A neighbour k + i (i = -3 to 3, i not 0)
counts when it is a used bin in the same quarter as k. A neighbour that does
not count is taken as zero, and its c_abs(i) is added to the centre weight
w0, which starts at c0. For the three pairs, with Hp = Hc[k + i] and
Hm = Hc[k - i] (zero where they do not count), A = Hp + Hm and D = Hp - Hm:

* acc.re = w0 * Hc.re + sum over i of (a_i * A.re + b_i * D.im)
* acc.im = w0 * Hc.im + sum over i of (a_i * A.im - b_i * D.re)
* Hs = sat(rnd(acc, 10), 16) at a used bin, and Hs = 0 elsewhere

A missing neighbour replaced by the centre value in the ramp-free domain is
the centre value with weight c_abs(i) here, which keeps the gain at the band
edges, at DC and at the quarter boundaries, which the smoother never
crosses.

**8. Channel store.** Hs is written into the channel store of the burst's
blocks at bin k (word k >> 2, lane k mod 4, see
`Flow and channel-store blocks`_). Chains outside the mask are written as
zero.

**9. Noise.** The noise sum takes only the interior bins, the used bins k
whose six neighbours k +- 1, k +- 2 and k +- 3 all count. M is their number,
the same for every chain. At an interior bin, with e = sat(Hc - Hs, 16), the
chain's 36-bit sum acc_c gains (e.re^2 + e.im^2 + 128) >> 8.

nv_c estimates sigma^2 / 256, with sigma^2 the noise variance of Y at a bin
in LSB^2. The unit of 256 LSB^2 keeps the 16-bit word unsaturated down to
-3 dB SNR at the nominal input level. At an interior bin the residual is the
LS noise less its smoothed share, so its variance is sigma^2 times
v ((1 - w0)^2 + sum over i not 0 of w_i^2), averaged over the four grid
phases, with w_i = c_i / 1024. Here 1 - w0 = 2 (c1 + c2 + c3) / 1024, and v
is the mean LS noise in units of sigma^2: 53/64 when the short preamble is
combined, because Hc at every fourth bin has 5/16 of the noise of F, and 1
when it is dropped. With

* S = c1 + c2 + c3 and Q = 4 S^2 + 2 (c1^2 + c2^2 + c3^2), so Q / 2^20 is
  the bracket above,
* Qs = Q >> 8,
* V = 53 when the short preamble is combined and 64 when it is dropped,
* D = V * Qs * M,

the quotient q = floor(acc_c * 2^19 / D) has one bit more than the word and
is rounded:

* nv_c = 65535 when D = 0 or acc_c * 4 >= D,
* nv_c = min(65535, max(1, (q + 1) >> 1)) otherwise,

for chains in the mask, and 0 for the others. For the taps (128, 64, 32),
S = 224, Q = 243,712 and Qs = 952. D is below 2^39, because M is below
4,096, so the division fits a 40-bit remainder. At 30 dB SNR and the nominal
level nv is only about 16, which is why the quotient is rounded.

**10. First snapshots.** The pilots of data symbol j sit at the used bins k
with k mod Df = o_j, where o_j is the pattern table's entry j mod P taken
modulo Df, and the lattice position of such a bin is k div Df. For j = 0 and
1 the smoothing sweep sends ``chest_snap`` with parity p, ``odd`` = j,
``idx`` = k div Df and the four chains' Hs. Snapshots leave in no particular
order.

**11. Results.** When the smoothing sweep has ended, its last word has been
written and nv is known, the unit pulses ``chest_res_valid`` (fine, nv,
flags), ``chest_go_valid`` and ``chest_fine_valid``, all in the same cycle.
The fine record is sent after every pass so that the window sequencer never
waits for one. Its ``chest_fine_delta`` is r when the windows shift and 0
otherwise. The grid store is released to the integer offset unit
(``ioff_grid_release``) in the cycle the smoothing sweep ends.

Each sweep takes N/2 + 8 cycles of steps (a four-cycle prologue and a
four-cycle flush after each half) and drains for 23 cycles. The angle, the
taps and the noise division add about 50 cycles, so the results follow the
later of the stored FULL window and g by at most N + 160 cycles.

Smoother taps and the estimate's accuracy
-----------------------------------------

The EVM that the specification asks of the floating-point model is judged
against the same receiver given the true channel. With 7 taps the smoothed
estimate keeps a share sum w_i^2 of the LS noise, 0.36 for the reset taps
(128, 64, 32) and 1/7 for equal taps. The design's own bound is that the
floating-point model's EVM stays within 1 dB of the known-channel EVM at
30 dB SNR, N = 1,024, CP = 128, on the 3-tap channel of the verification
model, for one chain and for four chains combined. The bound is stated for
the taps (146, 146, 146), that is ``CE_FIR0`` = 0x0092_0092 and
``CE_FIR1`` = 0x92, whose estimate keeps less noise than the reset taps. The
model's EVM target measures it (see the reference model's README). Equal taps
bend a channel whose delay spread about its mean is large against N/7, so
short FFTs with long channels should keep the reset taps.

The true-channel equalizer takes H from the channel's response at each data
window. Note that H taken as the noiseless Y over X would also remove the
inter-carrier interference of a sample-clock offset, which no receiver
knows, and would tighten the bound unfairly.

Rotation of the short preamble
------------------------------

After fractional derotation a residual offset of +4g spacings is left, and
the derotator's phase follows the absolute sample index, so the samples of a
window starting at index t0 carry exp(+j*2*pi*4g*(t0 + n')/N). With the
forward FFT the whole window gains exp(+j*2*pi*4g*t0/N). The FULL window
starts N + CP samples after the SHORT one, so its phase leads by theta =
2*pi*4g*(N + CP)/N = 2*pi*4g*CP/N modulo 2*pi, and the short estimate is
multiplied by exp(+j*theta) to align it with the full-band window. Both
windows start equally early, so both carry the same timing ramp and their
starts move alike, which leaves theta unchanged. The mismatch of the
opposite sign, 16*pi*g*CP/N, vanishes for CP = N/8 and N/4, but at N =
1,024, CP = 64 and g = 1 it is pi.

Because CP is a multiple of 8, theta is a multiple of 2*pi/128 and e above
is exact.

Output pass
-----------

Each data symbol arrives from tracking on ``chest_cy`` with all its bins
k = 0 to N-1 in order, already corrected for phase and timing, with class
DATA, PILOT or NULL. The unit reads H of the burst's blocks four bins at a
time, and for each bin, per chain:

1. Hr = the stored H[k].
2. Snapshot. When k is used and k mod Df = o_(j+2), the unit sends
   ``chest_snap`` with parity p, ``odd`` = j mod 2, ``idx`` = k div Df and Hr.
   This is the snapshot tracking uses two symbols later, taken before this
   symbol's own update. The write leaves seven cycles after the bin was
   taken on ``chest_cy``, whatever the backpressure on ``chest_out``, so the
   last write for symbol j + 2 ends seven cycles after the last bin of
   symbol j was taken.
3. Pilot delta. At a PILOT bin, with p = 1 - 2 PN[k] and the pilot
   reciprocal rho:

   * Hp = sat(rnd(Y * p * rho, 14), 17)
   * dp = sat(Hp - Hr, 17)

4. Interpolation. Within each half of the band (bins 0 to N/2 - 1 and N/2 to
   N - 1), let p0 be the nearest pilot at or below k, and d0 its dp. When bin
   p0 + Df lies in the same half and is a pilot, d1 is its dp, and otherwise
   d1 = d0. With i = k - p0, R = ceil(2^20 / Df) (the value tracking uses for
   n mod Df) and w = (i R) >> 4, the bin's delta is

   * d = d0 + rnd((d1 - d0) w, 16)

   for every chain and component. Bins below the first pilot of a half have
   no delta. Because w stays below 2^16, d lies between d0 and d1 and needs
   no saturation.
5. Update. At a DATA or PILOT bin that has a delta, Hn = sat(Hr + rnd(d, s),
   16) when s >= 1. Otherwise Hn = Hr.
6. Output and write-back. The beat leaves on ``chest_out`` with Y, Hn, the
   burst's nv, class, bin, first, last and tag, and Hn is written back. It
   also carries the burst's chain mask, modulation and LS for the last
   stage (``chest_out_mask``, ``chest_out_mod``, ``chest_out_scale``), which
   therefore reads no record. A bad beat carries zero in all three.

The pilot reciprocal is rho = min(65535, floor(2^28 / B)) for B >= 1, and
rho = 0 for B = 0. It is found once per burst by a restoring division, 16
quotient bits, one per cycle. With the default B = 0x5A82 (sqrt(2)) it is
11,585.

Example: Df = 8 with pilots at bins 4 and 12 whose deltas have the real
parts 80 and 16. Bin 7 has i = 3 and w = (3 x 131,072) >> 4 = 24,576, so
d = 80 + rnd(-64 x 24,576, 16) = 56, three eighths of the way from 80 to 16.
Bins 12 onwards take the delta of pilot 12 and the one after it, and the
bins after the last pilot of a half keep its delta.

**Hold queue.** A bin's delta is known only once bin p0 + Df has been taken,
or its half has ended, so each beat waits in a hold queue after its pilot
delta has been formed. The snapshot is taken before the queue, so its timing
does not change. A beat is released at once before the first pilot of a half
and after its last one, and otherwise when bin p0 + Df or the half's last bin
enters the queue. The queue holds 64 beats (Y, Hr and the beat's fields, in
register arrays of at most 4,096 bits), which covers Df = 32 and the
pipeline, and each pilot's delta waits beside it in a queue of 16 entries.
On the release side the unit forms w, the eight products (d1 - d0) w over
the chains with registers on both sides of the multipliers, d, the update
and Hn, and then writes the word back. A beat therefore leaves ``chest_out``
at most Df + 12 cycles later than it would with the delta of the pilot
below alone, 44 cycles at Df = 32, and one beat per cycle still passes with
every sink ready. ``chest_cy_ready`` falls only when the hold queue is full.
Once released, a beat leaves ``chest_out`` by the 77th cycle with
``chest_out_ready`` high. That covers the 63 beats that can be ahead of it in
the queue, four in the prefetch, the six release stages and three cycles of
read start-up.

A burst's output ends with the beat whose ``last`` is set and whose tag has
the last-symbol bit or the bad bit. Its blocks are then freed.

Snapshots-done notice
---------------------

Tracking reduces a data symbol's pilots only after the unit has said that
the symbol's snapshot is written. ``chest_sdone_valid`` is a registered pulse
with the burst's context, a symbol number s and the burst's base in units of
256 bins (2B). Every snapshot write carries the same base on
``chest_snap_base``, so tracking can place a burst's snapshots by its blocks,
which no other burst in flight holds. It means that every
snapshot of symbols 0 to s of that burst has been written, and it comes in a
cycle after the last of those writes.

* After the channel pass, s = 1. It is sent once the pass's snapshot queue
  is empty, and it waits a cycle when it meets a data symbol's notice.
* After the last bin of data symbol j (not bad) is taken on ``chest_cy``,
  s = j + 2, exactly eight cycles later, whatever the backpressure on
  ``chest_out``. It is sent also when symbol j + 2 does not exist.

For example, at N = 256 a 400-cycle stall of ``chest_out`` in the middle of
symbol 4 holds ``chest_cy_ready`` low, so bin 255 is taken only after the
stall, and the notice for symbol 6 follows it by eight cycles. A data
notice can meet the pass's notice only as before (the pass's waits a cycle),
and the bound that tracking relies on is 32 cycles (see the tracking
document, Snapshot store).

Snapshot rate
-------------

Both passes write to ``chest_snap``, which has no ready, and tracking's
pilot walk gives way to every write (see the tracking document, Pilot
walk). The port therefore keeps to one rule: over any L consecutive cycles
it writes at most (5 L + 23) / 8 snapshots. On average that is five writes
every eight cycles, which a channel pass at Df = 8 beside another burst's
output pass reaches, and the constant 23 covers the short runs above it.
For example, at most 7 writes can come in 8 cycles, 12 in 16 and 42 in
64. Six writes in eight cycles do occur: four of the channel pass and two
of the output pass at a symbol boundary.

The rule follows from the way the two passes write:

* The output pass writes a fixed seven cycles after it takes a bin, and it
  takes at most one bin a cycle. Within a symbol its snapshots lie at least
  Df >= 8 bins apart, and a symbol of N bins has at most N/8 of them, so
  over any L cycles it writes at most (L + 14) / 8, two in eight cycles only
  across a symbol boundary.
* The channel pass keeps its snapshots in four slots, one for each stream
  and each of data symbols 0 and 1. A slot is loaded at most once every
  eight cycles, because each stream visits its bins in increasing order,
  at most one a cycle, and one symbol's pilots lie Df >= 8 bins apart. The
  slots send one snapshot a cycle, lowest slot first, and hold while the
  output pass writes (they see its write a cycle ahead).

Under these two rules the port keeps to its bound, and no slot is loaded
while it still holds a snapshot that has not been sent. The bound is
reached, so 23 cannot be lowered. ``make formal`` proves this for 20 cycles
from reset, and every simulation asserts the three rules and the bound.

AGC steps
---------

A SHORT window whose tag has the ``agc`` bit is dropped from the estimate
(step 3 uses Hc = F at every bin) and the result carries
``agc_short_drop``. A FULL window with the ``agc`` bit is used as it is,
and the result carries ``agc_full_invalid``.

Bad windows
-----------

A SHORT or FULL window whose tag has the bad bit ends its burst: nothing is
stored and there is no pass, go or result. When every burst before it has
ended its output, the unit sends one terminator beat on ``chest_out`` with
that window's tag, class NULL, bin 0, first and last set, and zero data.
Such a burst holds no blocks, so the terminator frees none. A ``chest_cy``
beat whose tag has the bad bit passes to the output unchanged, with H and nv
zero, and without touching the channel store.

Every ``chest_cy`` beat, a bad one included, and every terminator goes
through the hold queue and the release stages in the order it was taken, and
a bad beat or a terminator is released at once. A burst's output has ended
when its last beat has left ``chest_out``, so neither can overtake the held
beats of an earlier symbol.

Reset
-----

While ``rst_n`` is low, ``chest_in_ready`` and ``chest_cy_ready`` are low
and no valid or pulse output is raised, so nothing is taken or sent. Reset
clears every control register: the input skid is emptied, the burst count
starts again, every block is
free and the allocation starts at block 0, and a pass, a pending terminator,
a queued result or a pending snapshots-done notice is dropped. The hold
queue, its prefetch stages, the Hr queue and the pilot-delta queue are
emptied, and a request in the channel store's request or read tree is
dropped. The RAM
contents are kept, but a block is always rewritten by a channel pass before
an output pass reads it. The first cycle after release
takes beats.

Ports
-----

=========================  ======  =====  ==============================================
Port                       Dir     Width  Meaning
=========================  ======  =====  ==============================================
``chest_in_*``             in             FFT beat, taken on ``chest_in_take``
``chest_in_ready``         out     1      High out of reset while the input skid holds at most one beat
``chest_g_valid/ctx/g``    in             Integer offset of a burst
``chest_grid_rd_en/addr``  out     1/10   Grid store read (received grid index)
``chest_grid_rd_data``     in      128    Grid word, two cycles later
``chest_grid_release``     out     1      Pulse: done with the grid store
``chest_x1_*``             out/in         X1 table read, grid index, 2-bit code
``chest_x2_*``             out/in         X2 table read, word index, 32-bit word
``chest_pn_*``             out/in         PN table read, word index, 32-bit word
``chest_pat_*``            out/in         Pattern table read, entry, 5-bit offset
``chest_rec_req/ctx``      out            Record store read request and slot
``chest_rec_grant/valid``  in      1/1    Grant, and the record 3 cycles later
``chest_rec_data``         in             Shared record bus
``chest_go_*``             out            Pulse: the burst's data may flow
``chest_fine_*``           out            Pulse after every pass: window shift, 12-bit signed
``chest_snap_*``           out            Snapshot write: parity, odd, idx, base, four chains' H
``chest_sdone_*``          out            Pulse: snapshots written up to symbol ``sym``
``chest_cy_*``             in/out         Corrected data bins, valid/ready
``chest_out_*``            out/in         Output bins, valid/ready
``chest_out_mask/mod``     out     4/2    Burst's chain mask and modulation
``chest_out_scale``        out     16     Burst's ``LLR_SCALE[15:0]``
``chest_res_*``            out            Pulse: fine (16-bit), nv (4 x 16), flags
=========================  ======  =====  ==============================================

``chest_in_ready`` is a register, gated only by ``rst_n``, and depends on
no other input. ``chest_snap`` has no ready: tracking takes every write.
``chest_cy_ready`` is high when the output pipeline can take a beat.

Memories
--------

========================  ============  ===================================  ============
Memory                    Words x bits  Macros                               Wrapper
========================  ============  ===================================  ============
Preamble store            1,024 x 512   8 fakeram7_256x256 (4 deep, 2 wide)  single-port
Channel store, 24 blocks  128 x 512     2 fakeram7_256x256 per block, 48     single-port
Hold queue                64 x 64       none (6 register arrays)             small array
========================  ============  ===================================  ============

Both stores use the RAM wrapper's wide tiling. The wrapper takes a
parameter that selects the PDK's 256 x 256 macro as its tile whatever the
depth, so an array is built from ceil(depth / 256) rows of ceil(width / 256)
macros. Each macro holds two chains' words (chains 0 and 1 in one, 2 and 3
in the other), and the four chains always share the address. A 128-word
channel-store block uses the lower half of the address range of its two
macros. The macro's LEF and Liberty views join the layout configuration's
macro lists and the synthesis script's library list, and its simulation
model joins the others used with the macros.
We keep one block per macro pair, because the channel pass and an output
pass can use two blocks in the same cycle and a macro has one port. The
unit holds 56 macros, against 16 fakeram7_2048x39 and 384 fakeram7_256x32
before (400), and about 156,400 um2 of macro area against 189,000 um2.

Channel store organisation
--------------------------

The 24 blocks form six groups of four neighbouring blocks (group q holds
blocks 4q to 4q + 3, eight macros). A group is placed as one cluster, and
every bus that leaves it is registered beside its macros, so no request or
read data crosses the die in one cycle.

**Request tree.** The store has two request lanes, one for the channel
pass (writes only) and one for the output pass (a read or a write-back).
Both can be active in the same cycle, always on different blocks. A request
is decided in cycle t, and its block is found then from the burst's base and
the word (see `Flow and channel-store blocks`_). The request moves through
two registers:

========  ============================  ===================================================
Cycle     Register                      Contents
========  ============================  ===================================================
t + 1     root request register, one    per lane: valid, write, block, address in block,
                                        512-bit write data
t + 2     group request register, one   per block of the group: enable, write, source lane
          per group                     and address; per lane: 512-bit write data
========  ============================  ===================================================

The macros of a block see only their group's register and a two-way data
select driven by it, so the request reaches their pins in cycle t + 2 and
the write or read takes place at the end of that cycle.

**Read tree.** The read data of a block is registered inside its wrapper
(cycle t + 4). Each group then selects its block's word into a group read
register beside its macros (t + 5), and a root read register in the middle
of the store selects among the six groups (t + 6). Each register of the
tree loads only when a read reaches it, so the store's output holds the
last word read until the next read's word replaces it. A read decided in
cycle t therefore returns its word on the store's output in cycle t + 6
(``MCH_CHEST_STORE_LAT``), and a write decided in cycle t is in the RAM
from cycle t + 3 on. The channel pass only writes, so the read latency
touches the output pass alone.

The preamble store is one cluster of eight macros with a write register per
macro column. Its reads come from a register of the channel pass and keep
the wrapper's latency of two cycles, so the pass and its figures do not
change.

**Output pass timing.** The output pass decides the read of a word in the
cycle its first bin is taken on ``chest_cy``, and writes back a word from a
one-entry buffer (see below). Its PN table read is registered as well. For
a bin taken in cycle t whose bin number is a multiple of 32, the table set
and word address are on ``chest_pn_set`` and ``chest_pn_addr`` in cycle
t + 1 and stay there until a bin of another word is taken, and the word is
on ``chest_pn_data`` in cycle t + 3.

The PN bit does not travel with Hr. Bin 32m captures the PN word when it
leaves the third taking stage, which is no earlier than t + 3, and every bin
takes its PN bit as it leaves that stage, from the word captured by its own
bin 32m, and carries the bit down the stages with the beat. At most two more
bins are taken before bin 32m leaves that stage, and they belong to the same
PN word, so the table address has not moved. For example, at full rate with
pilots at bins 29, 30 and 31, bin 32 is taken one cycle after bin 31 and
moves the table address to word 1 two cycles later, but bin 31 took its bit
from word 0 when it left the third stage, before bin 32 got there.

The tree holds no beat. A beat still moves into the taking stages in the
cycle it is taken, so ``chest_cy_ready`` and the hold queue do not change.
The taking stages hold only when the hold queue is full and the beat in the
last taking stage cannot move into it, and ``chest_cy_ready`` is low exactly
then.
Because the next read of the output pass is decided at least four beats
after a word's read, the word stays on the store's output from t + 6 until
at least t + 10, and every bin of the word, taken in cycle t' (t <= t' < the
next read), finds it there in cycle t' + 6, whatever the stalls. So each
bin's stored value is picked off the output exactly six cycles after its
take. The snapshot is written from it one cycle later (t' + 7), and the
value enters an Hr queue of eight entries, which the beat reads when it
leaves the seventh taking stage. Every beat and terminator that enters the
taking stages puts one value into the queue six cycles later (a bad beat or
a terminator reads nothing, and its value is replaced by zero), so the
queue stays in step with the stages. The output pass has ten taking stages
(it had six), so every beat leaves ``chest_out`` four cycles later than
before with every sink ready. A beat leaves the seventh stage no earlier
than seven cycles after its take, so its value is always in the queue by
then, and the queue holds only values of beats in the first seven stages,
at most seven, so it never fills.

For example, a word whose first bin is taken in cycle t is in the root
request register in t + 1 and in its group's register in t + 2, and is read
at the end of t + 2. It is on the store's output from t + 6 until the next
word's read returns, in t + 10 at the earliest. Bins 4w + 1 to 4w + 3,
taken in t + 1 to t + 3 at full rate, pick their values in t + 7 to t + 9.
At Df = 32 a 400-cycle stall of ``chest_out`` fills the release stages, the
prefetch and then the hold queue. If the taking stages hold from cycle u,
the last beat was taken in u - 1, and the beats taken in u - 7 to u - 1 sit
in the first seven stages. Their values reach the Hr queue in u - 1 to
u + 5, and their snapshot writes leave in u to u + 6, while
``chest_cy_ready`` is low.

A burst's blocks are freed when its last beat leaves ``chest_out``, and its
last write-back reaches the RAM up to three cycles after that (a cycle in
the buffer and two in the tree). This is safe, because a freed block is
written next by a channel pass, which starts only after a whole FULL window
has been stored.

The preamble store is separate from the channel store because the two are
written in different orders. A single-port RAM without a write mask can take
the bit-reversed preamble only as words of bins k mod (N/4), while the output
passes need words of four adjacent bins, so the pass reads one layout and
writes the other.

The channel pass writes one channel-store word per four cycles per stream,
never more than one a cycle. An output pass reads one word per four bins as
the bins are taken and writes it back after its fourth bin has left the hold
queue. Reads are never decided in two consecutive cycles, so a write waits at
most one cycle in its buffer. A word's write-back is decided at most 84
beats after its last bin was taken (ten taking stages, 64 in the queue, four
in the prefetch and its reads, and the six release stages), plus that cycle
in the buffer. The next symbol's read of the same word is decided at least
N - 3 beats later, and both pass the same registers of the tree in order,
so the read always returns the updated word.

Limits
------

* The smoother does not reach across the quarter boundaries at N/4 and 3N/4,
  so three bins on each side of them are smoothed one-sided.
* The noise sum leaves out the bins next to DC, the band edges and the
  quarter boundaries, about 12 to 24 bins.
* A sample-clock offset moves the FULL window against the SHORT one, and its
  inter-carrier interference stays in the residual, so nv reads high at high
  SNR (about 0.9 dB at 30 dB with 20 ppm at N = 1,024). The ±0.5 dB bound on
  the mean of nv is stated without a clock offset.
* nv saturates at 65,535, that is a noise variance of about 2^20 at the FFT
  output.

Tests
-----

The unit bench (``dv/unit/chest``) drives both units with the preamble
windows in bit-reversed order and the data bins in natural order, under
random stalls on every port, and compares every result bit for bit with the
verification model. The generator sends the preambles as the transmitter
builds them, each symbol the inverse FFT of its bins with its cyclic prefix,
through a flat channel per chain and the residual offset 4g at the absolute
sample index. It cuts the windows a known lead early and takes them through a
forward FFT. The true H at bin k is then the chain's gain times the offset
phase of the FULL window's start times exp(-j*2*pi*k*lead/N), and without
noise the generator refuses model vectors whose H is more than 1% away from
it. The noiseless cases that check the rotation use odd g of both signs at
CP = N/16 and at a CP that is not a power of two (N = 256 with CP = 16 and
g = 3, N = 1,024 with CP = 64 and g = ±1, and CP = 200 with g = 3 and -1).
The opposite rotation turns the grid bins' combined estimate by about
16*pi*g*CP/N there. The hand-over case runs three bursts at N = 4,096, which fill the channel
store while the first is still leaving, and a fourth that must wait for the
first burst's blocks. That wait must fill the input skid, so
``chest_in_ready`` falls. The unit's bound checker follows the skid with its
own queue of the beats taken and not yet used. It asserts that, out of
reset, ``chest_in_ready`` is high exactly while at most one beat is held, that the
beat used is always the oldest one, and that only a first beat is ever kept
at the head. The long-then-short cases run groups of one burst at
N = 4,096 and two or three at N = 256, and no full-band preamble at N = 256
may find too few blocks free. The snapshots-done case stalls ``chest_out``
for 400 cycles in the middle of a symbol at N = 256. In every case each
notice must carry the burst's base, follow the last snapshot write it covers
and come within 32 cycles of its symbol's last bin, and every data symbol
and every pass must get one.

The hold-queue cases (``chest_hold_*``) run the output pass at Df = 32 and
9. At Df = 32 one case stalls ``chest_out`` for 400 cycles in mid-symbol, so
the queue fills and ``chest_cy_ready`` falls, one sends a bad data window
right behind a good symbol, one sends bad SHORT and FULL windows while an
earlier burst's output is still held, and one resets the unit while beats
are held. The unit's bound checker asserts that the hold queue, its prefetch
stages, the Hr queue and the pilot-delta queue never overrun or underrun,
that every read of the channel store returns the word last written to its
block and address on the store's output exactly ``MCH_CHEST_STORE_LAT``
cycles after it was decided and the word stays there until the next read
returns, that the two request lanes never meet in one block, that the
output pass's snapshot write comes exactly seven cycles after the take of a
snapshot bin (in both directions), that a data symbol's notice comes
exactly eight cycles after its last bin was taken, and that the
entries still held are exactly the open segment, which the next pilot, a bad
beat or the last bin of a half releases. The same rules, the order of the
beats and the wait bound after release are also proved with the ten taking
stages, at a hold queue of 8 entries (``dv/formal/README.rst``, output
pass). The proof adds the Hr queue's count: the queue holds one value for
every beat or terminator in the first seven taking stages that entered them
at least six cycles ago, so at most seven values.

The PN edge case (``chest_pn_edge_df8``) puts pilots at bins 32m + 29 to
32m + 31 (Df = 8, offsets 5, 6 and 7) at full rate, so that the bin after
each of them moves the PN table address two cycles later. The macro cases
(``chest_macro_*``) run the hand-over and the full hold queue with both
stores on the simulation models of the PDK's 256 x 256 macro.

The truth cases (``chest_truth_*``) check the design against the true channel
instead of the model, so they hold even where the model and the design share
a mistake. Every used bin of H on ``chest_out`` must lie within 1% of the
true H, every unused bin must be zero, and the fine timing must lie within
one sample (256) of 256 (lead - CP/2). That bound is a check of these cases,
whose windows lie within four samples of the CP's middle at the nominal
level, not a precision of the unit (see `Channel pass`_, step 3). A nonzero
fine record must lie within
a sample of the true shift. It must come when the true shift exceeds the
threshold by more than a sample, and must not when it stays a sample or more
inside it. One case has its windows in the middle of the CP, and the others
lead by three samples more and four samples less. They set ``BACKOFF`` words
that the unit must ignore. The cases use CP values at which the opposite
rotation of the short preamble also moves H by more than 1%. An estimator
that takes the ramp with the wrong sign misses H by far more than 1%, and
one that smooths without removing the measured ramp bends H at N = 256 by
more than 1% across the band.

The noise cases (``chest_nv_truth_*``) check nv against the noise that the
generator adds to the FFT outputs (sigma^2 / 256, with sigma^2 twice the
variance per component). The mean over the four chains must lie within
0.5 dB and each chain within 1.5 dB, at about 30 dB and 10 dB SNR per bin
and with the short preamble dropped once. With every tap zero the residual
vanishes and nv must read 65,535 (``chest_nv_no_smoothing``).
