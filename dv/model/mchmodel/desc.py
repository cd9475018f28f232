"""Job descriptors and burst reports as 256-bit beats."""
from dataclasses import dataclass, field, fields

from . import defs

# name: (lsb, width, signed)
DESC_FIELDS = {
    "tag": (defs.MCH_DESC_TAG_LSB, defs.MCH_DESC_TAG_W, False),
    "nlog2": (defs.MCH_DESC_NLOG2_LSB, defs.MCH_NLOG2_W, False),
    "chains": (defs.MCH_DESC_CHAINS_LSB, defs.MCH_CHAINS, False),
    "mod": (defs.MCH_DESC_MOD_LSB, 2, False),
    "tset": (defs.MCH_DESC_TSET_BIT, 1, False),
    "preset": (defs.MCH_DESC_PRESET_EN_BIT, 1, False),
    "pairs": (defs.MCH_DESC_PAIRS_LSB, defs.MCH_PAIRS_W, False),
    "cp": (defs.MCH_DESC_CP_LSB, defs.MCH_CP_W, False),
    "win": (defs.MCH_DESC_WIN_LSB, defs.MCH_WIN_W, False),
    "space": (defs.MCH_DESC_SPACING_LSB, defs.MCH_SPACING_W, False),
    "start": (defs.MCH_DESC_START_LSB, defs.MCH_TIME_W, False),
    "ndata": (defs.MCH_DESC_NDATA_LSB, defs.MCH_SYM_W, False),
    "used": (defs.MCH_DESC_USED_LSB, defs.MCH_USED_W, False),
    "pspace": (defs.MCH_DESC_PSPACE_LSB, defs.MCH_DESC_PSPACE_W, False),
    "pper": (defs.MCH_DESC_PPERIOD_LSB, defs.MCH_DESC_PPERIOD_W, False),
    "gain": (defs.MCH_DESC_PRESET_LSB, defs.MCH_GAIN_W, False),
    "dopp": (defs.MCH_DESC_DOPPLER_LSB, defs.MCH_PHASE_W, True),
    "ramp": (defs.MCH_DESC_RAMP_LSB, defs.MCH_RAMP_W, True),
}

RPT_FIELDS = {
    "tag": (defs.MCH_RPT_TAG_LSB, 16, False),
    "status": (defs.MCH_RPT_STATUS_LSB, defs.MCH_STATUS_W, False),
    "g": (defs.MCH_RPT_G_LSB, defs.MCH_G_W, True),
    "ctx": (defs.MCH_RPT_CTX_LSB, defs.MCH_RPT_FLAGS_LSB - 1 - defs.MCH_RPT_CTX_LSB, False),
    "flags": (defs.MCH_RPT_FLAGS_LSB, defs.MCH_FLAGS_W, False),
    "peak": (defs.MCH_RPT_PEAK_LSB, defs.MCH_PEAK_W, False),
    "timing": (defs.MCH_RPT_TIMING_LSB, defs.MCH_TIME_W, False),
    "frac": (defs.MCH_RPT_FRAC_LSB, defs.MCH_FRAC_W, True),
    "fine": (defs.MCH_RPT_FINE_LSB, defs.MCH_FINE_W, True),
    "nsym": (defs.MCH_RPT_NSYM_LSB, defs.MCH_SYM_W, False),
    "slips": (defs.MCH_RPT_SLIPS_LSB, defs.MCH_RPT_COUNT_W, False),
    "stuffs": (defs.MCH_RPT_STUFFS_LSB, defs.MCH_RPT_COUNT_W, False),
}
for _chain in range(defs.MCH_CHAINS):
    RPT_FIELDS["nv%d" % _chain] = (defs.MCH_RPT_NV_LSB + defs.MCH_NV_W * _chain, defs.MCH_NV_W, False)


def pack_fields(layout, values):
    word = 0
    for name, (lsb, width, _signed) in layout.items():
        value = int(values.get(name, 0))
        word |= (value & ((1 << width) - 1)) << lsb
    return word


def unpack_fields(layout, word):
    values = {}
    for name, (lsb, width, signed) in layout.items():
        value = (word >> lsb) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values[name] = value
    return values


def to_hex(word, bits=256):
    return "%0*x" % (bits // 4, word)


@dataclass
class Descriptor:
    tag: int = 0
    nlog2: int = 8
    chains: int = 1
    mod: int = 0
    tset: int = 0
    preset: int = 0
    pairs: int = 1
    cp: int = 32
    win: int = 256
    space: int = 0
    start: int = 0
    ndata: int = 1
    used: int = 200
    pspace: int = 8
    pper: int = 1
    gain: int = 0
    dopp: int = 0
    ramp: int = 0

    @property
    def n(self):
        return 1 << self.nlog2

    def pack(self):
        return pack_fields(DESC_FIELDS, self.__dict__)

    def hex(self):
        return to_hex(self.pack())

    @classmethod
    def unpack(cls, word):
        return cls(**unpack_fields(DESC_FIELDS, word))


@dataclass
class Report:
    tag: int = 0
    status: int = 0
    g: int = 0
    ctx: int = 0
    flags: int = 0
    peak: int = 0
    timing: int = 0
    frac: int = 0
    fine: int = 0
    nsym: int = 0
    slips: int = 0
    stuffs: int = 0
    nv: list = field(default_factory=lambda: [0] * defs.MCH_CHAINS)

    def pack(self):
        values = {f.name: getattr(self, f.name) for f in fields(self) if f.name != "nv"}
        for chain in range(defs.MCH_CHAINS):
            values["nv%d" % chain] = self.nv[chain]
        return pack_fields(RPT_FIELDS, values)

    def hex(self):
        return to_hex(self.pack())

    @classmethod
    def unpack(cls, word):
        values = unpack_fields(RPT_FIELDS, word)
        nv = [values.pop("nv%d" % chain) for chain in range(defs.MCH_CHAINS)]
        return cls(nv=nv, **values)
