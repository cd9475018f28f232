Machias-OFDM interface specification
====================================

Machias-OFDM receives scheduled uplink bursts on four antenna chains. Software
queues one job descriptor per expected burst. The block searches the
descriptor's arrival window for the burst's preamble, estimates timing and
carrier offset, demodulates the burst and sends one report per descriptor. The
full build (``mch_ofdm_rx``) delivers 6-bit LLRs. The sync-only build
(``mch_ofdm_sync``) delivers each chain's corrected frequency-domain symbols,
channel estimates and noise variances to an external MIMO detector.

This document specifies what is seen at the ports. The register map, the
table sets and the outcome of requests that meet on one resource are in
:doc:`registers`. The arithmetic of each unit is in the unit documents under
``doc/units/``.

Clock and reset
---------------

The block has one clock, ``clk`` (450 MHz, equal to the top sample rate), and
one active-low asynchronous reset, ``rst_n``. Reset is asserted asynchronously
and released inside the block by a two-stage synchronizer, so the logic leaves
reset on the second rising edge of ``clk`` after ``rst_n`` rises.

While the block is in reset every ready and valid output is low
(``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
``s_axil_arready``, ``s_axil_rvalid``, ``s_desc_tready``, ``m_rpt_tvalid``,
``m_llr_tvalid`` or ``m_sym_tvalid``), so no transfer is accepted. ``irq`` and
``agc_hold`` are low and ``agc_gain`` holds the preset of the conditioner's
``CTRL`` register. The first cycle in which the internal reset is released
accepts transfers. Reset clears every queue, context, sticky bit and
register. Nothing in the block relies on initial values.

Ports
-----

Both builds share every port except the output stream.

================  =====  =========  =========================================================
Port              Dir    Width      Description
================  =====  =========  =========================================================
clk               in     1          Clock, 450 MHz
rst_n             in     1          Asynchronous reset, active low
s_adc_tdata       in     96         Four ADC streams, chain c at [24c +: 24] as {Q, I}, 12-bit two's complement each
s_adc_tvalid      in     4          Valid per chain
sample_time       in     64         Sample-time counter of the sample on ``s_adc_tdata``
s_axil_*          both   16/32      AXI4-Lite slave, 16-bit address, 32-bit data, ``awprot`` and ``arprot`` ignored
s_desc_tdata      in     256        Job descriptor, one beat per descriptor
s_desc_tvalid     in     1          Descriptor valid
s_desc_tready     out    1          Low while the descriptor queue (8 entries) is full
m_rpt_tdata       out    256        Burst report, one beat per descriptor
m_rpt_tvalid      out    1          Report valid
m_rpt_tready      in     1          Report ready
m_llr_tdata       out    48         Full build: 8 LLRs of 6 bits, LLR i at [6i +: 6]
m_llr_tvalid      out    1          Full build: LLR valid
m_llr_tready      in     1          Full build: LLR ready
m_llr_tlast       out    1          Full build: last beat of a burst
m_llr_tuser       out    8          Full build: beat flags (see `Output streams`_)
m_sym_tdata       out    256        Sync-only build: chain c at [64c +: 64], Y at [64c +: 32] and H at [64c+32 +: 32]
m_sym_tvalid      out    1          Sync-only build: symbol valid
m_sym_tready      in     1          Sync-only build: symbol ready
m_sym_tlast       out    1          Sync-only build: last beat of a burst
m_sym_tuser       out    8          Sync-only build: beat flags
agc_gain          out    32         Gain word per chain, chain c at [8c +: 8]
agc_hold          out    4          AGC hold strobe per chain
irq               out    1          Interrupt, level, active high
================  =====  =========  =========================================================

Every AXI4-Stream port follows the usual rules: a beat transfers in a cycle
with valid and ready high, and a source holds valid and data stable until the
beat transfers.

ADC streams
-----------

Each chain delivers one complex sample per clock at most, as 12-bit I in
bits [11:0] and 12-bit Q in bits [23:12] of its slice. ``s_adc_tvalid`` may
be low for lower sample rates. The input never stalls: there is no ready.

The chains enabled in the ``CTRL`` register must be valid together. A sample
slot exists in a cycle where any enabled chain is valid. If enabled chains
disagree, the disagreeing chains' bits are set in the sticky ``CHAIN_ERR``
register, the interrupt status bit is set, and a missing sample is taken as
zero. Chains that are not enabled are ignored.

``sample_time`` gives the absolute index of the sample slot. It must advance
by exactly one from one sample slot to the next. When it does not, the block
sets a sticky error and interrupt status bit and resynchronises its internal
counter to the input. Descriptors and reports give times in this count,
which must stay below 2^62.

Job descriptors
---------------

A descriptor is one 256-bit beat. Fields not listed are reserved and must be
zero.

=========  ======  =========================================================
Bits       Name    Meaning
=========  ======  =========================================================
[15:0]     tag     Software tag, returned in the report
[19:16]    nlog2   FFT size N = 2^nlog2, legal 8 to 12
[23:20]    chains  Chain mask, bit c enables chain c, not zero
[25:24]    mod     Data modulation: 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
[26]       tset    Table set
[27]       preset  AGC preset enable
[30:28]    pairs   Number of preamble pairs K, legal 1 to 5
[42:32]    cp      Cyclic prefix length, a multiple of 8 from L(N) to N/4
[55:44]    win     Arrival window W in sample positions, legal 1 to 2,048
[63:56]    space   Pair spacing S in symbols, at least 2 when K > 1
[127:64]   start   Absolute sample index of the first window position, below 2^62
[139:128]  ndata   Number of data symbols, legal 1 to 4,095
[155:144]  used    Used band U in bins, even, from 2 to N - 2
[165:160]  pspace  Pilot spacing Df in bins, legal 8 to 32
[172:168]  pper    Pilot pattern period P in symbols, legal 1 to 16
[183:176]  gain    AGC preset gain word, used when preset is set
[223:192]  dopp    Doppler pre-compensation, signed phase increment in 2^-32 cycles per sample
[255:224]  ramp    Doppler ramp, signed change of the increment in 2^-56 cycles per sample per sample
=========  ======  =========================================================

A burst is one to five preamble pairs followed by ``ndata`` data symbols. A
pair is a short preamble (QPSK PN on every fourth used bin, so its time
signal repeats four times, plus a cyclic prefix) followed by a full-band
preamble (QPSK PN on every used bin at half amplitude). Pair k starts k*S
symbols after pair 0, and the data symbols follow the last pair. Every symbol
is N + CP samples long.

The window position d of a burst is the sample index at which the short
preamble's last sample of pair 0 arrives, and the window covers positions
``start`` to ``start + win - 1``. A window that opens after its start
(``late_open``) is searched only from its opening to ``start + win - 1``, and
one that has no position left gives a LATE report. The window's earliest
opening is its arm time plus N + CP + 64, and its lead λ is the number of
positions from the earliest opening to its opening (zero for a late window).

The decision places the burst's window position at d^ = p + CP/2, where p
is the decided position of pair 0's short-preamble last sample, so the
report's timing is p - (N - 1) + (K - 1) S (N + CP). A window binds the
burst when the window's peak reaches the threshold and d^ lies in its
binding region, from a positions before the opening to CP/2 positions
after ``start + win - 1``, with

    a = min(CP/2, λ + 80)

With K > 1 it also needs the second-correlation sums of its first and last
passes at the peak to agree: sums within a factor of 8 of each other always
pass, and a factor of 16 or more is always refused (double correlator
document, Decision). A burst one or more pair spacings off its window has a
pair in only one of those passes, so it is refused, unless another burst's
preamble lies where its missing pair would be (for example a one-pair burst
that ends one CP before it, with S - 2 data symbols). A window that binds no
burst closes with a TIMEOUT report.

A burst timed inside its CP has d^ within CP/2 of d. Every such burst whose
window position lies among the searched positions is therefore bound where
a = CP/2, which holds for a CP of 160 or less and for a lead of at least
CP/2 - 80. Where a is smaller, a burst just after the opening is bound when
it is timed at least CP/2 - a samples after the start of its CP, as every
noiseless burst is. A noiseless burst that is bound is timed inside its CP, and its
samples after the DC snapshot (see `AGC interface`_) are corrected with a
DC estimate formed before its first sample. A window armed late or just in
time can bind a burst that began shortly before the snapshot. That burst's
samples up to the snapshot, which all lie in its first CP, are corrected
with the estimate as it learns.

The carrier frequency applied before detection is
``dopp + ramp * 2^-24 * (t - start)`` in 2^-32 cycles per sample at absolute
sample index t. The residual offset to acquire after this pre-compensation
is within ±34 subcarrier spacings.

A descriptor is checked when it reaches the head of the queue. It is illegal,
and gives an INVALID report in its turn and no window, when any field is out
of its legal range, or when, with K > 1, the passes overlap:
W + 2 * span > S * (N + CP), because the window RAM takes one update per
clock. Here span is the edge-search span latched from the ``SPAN`` register,
or N/2 + CP where that register is zero or larger. A start of 2^62 or more
is not checked, and such a descriptor must not be sent.

L(N), the smallest legal CP, is 32 for N = 256 and 512, 48 for 1,024, 64
for 2,048 and 96 for 4,096. It is the smallest CP at which every noiseless
burst with the reset edge and back-off registers is timed inside its CP,
with one to five pairs at the smallest spacing (double correlator document,
Back-off and CP lower bound over table sets).

Bursts may follow one another one CP apart, counted from the last sample of
one burst to the first sample of the next. A noiseless burst stays inside
its CP when the burst before it is at most 9 dB stronger in mean power, and
a weaker burst before it needs no limit. A larger step can move the
decision outside the CP.

No legal descriptor can overrun the burst buffer
on its own: the largest backlog of one burst in the budget below is 11,968
samples of 16,384 (N = 4,096, CP = 1,024, W = 2,048), which leaves more
than 2,048 samples for output stalls, so there is no backlog rule. The
controller document works the figure.

Reports
-------

Every descriptor gives exactly one report, and reports leave in descriptor
order. A burst's report leaves after the burst's last output beat has been
accepted.

=========  =======  ===========================================================
Bits       Name     Meaning
=========  =======  ===========================================================
[15:0]     tag      Descriptor tag
[19:16]    status   0 OK, 1 TIMEOUT, 2 INVALID, 3 LATE, 4 ABORT, 5 OVERFLOW
[24:20]    g        Integer offset step g, signed, offset 4g spacings
[30:25]    ctx      Context slot that served the descriptor
[47:32]    flags    See the flag table
[63:48]    peak     Mean second-correlation product at the peak, T/(K*CP/2), 12 fraction bits
[127:64]   timing   Absolute sample index of the first sample of the last pair's short-preamble FFT window
[143:128]  frac     Fractional offset, signed, spacings with 13 fraction bits
[159:144]  fine     Fine timing, signed, samples with 8 fraction bits: the full-band window's measured lead less CP/2
[171:160]  nsym     Data symbols delivered
[183:176]  slips    Window slips requested by tracking
[191:184]  stuffs   Window stuffs requested by tracking
[255:192]  nv       Noise variance per chain, chain c at [192+16c +: 16], in units of 256 LSB^2 of Y
=========  =======  ===========================================================

Fields that a status leaves without meaning are zero: an INVALID or LATE
report, and an ABORT report of a window that was still open, carry the tag
and status only, and a TIMEOUT report adds the peak.

The ``ctx`` field of a detected burst names the context slot that held its
descriptor from the capture (when it left the queue) to the acceptance of
its report. A descriptor takes the lowest-numbered slot that was free in the
cycle before its capture, and a slot is free again from the second cycle
after its report is accepted. The capture cycle depends on when the previous
window closed, which is not seen at the ports, so the field is checked by
this rule: if any output beat of a burst came before the acceptance of the
report of an earlier burst, the two reports carry different ``ctx`` values.
For example, with bursts A and B in that order, B's first output beat in
cycle 9,000 and A's report accepted in cycle 9,400, A and B were in flight at
once and their slots differ. Every value is below ``MCH_CTX_NUM`` (56, also
in ``BUILD``).

===  ==================  ====================================================
Bit  Flag                Meaning
===  ==================  ====================================================
0    late_open           The window opened after its start
1    g_edge              The integer search peaked at g = -9 or g = 9
2    offset_range        The total offset frac + 4g lies outside ±34 spacings
3    agc_step            An AGC gain step fell inside an FFT window of the burst
4    agc_short_drop      A step inside the short preamble's window dropped it from the estimate
5    agc_full_invalid    A step inside the full-band preamble's window, so the estimate is invalid
6    tvalid_err          Enabled chains disagreed on valid during the burst
7    time_err            The sample-time input jumped during the burst
8    fine_shift          The fine timing shifted the data windows
9    window_clamp        The decided position lay before the lag record, so the lags were read at its start
===  ==================  ====================================================

The statuses mean:

* OK: the burst was detected and every data symbol was delivered.
* TIMEOUT: the window bound no burst, because its peak stayed below the
  threshold, the decision placed the burst outside the window's binding
  region, or the first and last passes disagreed (see Job descriptors). The
  report's peak tells these apart only by its value.
* INVALID: the descriptor broke a rule above.
* LATE: the window had already passed when it could be armed.
* ABORT: an abort ended the window or the burst (``nsym`` tells how many
  data symbols were delivered).
* OVERFLOW: samples were overwritten before they were read, so the burst
  ended at its last complete symbol.

Output streams
--------------

Both output streams carry one beat per data bin, in the order the bins leave
the channel estimator: symbol by symbol, and within a symbol in increasing
natural FFT bin index. Pilots, DC and guard bins give no beat. ``tlast``
marks the last data bin of a burst.

===  ==============  ==========================================================
Bit  tuser flag      Meaning
===  ==============  ==========================================================
0    burst_first     First beat of a burst
1    symbol_first    First beat of a data symbol
2    terminator      The burst was cut short: no data, ``tlast`` set, no other flag
3    header          Sync-only build: the beat carries noise variances
===  ==============  ==========================================================

A burst that ends early (abort or overflow) after it has sent beats ends with
one terminator beat, whose data is zero and whose ``tlast`` is set. A burst
that ends before its first data beat sends nothing.

In the full build each beat carries eight 6-bit two's complement LLRs. LLR i
sits at bits [6i +: 6], and only the first 2, 4, 6 or 8 are used for QPSK,
16-, 64- and 256-QAM; the others are zero. The bit order and the Gray
mapping are given in the equalizer and demapper document.

In the sync-only build each burst starts with one header beat (``header``
and ``burst_first`` set) whose bits [16c +: 16] carry chain c's noise
variance, in units of 256 LSB^2 of the 16-bit Y. Each data beat then carries, for chain c, the corrected symbol Y at
[64c +: 32] and the channel estimate H at [64c+32 +: 32], each as {Q, I} of
16 bits. Chains outside the burst's chain mask carry zero.

AGC interface
-------------

``agc_gain`` carries one gain word per chain for the RF front end, which
applies a new word after its own latency. The conditioner programs the
expected latency and blanks the settle period that follows a step, so a
blanked sample never reaches the burst buffer or the meter. The coarse
detector instead sees the samples unblanked and rescaled to undo the loop's
own steps since its arming (coarse detector document, Gain compensation),
so a step anywhere in a preamble ahead of the crossing does not move the
timing. ``agc_hold`` is high while the
gain of the chain must not change: from the first coarse-metric threshold
crossing in the last pass of a window (or from arming when the descriptor
presets the gain, so the loop cannot undo the preset) until the burst's end
time, timing + N + (1 + ndata)(N + CP) from the bound timing, which window
shifts made later do not move, or until its report is accepted if that comes
first, as for a burst cut by an abort or an overflow, or until the window
closes without a detection. The holds
of every burst in flight are ORed. The gain word's scale and the loop are in
the conditioner document.

DC removal has a hold of its own. Every armed window marks the snapshot
sample s = open - 2(N + CP) - 32, where ``open`` is its first position, but
no earlier than 32 samples after its arm time. From the next sample the DC
estimates of all chains are frozen, until the window closes without a
detection or, for a bound burst, until 1,024 samples after its end time,
also when an abort or an overflow ended it earlier. Where the arm time
sets s, the estimate that is frozen is the one the conditioner had before
sample 512 floor(s/512) - 512, 512 to 1,023 samples before s, so that it
holds no sample of a burst that began shortly before the arming. A snapshot
sample that an earlier bound burst's hold already freezes keeps that
estimate. So a bound burst
is corrected after s with an estimate that holds none of its samples, and
the samples of a detected burst never enter the estimate kept after it. A
preset window's ``agc_hold`` from its arming does not freeze the estimate.
The conditioner document (DC estimate of a burst) gives the exact slots.

Interrupt
---------

``irq`` is the OR of the sticky bits of ``IRQ_STATUS`` that are enabled in
``IRQ_ENABLE``. Writing one to a status bit clears it.

Throughput and latency
----------------------

The input never stalls, and the burst buffer is the only elastic element.
The budget below shows that with every sink ready no sequence of legal
descriptors overflows it. It rests on one rule: the FFT output waits only
for output backpressure. It never waits for the channel pass, for
channel-store space or for a pilot snapshot, so the reader takes N cycles
per window against the N + CP samples that each symbol brings, and every
symbol read pays back CP samples of backlog.

Figures for one FFT size are worked at its smallest legal CP, L(N), with
W = 2,048 and the default span. A larger CP brings a larger backlog but pays
back more of it with every symbol, so the backlog drains in fewer symbols
and those figures only relax. Bounds that mix sizes count 16 samples paid
back per symbol, half the smallest L(N), so they hold at every legal CP.

The figures in the table are design values. The last column names the test
that checks each one, and the README's known issues say which of them do
not pass yet.

====================================  ==============================================  ===========================
Item                                  Figure                                          Checked by
====================================  ==============================================  ===========================
Input                                 4 chains x 1 sample per clock, never stalled    not measured
FFT                                   1 beat per clock, never held with every sink    ``top_b2b_*``
                                      ready
Skid stage                            1 cycle of latency, no bubble                   ``skid_*``
Bin pipeline per data symbol          N + e cycles, e <= 2 for the whole chain        ``reo_fast``, ``top_b2b_*``
Channel pass (P)                      at most N + 160 cycles from the FULL window's   ``chest_*``
                                      last beat to its snapshot-done pulse
Pilot walk and estimate               at most max(3 ceil(N/Df) + 56, 106) cycles      ``track_*``
                                      after the symbol's snapshot-done pulse
Snapshot-done pulse for symbol j + 2  at most 32 cycles after the channel estimator   ``chest_*``
                                      took symbol j's last bin
Decision                              window end + right span + 79 at the earliest,   not measured
                                      + max(span/2 + 64, 79) at the latest
Worst backlog                         N + CP + W + span + span/2 + 192, at most       ``top_b2b_*``
                                      11,968 samples of 16,384
====================================  ==============================================  ===========================

**Per-symbol cost.** Every unit after the FFT handles one bin per clock.
The reorder buffer, tracking and the channel estimator start a data symbol
in the cycle after the previous one ended. The budget allows the whole chain
after the FFT, skid stages included, at most two idle cycles per data symbol
in total, because idle cycles of different units at different points of a
symbol add up. The bin pipeline therefore takes N + e cycles per data symbol
with e <= 2 (e = 0 by design). This is below the smallest legal CP of 32,
so the output gains at least 30 cycles per symbol on the input even when it
is the bottleneck.

**Channel pass.** The channel estimator's pass takes two sweeps of its
preamble store and ends with the snapshot-done pulse of symbols 0 and 1 at
most P = N + 160 cycles after the FULL window's last beat. Its snapshot
writes and those of an earlier burst's output pass go into tracking's
snapshot store, at most (5 L + 23) / 8 of them in any L cycles (channel
estimator document, Snapshot rate). Tracking's walk gives way to them, so
a walk of R reads issues its last read at most 3 R + 2 cycles after it
starts reading, which holds because every walk has R >= 8 reads (tracking
document, Pilot walk).

**Steady state within a burst.** The output pass of symbol j + 2 may start
once its phase estimate is ready. The channel estimator takes symbol j's
last bin at most 24 cycles after the reorder buffer read it (four cycles
of reorder buffer, nine of tracking's output pipeline, the skid stages), it
sends the snapshot-done pulse for j + 2 at most 32 cycles later, and the
walk and estimate take at most max(3 ceil(N/Df) + 56, 106) cycles. Symbol
j + 1's output pass lasts N cycles in between, so consecutive output passes
follow each other with no wait when

    max(3 ceil(N/Df) + 112, 162) <= N

The worst case is N = 256 with Df = 8: 208 <= 256.

**Queued work.** Let Q be the output work queued in the bin pipeline: N + e
cycles for every data symbol that has left the FFT and whose output pass
has not ended. The first symbol of a burst also waits for its estimate,
which adds at most

    L(0) <= max(0, P - N) + max(3 ceil(N/Df) + 64, 114)

cycles, at most 320 at N = 256 and 1,760 at N = 4,096 (Df = 8). Otherwise Q
grows only while the FFT runs at full rate on data symbols, by at most e
per symbol, and each burst's two preambles let it shrink by 2N. The FFT
runs at full rate only while the burst buffer holds a backlog, and each
symbol read pays back at least 16 samples of it, so over a drain of the
largest backlog Q grows by at most 2 x 11,968/16 = 1,496. Hence
Q <= 4,096 + 1,760 + 1,496 = 7,352 cycles (5,856 with e = 0).

**Reorder buffer.** The store holds the queued symbols and the one being
written, at most 7,352 + 4,096 = 11,448 of its 12,288 bins, so the FFT
never waits for space. At one size alone the margin is wider. At N = 4,096
symbol j + 3 needs the blocks of symbol j, which are free in time when
L(j) + e <= N, where L(j) is the time from symbol j's last beat at the FFT
output to its first output read. At CP = 96, the smallest legal CP at this
size, the largest backlog is 9,648 samples, which the reader pays back in
101 symbols, so L <= 1,760 + 2 x 101 = 1,962.

**Channel store.** The channel store is 24 blocks of 512 bins per chain,
and a burst holds max(1, N/512) consecutive blocks from its FULL window's
first beat until its last output pass ends, at most Q + 112 <= 7,464
cycles after its last data symbol left the FFT (68 cycles of pipeline and
the output pass's hold queue, at most 44 cycles at Df = 32). Every later
burst that leaves the FFT in that time brings at least three windows of its
own size, at least 768 cycles. So when a FULL window of size Ni arrives, the blocks in use,
its own included, are at most the oldest holder's 8, one for each of at
most (7,464 - Ni)/768 later bursts, and its own: 8 + 5 + 8 = 21 at
Ni = 4,096 and 8 + 10 + 1 = 19 at Ni = 256, of 24. A FULL window therefore
never waits for blocks. Tracking's snapshot store gives every 256 bins of
channel store 64 entries, so it follows the same bound.

**Other waits.** The integer offset search lends the grid-store bank that
holds a burst's short preamble to the channel pass, which returns it with
its second sweep, within P cycles of the FULL window's last beat. The next
SHORT window can come one data symbol (N cycles) later, before that, so it
is written into the search's other bank. The channel estimator's single
preamble store is free in time, because the next FULL window comes at least
N + 256 cycles after the last one, later than P. Tracking never holds the
FFT.

**Correction records.** The burst buffer applies the correction record of
data symbol j to window j + D(N), and it waits for the record if the record
is late (see the burst buffer document). The record of symbol j leaves
tracking three cycles after its estimate, so it is in time while the bin
pipeline's lag behind the reader stays below about D N - 4,286 -
3 ceil(N/Df) cycles: 738 at N = 256 (Df = 8), 1,154 at 512, 2,498 at 1,024,
5,186 at 2,048 and 10,562 at 4,096. Within bursts of one size L stays below
these limits (at N = 256 and CP = 32 it peaks at 320 + 2 x 87 = 494). The
lag can pass the limit when short bursts follow a long one whose output is
still queued. The reader then waits until the record arrives, at most the
queued work less the limit (about 2,500 cycles at N = 256 after a burst at
N = 4,096), and the backlog grows by that wait once per such change of
size. This case is not yet worked in full or tested.

**Backlog.** Apart from the waits for correction records above, the reader
is never held, so the backlog rises only while a burst waits for its
decision, and it is at most the detection backlog
N + CP + W + span + span/2 + 192. That is 11,968 samples at N = 4,096,
CP = 1,024 and W = 2,048, which leaves 4,416 samples for output stalls.

The worked cases, with four chains and every sink ready:

============================================  ===========  ===========  ===============
Case                                          Input per    FFT cycles   Peak backlog
                                              period       per period
============================================  ===========  ===========  ===============
Ten-symbol bursts (one pair, eight data) at   42,016       40,960       9,648
N = 4,096, CP = 96, W = 2,048, one CP apart
A (N = 4,096, CP = 512, W = 2,048, one pair,  16,128       13,824       10,688
one data) then B1, B2 (N = 256, CP = 32,
W = 16, one pair, one data), one CP apart,
repeated
One burst at N = 256, CP = 32, W = 2,048,     288 per      256 per      2,768
2,000 data symbols                            symbol       symbol
============================================  ===========  ===========  ===============

In the first case the backlog falls by 1,056 samples per burst until the
reader waits for each decision, L stays below 1,776, and two bursts hold 16
channel-store blocks. ``top_b2b_s3_rx`` measures a peak backlog of 7,548
samples in it. In the second the FFT gains 2,304 cycles per group,
and B2's FULL window finds 15 free blocks while A's symbol is still in its
output pass. A's blocks can still be held when the next A's FULL window
arrives, about 294 cycles too early, and that window finds 14 free blocks.
The B bursts need a short window: B2's window is armed only after B1's
decision, so one CP apart it must satisfy W + 1.5 span + 662 <= 896. In the third the backlog drains at 32 samples per
symbol for the first 87 symbols, L stays within 494 cycles (two symbols of
the 48 the store holds), and from then on each symbol leaves at least 30
cycles of slack. The peak backlogs are the detection backlogs of the
descriptors.
The top-level tests that measure these cases are ``top_b2b_s3``,
``top_b2b_long_short`` and ``top_b2b_long_256``.
