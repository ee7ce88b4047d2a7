# Job parameters and global settings
from dataclasses import dataclass, field, replace

from . import constellation as con


@dataclass
class Job:
    layers: int = 8
    mods: tuple = (2,) * 8
    m: int = 8
    c: int = 64
    adaptive_en: int = 0
    lll_en: int = 0
    delta: int = 75
    swap_cap: int = 255
    llr_scale: int = 16
    tag: int = 0
    seq: int = 0
    first_prb: int = 0
    prb_count: int = 1

    def __post_init__(self):
        mods = [con.code_of(mod) for mod in self.mods]
        if len(mods) < 8:
            mods = mods + [0] * (8 - len(mods))
        self.mods = tuple(mods[:8])

    def mod(self, layer):
        return self.mods[layer]

    def pam(self, layer):
        return con.PAM_SIZE[self.mods[layer]]

    @property
    def bits(self):
        return sum(con.BITS[self.mods[layer]] for layer in range(self.layers))

    @property
    def beats(self):
        return (self.bits + 15) // 16

    @property
    def children_max(self):
        return min(8, max(self.pam(layer) for layer in range(self.layers)))

    def with_(self, **changes):
        return replace(self, **changes)


@dataclass
class Config:
    watchdog_limit: int = 8
    re_interval: int = 1953
    watermark: int = 192
    tight_shift: int = 1
    llr_clip: int = 127
