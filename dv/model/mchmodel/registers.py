"""Register values the model reads, with the reset values of the shared include files."""
from dataclasses import dataclass, field

from . import defs

SHADOW_NAMES = ("EDGE_X", "EDGE_Y", "BACKOFF", "SPAN", "THRESH", "FRAC_WEIGHTS", "FINE_THRESH", "CE_FIR0",
                "CE_FIR1", "CE_UPDATE", "PILOT_BOOST", "TRK_LOOP", "TRK_HYST", "LLR_SCALE", "DET_SCALE",
                "DET_FLOOR")
COND_NAMES = ("CTRL", "DC", "IQ_A", "IQ_B", "AGC_TARGET", "AGC_TIMING", "AGC_SETTLE", "METER")


def _reset_shadow():
    return {name: defs.DEFS["MCH_SHD_RESET_" + name] for name in SHADOW_NAMES}


def _reset_cond():
    return [{name: defs.DEFS["MCH_COND_RESET_" + name] for name in COND_NAMES} for _ in range(defs.MCH_CHAINS)]


@dataclass
class Registers:
    ctrl: int = defs.MCH_CTRL_RESET
    irq_enable: int = 0
    shadow: dict = field(default_factory=_reset_shadow)
    cond: list = field(default_factory=_reset_cond)

    def shadow_address(self, name):
        return defs.MCH_REG_SHD_BASE + 4 * SHADOW_NAMES.index(name)

    def cond_address(self, chain, name):
        return defs.MCH_REG_COND_BASE + defs.MCH_REG_COND_STRIDE * chain + 4 * COND_NAMES.index(name)

    def writes(self):
        """(address, data) pairs that program every non-reset value, control last."""
        result = []
        for chain in range(defs.MCH_CHAINS):
            for name in COND_NAMES:
                value = self.cond[chain][name]
                if value != defs.DEFS["MCH_COND_RESET_" + name]:
                    result.append((self.cond_address(chain, name), value))
        for name in SHADOW_NAMES:
            if self.shadow[name] != defs.DEFS["MCH_SHD_RESET_" + name]:
                result.append((self.shadow_address(name), self.shadow[name]))
        if self.irq_enable:
            result.append((defs.MCH_REG_IRQ_ENABLE, self.irq_enable))
        if self.ctrl != defs.MCH_CTRL_RESET:
            result.append((defs.MCH_REG_CTRL, self.ctrl))
        return result
