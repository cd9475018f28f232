Registers and table sets
========================

Software sees the block through one AXI4-Lite slave with a 16-bit byte
address and 32-bit data. Every register is one aligned 32-bit word, and the
two low address bits are ignored. ``wstrb`` is ignored: every accepted write
writes the whole word. An access to an address that is not listed below
returns SLVERR, reads return zero, and nothing is written. The C header
``sw/include/mch_ofdm_regs.h`` carries the same map.

Registers are immediate or shadowed. An immediate register acts as soon as it
is written. A shadowed register is copied into a context slot when the slot
takes its descriptor from the queue (see the burst controller document), and
every unit reads the slot's copy, so a write applies from the next window
onwards and never to a burst in flight.

Address map
-----------

================  ===============  =========================================
Offset            Block            Access
================  ===============  =========================================
0x0000 - 0x0027   Global           Immediate, see below
0x0100 - 0x01FF   Conditioner      Immediate, 0x40 per chain
0x0200 - 0x023F   Shadow block     Shadowed, 16 words
0x4000 - 0x7FFF   Table set 0      Read-write while the set is free
0x8000 - 0xBFFF   Table set 1      Read-write while the set is free
================  ===============  =========================================

Every other address is unmapped.

Global registers
----------------

=======  ============  ======  ============  ==========================================
Offset   Name          Access  Reset         Fields
=======  ============  ======  ============  ==========================================
0x000    ID            RO      0x4D43_4801   Block identifier
0x004    BUILD         RO      see fields    [0] sync-only build, [15:8] context slots
                                             (``MCH_CTX_NUM``), [23:16] descriptor queue
                                             depth (8), [31:24] chains (4)
0x008    CTRL          RW      0x0000_00F1   [0] ENABLE: arming allowed.
                                             [7:4] CHAIN_EN: chain c enabled
0x00C    STATUS        RO      0             [3:0] descriptors queued (0 to 8),
                                             [8] window open or abort guard running,
                                             [9] a burst is being read,
                                             [22:16] slots in use
0x010    IRQ_STATUS    W1C     0             Sticky bits, see below
0x014    IRQ_ENABLE    RW      0             One enable per ``IRQ_STATUS`` bit
0x018    CHAIN_ERR     W1C     0             [3:0] enabled chains disagreed on valid,
                                             per chain. [8] sample-time jump
0x01C    TABLE_BUSY    RO      0             [0] set 0 in use, [1] set 1 in use
0x020    ABORT         WO      0             [0] WINDOW: close the open window.
                                             [1] BURST: end the burst being read
0x024    BUF_PEAK      RO/WC   0             [14:0] largest burst-buffer backlog in
                                             samples, [22:16] most context slots in
                                             use, both since reset or the last clear
=======  ============  ======  ============  ==========================================

Bits not listed read as zero and ignore writes. A write to a read-only
register is ignored and returns OKAY. ``ABORT`` reads as zero. A W1C register
clears each bit written with one, and a bit set by hardware in the same cycle
stays set.

``BUF_PEAK`` keeps two high-water marks for tests and for software that
sizes its stalls. The backlog is the burst buffer's own figure (the write
index minus the reader's next position, as its overflow check computes it,
and zero while no burst is being read), and the slot count is the one in
``STATUS``. A write of any value clears both marks and is answered OKAY.
A read accepted in cycle t returns the largest backlog of cycles up to t - 1
and the largest slot count of cycles up to t - 2, because the slot count is
registered once more on its way. A clear accepted in cycle t drops the
backlog of cycle t and keeps the slot count of cycle t, so for example a
backlog of 800 in the clear's own cycle reads back as zero afterwards.

``IRQ_STATUS`` bits:

===  ==========  ====================================================
Bit  Name        Set when
===  ==========  ====================================================
0    REPORT      A report was accepted on the report stream
1    TIMEOUT     A TIMEOUT report was accepted
2    INVALID     An INVALID report was accepted
3    LATE        A LATE report was accepted
4    ABORT       An ABORT report was accepted
5    OVERFLOW    An OVERFLOW report was accepted
6    TVALID_ERR  Enabled chains disagreed on valid
7    TIME_ERR    The sample-time input jumped
===  ==========  ====================================================

``irq`` is high in the cycle after ``IRQ_STATUS & IRQ_ENABLE`` becomes
non-zero, and low in the cycle after it becomes zero.

A table set is in use while any context slot that is not free holds a
descriptor naming it, from the cycle the descriptor leaves the queue to the
cycle its report is accepted, both included. A read of ``TABLE_BUSY``
accepted in cycle t shows the sets in use in cycle t, by the same rule as a
table access in that cycle.

Conditioner block
-----------------

Chain c has 16 words at 0x100 + 0x40 c. Words 0 to 7 are read-write and are
passed to the conditioner as they are. Words 8 to 12 are read-only and come
from the conditioner. Words 13 to 15 are unmapped. The fields of each word
are defined in the conditioner document.

====  ======  ===========  ======  =============
Word  Offset  Name         Access  Reset
====  ======  ===========  ======  =============
0     0x00    COND_CTRL    RW      0x0000_4009
1     0x04    DC           RW      0x0000_000A
2     0x08    IQ_A         RW      0x0000_4000
3     0x0C    IQ_B         RW      0x4000_0000
4     0x10    AGC_TARGET   RW      0x0410_1200
5     0x14    AGC_TIMING   RW      0x0040_0400
6     0x18    AGC_SETTLE   RW      0x0000_0040
7     0x1C    METER        RW      0x0000_0010
8     0x20    GAIN         RO      from the conditioner
9     0x24    PWR          RO      from the conditioner
10    0x28    I2           RO      from the conditioner
11    0x2C    Q2           RO      from the conditioner
12    0x30    IQ           RO      from the conditioner
====  ======  ===========  ======  =============

Shadow block
------------

The 16 words at 0x200 are read-write and shadowed. The controller uses one
field itself: ``SPAN[11:0]``, the edge-search span, where zero and any value
above N/2 + CP select N/2 + CP. Every other field is defined in the document
of the unit that reads it. ``DET_FLOOR[15:0]`` is the coarse detector's
energy floor in LSB² per chain and sample, below which no beat carries a
metric (coarse detector document, Energy floor). No unit reads
``DET_SCALE``, which is kept as a read-write word.

====  ======  ============  =============
Word  Offset  Name          Reset
====  ======  ============  =============
0     0x200   EDGE_X        0x0000_D000
1     0x204   EDGE_Y        0x0000_F333
2     0x208   BACKOFF       0x18A0_FB80
3     0x20C   SPAN          0x0000_0000
4     0x210   THRESH        0x0000_2000
5     0x214   FRAC_WEIGHTS  0x0040_4080
6     0x218   FINE_THRESH   0x0000_0001
7     0x21C   CE_FIR0       0x0092_0092
8     0x220   CE_FIR1       0x0000_0092
9     0x224   CE_UPDATE     0x0000_0002
10    0x228   PILOT_BOOST   0x0000_5A82
11    0x22C   TRK_LOOP      0x0000_5304
12    0x230   TRK_HYST      0x0000_0020
13    0x234   LLR_SCALE     0x0000_0100
14    0x238   DET_SCALE     0x0000_0000
15    0x23C   DET_FLOOR     0x0000_0400
====  ======  ============  =============

In the context record, shadow word w sits at record bits
``MCH_CTX_SHD_LSB + 32 w``.

Table sets
----------

Set s occupies 0x4000 + 0x4000 s to 0x7FFF + 0x4000 s. Software loads a set
while it is free and can read every word back. An access to a set in use is
refused with SLVERR: a write writes nothing and a read returns zero. Each
table of each set is its own array, so an access to a free set never
disturbs a read of the set in use.

=======  ============  =====  ===============================================
Table    Offset        Words  Word layout
=======  ============  =====  ===============================================
X1       0x0000        64     Short-preamble QPSK per grid index. Word i holds
                              grid indices 16 i to 16 i + 15, index 16 i + j
                              at bits [2j+1:2j]
X2       0x0400        256    Full-band QPSK per bin. Word i holds bins 16 i to
                              16 i + 15, bin 16 i + j at bits [2j+1:2j]
PN       0x0800        128    Pilot PN per bin. Word i holds bins 32 i to
                              32 i + 31, bin 32 i + j at bit j
PATTERN  0x0A00        16     Pilot pattern entry i in bits [4:0] of word i
V        0x2000        2,048  v word of grid index e (38 bits) in two words:
                              word 2e holds v[31:0], word 2e + 1 holds
                              v[37:32] in bits [5:0]
=======  ============  =====  ===============================================

The addresses between the tables of a set (0x0100 to 0x03FF and 0x0A40 to
0x1FFF of the set) are gaps. An access to a gap returns SLVERR whether the
set is in use or not, a write writes nothing and a read returns zero.

A read of a table word returns the word as the array holds it. Bits that the
array does not hold read as zero: bits [31:5] of a PATTERN word and bits
[31:6] of an odd V word. The even V word of an entry returns bits [31:0] of
the stored entry, not the staging register, so a low half written without
its high half does not show until the pair is complete.

Within the v word of a grid index, the 2-bit product for step g
(g = -9 to 9) sits at bits [2(g+9)+1 : 2(g+9)], so g = -9 is at [1:0] and
g = 9 at [37:36]. The meaning of a 2-bit QPSK code, the grid and bin
numbering, and the pilot pattern's use are defined in the documents of the
integer offset, channel estimator and tracking units.

A v entry is written as a pair. A write to an even V word (the low half) is
kept in a staging register shared by both sets, and a write to the odd word
of the same entry writes the entry from the staging register and the new
high half. Software writes the low word first. Each write of the pair is
checked on its own, so a refused low word leaves the staging register
unchanged.

The read ports of the tables (``ctrl_x1``, ``ctrl_x2``, ``ctrl_pn0``,
``ctrl_pn1``, ``ctrl_pat``, ``ctrl_pat1``, ``ctrl_v``) take a set bit and an address and
return data ``MCH_RAM_LAT`` = 2 cycles later:

=========  ===============  ==============================================
Port       Address          Data
=========  ===============  ==============================================
ctrl_x1    grid index       2-bit code
ctrl_x2    X2 word index    32-bit X2 word
ctrl_pn0   PN word index    32-bit PN word
ctrl_pn1   PN word index    32-bit PN word
ctrl_pat   pattern entry    5-bit entry
ctrl_pat1  pattern entry    5-bit entry
ctrl_v     grid index       38-bit v word
=========  ===============  ==============================================

An accepted table write reaches its array one cycle after the write's
acceptance. The write takes the array's port in that cycle, so a read port
aimed at the same set returns undefined data for that one read. This never
disturbs the datapath, which reads only sets in use.

Meeting requests
----------------

================================================  =================================================
Requests in one cycle                             Outcome
================================================  =================================================
AXI4-Lite write and read of one register          The read returns the value before the write
AXI4-Lite write, and read of a table-set address  The write is accepted, the read waits, and it
                                                  returns the word after the write
Shadow write and capture of a descriptor          The new slot gets the old value
Table write and capture of a descriptor naming    SLVERR, nothing written
the set
Table read and capture of a descriptor naming     SLVERR, zero returned
the set
Hardware sets and software clears a W1C bit       The bit stays set
================================================  =================================================

The controller accepts one write and one read at a time. A write is accepted
when ``awvalid`` and ``wvalid`` are both high and no write response is
waiting, and its response appears in the next cycle. A read is accepted when
no read response is waiting and no table read is under way. A read of an
address inside either table set's range (0x4000 to 0xBFFF) is also not
accepted in a cycle in which a write is accepted. The response to a
register read, and to a refused table read, appears in the next cycle. The
response to a table read of a free set appears ``MCH_RAM_LAT`` + 2 = 4
cycles after its acceptance, because the word is read from the table's RAM
in the cycle after the acceptance.

A table read therefore sees every write accepted before it, and none
accepted after it. Whether a set is in use is decided in the cycle of the
acceptance, as for a write.
