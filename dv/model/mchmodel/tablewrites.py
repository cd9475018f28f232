"""AXI4-Lite writes that load a table set, in the layout of the register document."""
from . import defs


def _packed(codes, per_word, bits):
    words = []
    for first in range(0, len(codes), per_word):
        word = 0
        for index, code in enumerate(codes[first:first + per_word]):
            word |= (int(code) & ((1 << bits) - 1)) << (bits * index)
        words.append(word)
    return words


def table_writes(tables, tset, nlog2):
    """(address, data) pairs for X1, X2, PN, PATTERN and V of one set, V low word first.

    The V words are written for one FFT size, because their wrap is modulo N/4.
    """
    base = defs.MCH_REG_TSET_BASE + defs.MCH_REG_TSET_STRIDE * tset
    writes = []
    for offset, words in ((defs.MCH_TBL_X1_OFS, _packed(tables.x1, 16, 2)),
                          (defs.MCH_TBL_X2_OFS, _packed(tables.x2, 16, 2)),
                          (defs.MCH_TBL_PN_OFS, _packed(tables.pilot_pn, 32, 1)),
                          (defs.MCH_TBL_PAT_OFS, [int(entry) & 0x1F for entry in tables.pattern])):
        writes.extend((base + offset + 4 * index, word) for index, word in enumerate(words))
    for grid_index in range((1 << nlog2) // 4):
        word = tables.v_word(grid_index, nlog2)
        address = base + defs.MCH_TBL_V_OFS + 8 * grid_index
        writes.append((address, word & 0xFFFFFFFF))
        writes.append((address + 4, word >> 32))
    return writes
