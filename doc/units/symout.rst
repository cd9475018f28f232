Sync-only formatter
===================

The sync-only formatter (``mch_symout``) is the last stage of the sync-only
build. It sends every data bin's corrected symbols and channel estimates for
all four chains to an external MIMO detector, and starts each burst with a
header beat that carries the chains' noise variances. It does no
arithmetic. Its framing rules (what starts and ends a burst, symbol_first,
tlast, the terminator beat and the done pulse) are exactly those of the
equalizer and demapper, with the additions below.

Ports
-----

==================  ===  =====  ==================================================
Port                Dir  Bits   Meaning
==================  ===  =====  ==================================================
``sym_in_*``        in          Bins from the channel estimator, as ``eq_in_*``
``sym_in_mask``     in   4      Chain mask of the beat's burst, from the channel
                                estimator as ``eq_in_mask``
``m_sym_tdata``     out  256    Chain c at [64c +: 64]
``m_sym_tvalid``    out  1      Beat valid
``m_sym_tready``    in   1      Beat ready
``m_sym_tlast``     out  1      Last beat of a burst
``m_sym_tuser``     out  8      Beat flags
``sym_done_*``      out         Burst finished at the output, as ``eq_done_*``
==================  ===  =====  ==================================================

Beats
-----

A data beat carries, for chain c, Y_c at bits [64c +: 32] and H_c at
[64c+32 +: 32], each {Q, I} of 16 bits as they arrive. Chains outside the
burst's chain mask (the descriptor's ``chains`` field) carry zero.

The header beat goes out just before the burst's first data beat. Its
tdata carries nv_c at bits [16c +: 16] for the chains in the mask (zero for
the others), taken from the burst's first data beat, and bits 64 to 255 are
zero. Its tuser has header and burst_first set. The first data beat then has
symbol_first but not burst_first. A burst that ends before its first data
beat sends neither a header nor a terminator.

=====================  ==============================================
tuser bit              Set on
=====================  ==============================================
burst_first (0)        The header beat
symbol_first (1)       First data beat of each symbol
terminator (2)         The terminator beat (tdata zero, tlast set)
header (3)             The header beat
=====================  ==============================================

Throughput
----------

One data beat per clock. The header costs one cycle at the start of each
burst, and a burst that ends at a data beat costs one more cycle, in which
``sym_in_ready`` is low. The beat reaches the head of the output queue three
cycles after it is taken (hold-back aside). The queue works as the
equalizer's does, with a credit count, so ``m_sym_tready`` reaches no input
ready combinationally. Because the formatter has no arithmetic pipeline, its
queue holds only 8 items, and a bin is taken only while fewer than 7 items
are in the queue. At 278 bits an item, the queue stays in flops below the
4,096-bit limit for register arrays. With the output ready the formatter
still moves one bin per clock, and a longer stall backs up into the burst
buffer as any other output stall does.
