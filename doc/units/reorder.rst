Reorder buffer
==============

The reorder buffer (``mch_reorder``) turns each data symbol from the FFT's
bit-reversed order into natural order and applies the burst's integer
carrier offset as a cyclic shift of the read address. It has three banks of
4,096 bins, each bank one single-port RAM of 4,096 x 32 bits per chain. A
data symbol is written into the next bank in rotation at its natural bin
index as it leaves the FFT, and the banks are read out in the same rotation.
Preambles (tag kinds SHORT and FULL) do not enter it. They are taken by the
integer offset search and the channel estimator, and ``reo_in_ready`` stays
high for them.

Ports
-----

====================  =========  ==============================================
Port                  Direction  Meaning
====================  =========  ==============================================
``reo_in_take``       in         The FFT beat is taken by all four consumers
``reo_in_ready``      out        This unit can take the presented beat
``reo_in_data``       in         Four chains of {Q, I}, 16-bit
``reo_in_bin``        in         Natural bin index of the beat
``reo_in_first``      in         First beat of a symbol
``reo_in_last``       in         Last beat of a symbol
``reo_in_tag``        in         Window tag
``reo_g_valid``       in         Integer offset g of a burst is known
``reo_g_ctx``         in         Context of that burst
``reo_g``             in         g, 5-bit two's complement (-9 to 9)
``reo_go_valid``      in         The channel pass of a burst is done
``reo_go_ctx``        in         Context of that burst
``reo_ctx_id``        out        Context of the symbol at the read head
``reo_ctx_rec``       in         Not used (all the unit needs is in the tag)
``reo_out_valid``     out        Output beat valid
``reo_out_ready``     in         Downstream takes the beat
``reo_out_data``      out        Four chains of {Q, I}, 16-bit
``reo_out_bin``       out        Output bin k, natural order 0 to N-1
``reo_out_first``     out        k = 0
``reo_out_last``      out        k = N-1
``reo_out_tag``       out        The symbol's window tag
====================  =========  ==============================================

Operation
---------

**Write side.** Each bank is FREE, WRITING or FULL. The first beat of a data
window needs the bank at the write pointer to be FREE. If it is not,
``reo_in_ready`` is low for that beat, which holds the FFT and the other
consumers. ``reo_in_ready`` depends only on the presented beat (its first bit
and tag kind) and on the bank states, never on ``reo_in_take``. Once the
first beat is taken the bank is WRITING, and every taken beat of the window
is written at address ``reo_in_bin`` one cycle later. The bank becomes FULL
in the cycle after its last write, and the write pointer moves on to the
next bank (0, 1, 2, 0, ...). The tag is stored per bank, sampled with the
first beat.

**Read side.** The read pointer follows the same rotation. The bank there
is read when it is FULL and its burst is released. A burst is released
once ``reo_go_valid`` has been seen for its context, that is, once the
channel estimator has finished the burst's channel pass. For an output bin
k = 0 to N-1 the bank address is

    (k + 4g) mod N

where N comes from the tag's FFT-size field and g is the last value received
on ``reo_g`` for the symbol's context. So output bin k carries FFT bin
k + 4g, the subcarrier that was transmitted at bin k. One read is issued per
cycle while the output FIFO (8 entries) has room for everything in flight,
and the bank is FREE again in the cycle after its last read is issued. The
beat reaches the FIFO three cycles after the read (two for the RAM wrapper,
one for the bank select), so with ``reo_out_ready`` high the output runs at
one bin per cycle within a symbol. Starting a symbol takes one cycle, in which
its size and g are latched, so there is one idle cycle between symbols.

Example: N = 256, g = -2. Output bin 0 reads bank address 248, bin 7 reads
255, bin 8 reads 0, and bin 255 reads 247.

While ``rst_n`` is low, ``reo_out_valid`` is low. ``reo_in_ready`` is not
gated by the reset, because the FFT in front shares the reset and presents
nothing while it is low. Reset empties the banks, the FIFO and the release
flags, and the stored g values are meaningless until each context receives a
new one.

**Release flags.** Each context has a release flag and a stored g. The flag
is set by ``reo_go_valid`` and cleared by ``reo_g_valid`` for the same
context (a new burst in that slot always receives its g before its go) and
when the burst's last symbol (tag last bit) has been read. A set and a
clear in the same cycle leave the flag set.

**Bad windows.** A data window whose tag has the bad bit is taken whole but
not written. It still occupies a bank entry, so that it keeps its place in
the order, and it does not wait for the release flag. At the read head it
produces exactly one beat: data zero, bin 0, ``reo_out_first`` and
``reo_out_last`` high, and its tag with the last-symbol bit set. This beat
carries the end of the burst to the output stage.

Budget
------

The reorder buffer decides whether the pause for the channel pass costs
FFT throughput. The numbers below use these figures from the architecture's
budget: the FFT delivers one beat per cycle, a data symbol's output pass takes
N + 8 cycles, and the channel pass P = N/2 + 256 cycles starts when g is
known, which is dg cycles after the full-band preamble's last beat. The
worked case is the burst of ten symbols (one preamble pair and eight data
symbols) at N = 4,096, CP = 64 and W = 2,048, with bursts separated by one
CP, so that each burst brings 10 x 4,160 + 64 = 41,664 samples.

With the data symbols held at the reorder input during the channel pass,
each burst costs 10 x (4,096 + 8) + 2,304 = 43,344 cycles, the backlog in
the burst buffer grows by 1,680 samples per burst, and continuous bursts
overflow it even though the sink is always ready.

We do not hold the FFT during the pass. The data symbols are written while
the pass runs, and only the reading waits for the release. With the full-band
preamble's last beat at time 0, data symbol j is written during
[jN, (j+1)N), and the read of symbol 0 starts at the later of N and
dg + P. Symbol j + B (B banks) needs the bank of symbol j, which becomes free
when that symbol's reads have been issued. Define the read lag L(j) as the
time from the end of symbol j's write to the start of its read. Then
L(0) = max(0, dg + P - N), and L(j) = L(0) + 8j while the output pass is the
bottleneck. The FFT is held before symbol j + B exactly when
L(j) + N + 8 > (B - 1) N, that is:

* with two banks, always: every data symbol from the third on waits 8
  cycles, and the third waits L(0) more;
* with three banks, only when L(j) > N - 8.

At N = 4,096, P = 2,304 is shorter than a symbol, so L(0) = 0. With two banks
the six data symbols from the third on wait 8 cycles each: 40,960 + 48 =
41,008 cycles per burst, and the backlog shrinks by 656 per burst. With three
banks L(7) = 56, well below N - 8, so the FFT is never held: 40,960 cycles per
burst, and the backlog shrinks by 704.

The pass matters at small sizes, where it is longer than a symbol. At
N = 256 and CP = 16 a ten-symbol burst brings 10 x 272 + 16 = 2,736 samples.
P = 384, so L(0) = 128 + dg. With two banks the burst costs
2,560 + (128 + dg + 8) + 5 x 8 = 2,736 + dg cycles, and the backlog grows by
dg per burst, so continuous bursts overflow eventually. With three
banks, L(7) = 184 + dg stays below N - 8 = 248 for dg up to 64, the burst
costs 2,560 cycles, and the backlog shrinks by 176 per burst. The lag left
at the end of a burst is recovered while the next burst's two preambles
leave the FFT (2N cycles with no output pass), so it does not carry over.

A third bank therefore takes the channel pass and the eight cycles per
symbol out of the FFT's cost for any burst whose lag stays below N - 8,
which covers every ten-symbol burst at every size for dg up to 64. A long
burst whose lag exceeds N - 8 settles at N + 8 cycles per data symbol, which
the CP of at least 16 samples pays for. The third bank costs
4 x 4,096 x 32 bits of RAM.

The reorder testbench's budget runs check this at N = 256, 512 and 4,096:
ten-symbol bursts back to back, g 32 cycles after the full-band preamble,
the release one channel pass later, and a sink that pauses 8 cycles after
every symbol. The input must never be held.

Latency
-------

A data symbol's first output beat appears at the earliest three cycles after
the bank becomes FULL and its burst is released. A bad window's beat appears
one cycle after it reaches the read head.

Verification
------------

The unit testbench (``dv/unit/reorder``) sends random bursts (preambles,
one to five data symbols, sometimes a bad terminator) with random sizes and
g from -9 to 9, in bit-reversed order, and keeps each data symbol in natural
order in its scoreboard. The bound checker
(``dv/checkers/mch_reorder_chk.sv``) watches the handshakes, bank ownership
(a bank is never written and read in one cycle), the FIFO bound and the
output order.

=====================  ========================================================
Test                   What it covers
=====================  ========================================================
``reo_small``          Many bursts at N = 256 and 512 with stalls
``reo_all_sizes``      Every size with gaps and stalls
``reo_late_go``        Late releases, so all three banks fill and the input
                       is held
``reo_heavy_stall``    50 to 70% gaps and stalls
``reo_fast``           Releases at once, always-ready sink, no gap inside a
                       symbol
``reo_macro``          Banks tiled from the PDK macro models
``reo_reset_mid``      Reset in mid-traffic, then new bursts from the first
                       cycle after release
``reo_budget_*``       The budget runs above
=====================  ========================================================

Not covered: tag sizes outside 8..12 (clamped).
