Burst buffer and window sequencer
=================================

The burst buffer (``mch_bbuf``) keeps the last 16,384 conditioned samples of
every chain and reads bursts back out of them as FFT windows. Each chain has
a circular buffer written at the sample time modulo 16,384. One window
sequencer, shared by the four chains, reads all of them at the same address,
so a beat at the read port carries the same sample index for every chain.
Bursts are read one at a time, in the order their jobs arrive.

Sample indexes inside the unit are the low 32 bits of the 64-bit sample
time, and every distance between two indexes is taken modulo 2^32 as a
signed number. A window is read at most 16,384 samples behind the writer, so
this never aliases.

Ports
-----

==================  ======  =========  =====================================================
Port                Dir     Width      Description
==================  ======  =========  =====================================================
bbuf_wr_valid       in      1          Conditioned slot (``cond_out_valid``)
bbuf_wr_time        in      64         Its sample time
bbuf_wr_data        in      4 x 24     Samples {Q, I}
bbuf_wr_blank       in      4          Blank flags
bbuf_job_*          in      valid/rdy  Read job: ``ctx``, ``start`` (64-bit absolute index) and
                                       the record fields ``nlog2``, ``cp``, ``ndata``,
                                       ``chains``, ``wstart``
bbuf_fine_*         in      pulse      Record of the FULL window: ``ctx``, ``delta`` (12-bit signed)
bbuf_cor_*          in      pulse      Record of a DATA window: ``ctx``, ``sym``, ``freq``, ``slip``
bbuf_abort_*        in      pulse      Abort: ``ctx``
bbuf_rd_*           out     valid/rdy  Samples, ``rel``, ``first``, ``last``, ``tag``, ``freq``
bbuf_done_*         out     pulse      Burst end: ``ctx``, ``nsym``, ``status``, ``flags``
bbuf_backlog        out     15         Samples between the writer and the reader (registered)
==================  ======  =========  =====================================================

Memory and write side
---------------------

Each chain's buffer is one ``mch_ram_sp`` of 8,192 words of 48 bits. Word
``a`` holds entries 2a (bits [23:0]) and 2a+1 (bits [47:24]). Because the RAM
is single-port, cycles alternate between a write slot and a read slot.

A sample with an even time is held in a register. A sample with an odd time
completes the pair and the word ``{odd, even}`` is written at address
``time[13:1]`` in the next write slot (within two cycles). The writer then
knows that every index below ``W_ram = (time | 1) + 1`` is readable. After a
break in the sample times the even half of a word can hold an older sample,
which only matters for a burst that spans the break.

The write index ``W = time + 1`` of the newest sample at the write port is
kept for the overflow check.

Windows
-------

A job gives the context ``ctx`` and ``start``, the absolute index of the
first sample of the last pair's short-preamble window, and the fields of the
burst's record that the sequencer uses (N = 2^nlog2, CP, data symbol count
D, chain mask and the descriptor's window start ``ws``, as ``wstart``). The
sequencer registers them at the job handshake and reads 2 + D windows of N
samples. D is
the 12-bit ``ndata`` field, and the reserved bits above it are ignored.

====  ======  ===============  ===================================================
k     kind    symbol index     first sample
====  ======  ===============  ===================================================
0     SHORT   0                ``s_0 = start + shift_0``
1     FULL    0                ``s_1 = s_0 + N + CP + shift_1``
2+j   DATA    j                ``s_k = s_(k-1) + N + CP + shift_k``
====  ======  ===============  ===================================================

``shift_k`` is the shift of window k's correction record (see Corrections),
clamped below at -CP, so a window never overlaps the one before it. The
excess of a clamped shift is dropped. Windows without a record have
``shift_k = 0``.

Each beat of the read port carries one sample index r of the window (r from
s_k to s_k + N - 1 in order), the four chains' samples at r,
``rel = r - ws`` (32 bits, the derotator's phase reference) and ``freq``,
the frequency step of the window's correction record (32 bits, zero when
the window has no record or the record has no step). ``first`` marks
r = s_k and ``last`` marks r = s_k + N - 1.

The tag fields of every beat of window k:

==========  =================================================================
Field       Value
==========  =================================================================
ctx         The job's context
kind        SHORT, FULL or DATA as above
sym         Data symbol index j (0 for the preambles)
last        Window ends the burst (k = D + 1, or terminating window)
bad         The window lost a sample, or it terminates an aborted burst
agc         A gain step lies inside the window
shift       Sum of shift_0 .. shift_k, 12 bits, wrapping
epoch       0 (filled in by the derotator)
nlog2       log2 N
==========  =================================================================

Every field is known at the window's first beat and is constant over the
window, with one exception: an overflow found while the window is being read
sets ``bad`` and ``last`` from that beat on (see Overflow). A consumer that
takes the tag at the first beat must therefore OR in ``bad`` and ``last``
from the window's last beat (the one with ``bbuf_rd_last``).

Reading
-------

A read slot reads one word for all four chains. It covers the sample at the
current position r and, when r is even and r+1 belongs to the same window,
r+1 as well. A window starting at an odd index therefore needs one read more
than N/2. A new window takes one read slot of setup and one more read slot
for the availability check, so when nothing waits a window takes N + 4
cycles (N + 6 from an odd index), against N + CP samples of input.

A read of position r is issued only when:

* for the window's first read, the whole window is written:
  ``W_ram - ((s_k + N - 1) | 1) > 0``, evaluated at least three cycles after
  the window's start was fixed, so that every gain step inside the window is
  already in the step record,
* for later reads, the sample is written, ``W_ram - (r | 1) > 0``, evaluated
  one cycle before the read slot,
* the output queue has room: its 8 entries, less those already in it or in
  flight from the RAM, must leave room for two more.

A window marked bad (lost or terminating) does not wait for samples. Waiting
for the whole window adds up to N cycles of latency when the reader has
caught up with the writer, and costs no throughput.

The read port is a queue of 8 samples, so ``bbuf_rd_valid`` never depends on
``bbuf_rd_ready``.

Corrections
-----------

A correction derived from window k of a burst (the fine-timing shift from
the FULL window, a frequency step, a slip or a stuff from a DATA window)
acts on window k + D of the same burst and on no other window. D depends on
the FFT size only:

=======  ======
N        D
=======  ======
256      20
512      11
1,024    7
2,048    5
4,096    4
=======  ======

that is ``D = 2 + ceil(4,424 / N)``. The CP does not enter, because
the reader skips it. The figure covers the reader's largest lead over the
record of window k, counted in samples read after window k's last sample:
at most 4,144 in the FFT, 16 in the derotator, 8 in the read queue, and
what the reader can add while the record is formed. For a DATA window that
is the 48 cycles of tracking's estimate, loop and record path. For the FULL
window it is the integer offset search and the channel estimator's two
sweeps with the fine-timing angle, which together take at most N + 256
cycles. The reader issues (D - 1) N samples between window k and window
k + D, and with these values that is at least 4,424 + N, so with every sink
ready the record is there before its window is due.

Every window k >= 1 of a burst that is not lost or terminating produces
exactly one record:

* the FULL window's record comes from the channel estimator at the end of
  every channel pass, on ``bbuf_fine_*``, with the fine-timing shift in
  ``delta`` (positive: later), or zero when the windows do not shift. The
  channel estimator's result pulse (``chest_res_valid``, once per pass)
  gives the record's valid and context, and its fine-timing pulse
  (``chest_fine_*``, only when the windows shift, in the same cycle) gives
  a nonzero ``delta``. The core joins the two, so a burst whose fine timing
  stays within the threshold still releases window D + 1,
* each DATA window j's record comes from tracking on ``bbuf_cor_*`` after
  its loop update, in symbol order, with ``sym`` = j, the frequency step in
  ``freq`` (2^-32 cycles per sample, signed, zero for none) and the slip in
  ``slip`` (+1 slip, -1 stuff, 0 none).

Window m therefore takes its record as follows:

===============  ===========================================  ===================
m                record                                       effect
===============  ===========================================  ===================
0 .. D           none                                         shift 0, freq 0
D + 1            FULL record                                  shift = ``delta``
D + 2 + j        DATA record of symbol j                      shift = ``slip``,
                                                              freq = ``freq``
===============  ===========================================  ===================

Records are registered on arrival and kept in arrival order, the FULL
record in a register and the DATA records in a queue of 32 entries. A
record is kept only while its ``ctx`` equals the context of the burst being
read. A record for any other context, or one that arrives while no burst is
being read, is dropped. At most D records of a burst are held at once
(windows m - D to m - 1 while window m is due), so the queue never fills.

**Wait rule.** Window m is fixed in the read slot after window m - 1's last
read, as before, but for m >= D + 1 only once its record is held. A record
that arrives in cycle t can fix a window in a read slot from t + 2 on. Until
then the sequencer waits between the two windows, so no window is open at
the FFT input and the pipeline behind it drains. A window that is about to
be lost or to terminate the burst does not wait (see Overflow and Abort).
The record is consumed when its window is fixed.

**Drop rules.** Records of the burst being read whose window would lie past
the burst's last window are never consumed. When the burst ends, normally,
by abort or by overflow, every record it still holds is discarded, and
records for it that arrive later are dropped by the context rule. A new job
starts with an empty queue.

Example: N = 1,024, CP = 128, ten data symbols (windows 0 to 11). Window 8
(DATA 6) takes the FULL record, so a fine-timing shift of -3 moves DATA 6
and every later window three samples earlier. Windows 9, 10 and 11 take the
records of DATA 0, 1 and 2. The records of DATA 3 to 9 are discarded at the
burst's end.

Overflow
--------

Every cycle the unit checks the next position to be read, r, against the
write index: the sample counts as lost when ``W - r > 16,376``, that is,
16,384 less a margin of 8 samples for the two-entry words, the pending
write and the two cycles of check latency. The check runs while a window is
being read and while the sequencer waits to start one. When it fires, the
current window is marked ``bad`` and ``last``, it is still read to its end
(so every window has N beats), and the burst ends with status OVERFLOW. A
window whose first sample is already lost is read the same way.

While the sequencer waits for a record, r is the first index after the
previous window. When the check fires there, the waiting window is fixed at
once without its record (shift 0, freq 0), marked ``bad`` and ``last`` from
its first beat, and read without waiting for samples. The burst ends with
status OVERFLOW. Because r lies before the window's start, this can end a
burst up to CP samples earlier than the check at the window's own first
sample would.

The backlog that the check uses, ``W - r``, leaves on ``bbuf_backlog`` two
cycles after the positions it was formed from. It is counted while a
window is read and while the sequencer waits to place any window but a
burst's first, from the third cycle after a placement, because before that
the read position still belongs to the previous window or burst. It is zero
otherwise and saturates at 32,767. The controller keeps its peak for
software.

Abort
-----

An abort whose ``ctx`` is the burst being read ends the burst at the next
window boundary. The window being read, if its first read has been issued,
completes normally. The next window whose first read has not yet been issued
becomes the terminating window: it carries ``bad`` and ``last`` from its
first beat, is read without waiting for samples or for its record, and the
burst ends with status ABORT. A sequencer that is waiting for a record
fixes the terminating window at once. If the window being read is the burst's final window, the
burst ends normally and the abort has no effect. An abort for any other
context is ignored.

AGC steps
---------

A gain step is a sample at the write port whose blank flag is set while the
previous sample of that chain had it clear. Its index is kept in a record of
the 8 most recent steps of each chain. Entries older than 2^20 samples are
dropped by a sweep that visits one entry per cycle. A window's ``agc`` bit is
set when a step of a chain in the burst's chain mask has
``0 <= t - s_k < N``. Because the window's first read waits until the whole
window is written, the bit is final at the first beat. A step is missed only
when 8 newer steps of the same chain arrived before the window was read.

Burst end
---------

One cycle after the last read of a burst is issued, ``bbuf_done_valid``
pulses with the context, ``nsym`` (the number of DATA windows that were not
bad), the status and the flags below. The status is ABORT when the burst
ended with a terminating window, OVERFLOW when it ended with a lost window,
and OK otherwise. The next job is accepted in the same cycle.

================  ==========================================================
Flag              Set when
================  ==========================================================
agc_step          A window of the burst has its ``agc`` bit
agc_short_drop    The SHORT window has its ``agc`` bit
agc_full_invalid  The FULL window has its ``agc`` bit
================  ==========================================================

Verification
------------

The unit testbench (``dv/unit/bbuf``) writes samples that are a known
function of their time, starting just below a 2^32 boundary so that the
modulo arithmetic wraps, and checks every beat: data, rel, freq, markers and
every tag field, against the window rules above computed in the testbench.
It plays tracking and the channel estimator: each sends the record of a
window a random delay after that window's last beat, so that the sequencer
sometimes waits. Its cases cover N = 256 and 4,096, input gaps, records
with shifts, slips and steps (own burst, other contexts, a finished burst,
a clamped shift, records past the burst's end), back-to-back short bursts,
overflow under a long read stall and while waiting for a record, abort
while waiting, gain steps (also with the reader right behind the writer),
the ageing of step records (two sample-time jumps bring a window 2^32
samples after a recorded step) and a reset in mid-burst. The bound checker (``dv/checkers/mch_bbuf_chk.sv``) asserts the
handshakes, the queue bound, window length, consecutive samples, no overlap,
the N + CP spacing plus the tag's shift, DATA records in symbol order, one
FULL record per burst, the record queue bound, and that no window m >= D + 1
is fixed without its record unless it is bad.

Reset
-----

While ``rst_n`` is low, ``bbuf_rd_valid`` and ``bbuf_done_valid`` are low.
``bbuf_job_ready`` can be high, which is safe because the controller, reset
with it, offers no job. The first cycle after reset accepts a job.
Reset drops the burst being read without a ``done`` pulse, clears the output
queue, the correction records and the step record, and restarts both write indexes at zero. The RAM
keeps its contents, and the indexes are correct again after the first
written pair, so a job that starts right after reset reads samples written
before it.
