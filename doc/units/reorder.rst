Reorder buffer
==============

The reorder buffer (``mch_reorder``) holds every data symbol from the moment
it leaves the FFT until tracking and the channel estimator are done with it.
It turns the symbol from the FFT's bit-reversed order into natural order and
applies the burst's integer carrier offset as a cyclic shift of the read
address. Each symbol is read twice: once at its pilot positions only, when
tracking walks the pilot lattice to estimate the symbol's phase, and once in
full for the output pass. The FFT never waits for either read, only for free
space, and the budget in the interface specification shows that with every
sink ready there is always space.

Preambles (tag kinds SHORT and FULL) do not enter the buffer. They are taken
by the integer offset search and the channel estimator, and
``reo_in_ready`` stays high for them.

Store
-----

The store is 48 blocks of 256 bins. Each block is one single-port RAM of
256 words of 128 bits (four chains of {Q, I}, chain c at [32c +: 32]), so
every block has its own port. A symbol of size N takes N/256 consecutive
blocks in ring order (block numbers modulo 48), so the store holds three
symbols of 4,096 bins or 48 symbols of 256 bins. Bin b of a symbol whose
first block is B sits in block (B + b div 256) mod 48 at word b mod 256.

Blocks are allocated at the allocation pointer and freed at the free
pointer, both in ring order. Because symbols are freed in the order they
were written, the free blocks are always one contiguous run, and one count
of free blocks is all the state the allocation needs.

Each symbol in the store has a record in a queue of 64 entries: its tag,
its first block and whether it is bad. Three heads move along the queue in
order:

====================  =========================================================
Head                  Record it points to
====================  =========================================================
write                 The symbol being written from the FFT
walk                  The oldest symbol whose pilot walk is not finished
output                The oldest symbol whose output pass has not started
====================  =========================================================

The three engines below serve different symbols, and different symbols never
share a block, so the engines never meet on a RAM port. The bound checker
asserts this.

Write
-----

The first beat of a data window needs a free record and N/256 free blocks.
If either is missing, ``reo_in_ready`` is low for that beat and the FFT
waits. ``reo_in_ready`` depends only on the presented beat (its first bit
and tag kind and size) and on internal state. The beat comes from this
unit's own skid stage at the FFT output, so the ready goes no further than
that stage. Once the first beat is taken, the blocks
are allocated, and every beat of the window is written at its natural bin
``reo_in_bin`` one cycle later. The record is complete in the cycle after
the last write. The tag is sampled with the first beat. A data window whose
tag has the bad bit is taken whole, takes a record and no block, and is
complete at its last beat.

Pilot walk
----------

The record at the walk head is offered to tracking on ``reo_head_valid``
and ``reo_head_tag`` once it is complete. Tracking then reads the symbol at
the bins it chooses through the walk port:

* ``reo_walk_valid`` with ``reo_walk_bin`` = n (a natural subcarrier
  index, 0 to N-1) reads the symbol at bank address (n + 4g) mod N, that is
  the FFT bin where subcarrier n landed.
* The four chains' words leave on ``reo_walk_data`` exactly
  ``MCH_REO_WALK_LAT`` = 4 cycles after the request, one for one, whatever
  else the unit does. The walk port has no ready and never waits.
* ``reo_walk_pop`` ends the walk. ``reo_head_valid`` is low in the next
  cycle, and the next complete record is offered one cycle later.

For a bad record tracking pops the head without reading. The walk head never
passes the write head, and a record is offered only once it is complete.

Output pass
-----------

The output engine starts the record at the output head when its walk has
ended and, for a good record, tracking has signalled that the symbol's phase
estimate is ready. Each pulse of ``reo_credit`` adds one estimate
credit, and each good symbol that starts its output pass uses one. Credits
never exceed the number of walked good records, because tracking sends the
pulse for a symbol only after popping it.

For output bin k = 0 to N-1 the engine reads address (k + 4g) mod N of the
symbol, where g is the last value received on ``reo_g`` for the symbol's
context. So output bin k carries FFT bin k + 4g, the subcarrier that was
transmitted at bin k. One read is issued per cycle while the output queue
(8 entries) has room for everything in flight. The beat reaches the queue
four cycles after the read is issued (one address register, two cycles of
RAM wrapper and one cycle of block select). The size, g and first block of
the next record are prepared during the current pass, so the next symbol's
first read follows the current symbol's last read in the next cycle. With
``reo_out_ready`` high and the credit present, consecutive symbols leave
with no idle cycle.

The symbol's blocks are freed in the cycle after its last read is issued.

Example: N = 256, g = -2. Output bin 0 reads bank address 248, bin 7 reads
255, bin 8 reads 0, and bin 255 reads 247. A walk request for n = 3 reads
address 251.

**Bad windows.** At the output head a bad record produces exactly one beat:
data zero, bin 0, ``reo_out_first`` and ``reo_out_last`` high, and its tag
with the last-symbol bit set. It needs no credit. This beat carries the end
of the burst to tracking and the channel estimator.

**g values.** Each context keeps the last g received on ``reo_g``. A burst's
g always arrives before its first data symbol can reach the walk head,
because tracking starts a burst's first walk only after the channel
estimator's first snapshot-done pulse for the burst, which follows g.

Reset
-----

While ``rst_n`` is low, ``reo_in_ready``, ``reo_out_valid`` and
``reo_head_valid`` are low. Reset empties the store, the record queue,
the output queue and the credits, and the stored g values are meaningless
until each context receives a new one. The RAM contents are kept but never
read before they are written again. The first cycle after release takes
beats.

Ports
-----

=========================  ======  ===========================================
Port                       Dir     Meaning
=========================  ======  ===========================================
``reo_in_take``            in      The beat is taken from this unit's skid stage
``reo_in_ready``           out     This unit takes the beat
``reo_in_data``            in      Four chains of {Q, I}, 16-bit
``reo_in_bin``             in      Natural bin index of the beat
``reo_in_first/last``      in      First and last beat of a window
``reo_in_tag``             in      Window tag
``reo_g_valid/ctx/g``      in      Integer offset g of a context, 5-bit signed
``reo_head_valid``         out     A complete record is at the walk head
``reo_head_tag``           out     Its tag (kind DATA, good or bad)
``reo_walk_valid``         in      Walk read request
``reo_walk_bin``           in      Natural subcarrier n to read
``reo_walk_pop``           in      End of the walk of the head record
``reo_walk_data``          out     Four chains, ``MCH_REO_WALK_LAT`` cycles later
``reo_credit``             in      Pulse: one more phase estimate is ready
``reo_out_valid/ready``    out/in  Output beat handshake
``reo_out_data``           out     Four chains of {Q, I}, 16-bit
``reo_out_bin``            out     Output bin k, natural order 0 to N-1
``reo_out_first/last``     out     k = 0 and k = N-1
``reo_out_tag``            out     The symbol's window tag
=========================  ======  ===========================================

``reo_out_valid``, ``reo_head_valid`` and ``reo_walk_data`` come from
registers.

Capacity and waits
------------------

The FFT waits at this unit only when the store is full, which the budget
rules out with every sink ready. The output work queued behind the FFT is
at most 7,352 cycles, so the store never holds more than 11,448 of its
12,288 bins (see the budget in the interface specification). The bound checker counts the cycles in which a data
window's first beat waits at this unit while every sink of the block has
been ready since reset, and the core checker asserts that there are none.

Verification
------------

The unit testbench (``dv/unit/reorder``) sends random bursts (preambles,
one to five data symbols, sometimes a bad terminator) with random sizes and
g from -9 to 9, in bit-reversed order, and plays tracking's part: it walks
random pilot lattices of each symbol, checks every walk word against its
scoreboard, and sends the estimate pulse after a random delay. Output
symbols are checked in natural order. The bound checker
(``dv/checkers/mch_reorder_chk.sv``) watches the handshakes, block
ownership (no block is accessed by two engines in one cycle, and no block
is written while it belongs to a symbol that has not been freed), the
record order of the three heads, the credits and the queue bound.

=====================  ========================================================
Test                   What it covers
=====================  ========================================================
``reo_small``          Many bursts at N = 256 and 512 with stalls
``reo_all_sizes``      Every size with gaps and stalls, sizes mixed in the ring
``reo_late_go``        Late estimates, so the store fills and the input waits
``reo_heavy_stall``    50 to 70% gaps and stalls
``reo_fast``           Prompt estimates, always-ready sink, no gap inside a
                       symbol
``reo_macro``          Blocks tiled from the PDK macro models
``reo_reset_mid``      Reset in mid-traffic, then new bursts from the first
                       cycle after release
``reo_budget_*``       Ten-symbol bursts back to back at N = 256, 512 and
                       4,096 with the walk and estimate timing of the budget
                       (P = N + 160 + N/8, a read every other cycle, the
                       credit 50 cycles after the walk, a sink that idles
                       two cycles per symbol); the input must never wait
=====================  ========================================================

Not covered: tag sizes outside 8..12 (clamped).
