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
counter to the input. Descriptors and reports give times in this count.

Job descriptors
---------------

A descriptor is one 256-bit beat. Fields not listed are reserved and must be
zero.

=========  =====  =========================================================
Bits       Name   Meaning
=========  =====  =========================================================
[15:0]     tag    Software tag, returned in the report
[19:16]    nlog2  FFT size N = 2^nlog2, legal 8 to 12
[23:20]    chains Chain mask, bit c enables chain c, not zero
[25:24]    mod    Data modulation: 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
[26]       tset   Table set
[27]       preset AGC preset enable
[30:28]    pairs  Number of preamble pairs K, legal 1 to 5
[42:32]    cp     Cyclic prefix length, a multiple of 8 from 16 to N/4
[55:44]    win    Arrival window W in sample positions, legal 1 to 2,048
[63:56]    space  Pair spacing S in symbols, at least 2 when K > 1
[127:64]   start  Absolute sample index of the first window position
[139:128]  ndata  Number of data symbols, legal 1 to 4,095
[155:144]  used   Used band U in bins, even, from 2 to N - 2
[165:160]  pspace Pilot spacing Df in bins, legal 8 to 32
[172:168]  pper   Pilot pattern period P in symbols, legal 1 to 16
[183:176]  gain   AGC preset gain word, used when preset is set
[223:192]  dopp   Doppler pre-compensation, signed phase increment in 2^-32 cycles per sample
[255:224]  ramp   Doppler ramp, signed change of the increment in 2^-56 cycles per sample per sample
=========  =====  =========================================================

A burst is one to five preamble pairs followed by ``ndata`` data symbols. A
pair is a short preamble (QPSK PN on every fourth used bin, so its time
signal repeats four times, plus a cyclic prefix) followed by a full-band
preamble (QPSK PN on every used bin at half amplitude). Pair k starts k*S
symbols after pair 0, and the data symbols follow the last pair. Every symbol
is N + CP samples long.

The window position d of a burst is the sample index at which the short
preamble's last sample of pair 0 arrives, and the window covers positions
``start`` to ``start + win - 1``. The carrier frequency applied before
detection is ``dopp + ramp * 2^-24 * (t - start)`` in 2^-32 cycles per sample
at absolute sample index t. The residual offset to acquire after this
pre-compensation is within ±34 subcarrier spacings.

A descriptor is checked when it reaches the head of the queue. It is illegal,
and gives an INVALID report in its turn and no window, when any field is out
of its legal range, or when either of these budget rules fails:

* Pass overlap (K > 1 only): W + 2 * span <= S * (N + CP), because the
  window RAM takes one update per clock.
* Buffer backlog: N + CP + W + span + span/2 + 192 + N/2 + 256 <= 14,336,
  which leaves at least 2,048 samples of the 16,384-sample burst buffer for
  output stalls.

Here span is the edge-search span latched from the ``SPAN`` register, or
N/2 + CP where that register is zero or larger. For example, N = 4,096,
CP = 1,024, span = 3,072 and W = 2,048 give 14,272 and pass. Note that with
the legal ranges and the clamped span the backlog rule cannot fail (14,272
is its largest value), so it is kept as a check of the budget only.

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
9    window_clamp        The decided position was clamped into the window to read the lags
===  ==================  ====================================================

The statuses mean:

* OK: the burst was detected and every data symbol was delivered.
* TIMEOUT: no peak above the threshold in the window.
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
2    terminator      The burst was cut short: no data, ``tlast`` set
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
blanked sample never reaches the detector. ``agc_hold`` is high while the
gain of the chain must not change: from the first coarse-metric threshold
crossing in the last pass of a window (or from arming when the descriptor
presets the gain, so the loop cannot undo the preset) until the burst's last sample has been written
into the burst buffer, or the window's close without a detection. The holds
of every burst in flight are ORed. The gain word's scale and the loop are in
the conditioner document.

Interrupt
---------

``irq`` is the OR of the sticky bits of ``IRQ_STATUS`` that are enabled in
``IRQ_ENABLE``. Writing one to a status bit clears it.

Throughput and latency
----------------------

The figures below are the architecture's budget. A figure measured in
simulation names the make target that measured it; a figure with no target
has not been measured yet.

=====================================  ===========================================  ===============
Item                                   Figure                                       Measured by
=====================================  ===========================================  ===============
Input                                  4 chains x 1 sample per clock, never stalled  not measured
Bin pipeline                           1 bin per clock for all chains               not measured
LLR output                             1 data bin (8 LLRs) per clock                not measured
Per symbol after the FFT               N + 8 cycles                                 not measured
Decision                               window end + right span + span/2 + 64        not measured
Per-burst channel pass                 at most N/2 + 256 cycles                     not measured
Worst backlog                          at most 14,336 samples of 16,384             not measured
=====================================  ===========================================  ===============
