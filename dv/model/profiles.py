"""Code profiles: register fields, compile rules and derived constants."""

from dataclasses import dataclass, replace

import numpy as np

from .field import field

PROFILES = 16
COMPILE_CYCLES_MAX = 300

# Compile reject reasons, in checking order
REJECT_NONE = 0
REJECT_N_RANGE = 1
REJECT_NK_ODD = 2
REJECT_NK_RANGE = 3
REJECT_K_ZERO = 4
REJECT_DEPTH = 5
REJECT_POLY = 6
REJECT_LIST = 7
REJECT_ERASE_MAX = 8
REJECT_TP_ETA = 9

TP_ETA_MAX = 4

STATE_INVALID = 0
STATE_VALID = 1
STATE_COMPILING = 2


def x_order(poly):
    """Multiplicative order of x modulo x^8 + poly, or 0 if x never returns to 1."""
    full = 0x100 | (poly & 0xFF)
    value = 1
    for order in range(1, 256):
        value <<= 1
        if value & 0x100:
            value ^= full
        if value == 1:
            return order
    return 0


def is_primitive(poly):
    return bool(poly & 1) and x_order(poly) == 255


@dataclass(frozen=True)
class ProfileFields:
    poly: int = 0
    fcr: int = 0
    n: int = 0
    k: int = 0
    depth: int = 0
    budget: int = 0
    max_list: int = 0
    stop_rule: int = 0
    overload: int = 0
    ext_en: int = 0
    beta: int = 0
    erase_en: int = 0
    erase_max: int = 0
    # test positions of the test-pattern fallback, 0 off (PTP.TP_ETA)
    tp_eta: int = 0

    # register images
    @property
    def pcode(self):
        return (self.poly & 0xFF) | (self.fcr & 0xFF) << 8 | (self.n & 0xFF) << 16 | (self.k & 0xFF) << 24

    @property
    def psoft(self):
        return ((self.depth & 0xF) | (self.budget & 0x7FF) << 8 | (self.max_list & 0x7) << 20
                | (self.stop_rule & 1) << 24 | (self.overload & 1) << 25)

    @property
    def pext(self):
        return (self.ext_en & 1) | (self.beta & 0x7F) << 8

    @property
    def perase(self):
        return (self.erase_en & 1) | (self.erase_max & 0x3F) << 8

    @property
    def ptp(self):
        return self.tp_eta & 0x7

    @classmethod
    def from_registers(cls, pcode, psoft, pext=0, perase=0, ptp=0):
        return cls(poly=pcode & 0xFF, fcr=pcode >> 8 & 0xFF, n=pcode >> 16 & 0xFF, k=pcode >> 24 & 0xFF,
                   depth=psoft & 0xF, budget=psoft >> 8 & 0x7FF, max_list=psoft >> 20 & 0x7,
                   stop_rule=psoft >> 24 & 1, overload=psoft >> 25 & 1,
                   ext_en=pext & 1, beta=pext >> 8 & 0x7F,
                   erase_en=perase & 1, erase_max=perase >> 8 & 0x3F, tp_eta=ptp & 0x7)

    def with_(self, **changes):
        return replace(self, **changes)


def reject_reason(fields):
    """First compile rule the fields break, 0 if none."""
    n, k = fields.n, fields.k
    if n < 2:
        return REJECT_N_RANGE
    if (n - k) % 2:
        return REJECT_NK_ODD
    if not (2 <= n - k <= 32 and k < n):
        return REJECT_NK_RANGE
    if k < 1:
        return REJECT_K_ZERO
    if not 1 <= fields.depth <= 8:
        return REJECT_DEPTH
    if not is_primitive(fields.poly):
        return REJECT_POLY
    if fields.max_list > 4:
        return REJECT_LIST
    # checked whatever ERASE_EN is
    if fields.erase_max > n - k - 2:
        return REJECT_ERASE_MAX
    # every word that reaches the fallback keeps eta positions that are not erased
    open_positions = n - fields.erase_max if fields.erase_en else n
    if fields.tp_eta > TP_ETA_MAX or fields.tp_eta > open_positions:
        return REJECT_TP_ETA
    return REJECT_NONE


class CompiledProfile:
    """A valid profile with its derived constants, as snapshotted by a frame or a message."""

    def __init__(self, fields, index=0):
        if reject_reason(fields) != REJECT_NONE:
            raise ValueError(f"profile {fields} does not compile")
        self.fields = fields
        self.index = index
        self.poly = fields.poly
        self.fcr = fields.fcr
        self.n = fields.n
        self.k = fields.k
        self.nk = fields.n - fields.k
        self.t = self.nk // 2
        self.depth = fields.depth
        self.max_list = fields.max_list
        self.ext_en = fields.ext_en & 1
        self.beta = fields.beta & 0x7F
        self.erase_en = fields.erase_en & 1
        self.erase_max = fields.erase_max & 0x3F
        self.tp_eta = fields.tp_eta & 0x7
        self.gf = field(fields.poly)
        self.roots = [int(self.gf.alpha_pow(fields.fcr + i)) for i in range(self.nk)]
        self.alpha_fcr = int(self.gf.alpha_pow(fields.fcr))
        self.alpha_top = int(self.gf.alpha_pow(fields.n - 1))

        # generator, highest degree first, monic
        low_first = self.gf.poly_from_roots(self.roots)
        self.generator = [int(c) for c in low_first[::-1]]

    @property
    def frame_beats(self):
        return self.depth * self.n


class ProfileTable:
    """Staging fields, state and reject reason of the 16 profiles, as software sees them."""

    def __init__(self):
        self.staging = [ProfileFields() for _ in range(PROFILES)]
        self.state = [STATE_INVALID] * PROFILES
        self.reason = [REJECT_NONE] * PROFILES
        self.compiled = [None] * PROFILES
        self.last_commit = 0

    def write(self, index, fields):
        self.staging[index] = fields

    def commit(self, index):
        """The state the compile leaves, returned as (state, reason)."""
        self.last_commit = index
        fields = self.staging[index]
        reason = reject_reason(fields)
        self.reason[index] = reason
        if reason == REJECT_NONE:
            self.state[index] = STATE_VALID
            self.compiled[index] = CompiledProfile(fields, index)
        else:
            self.state[index] = STATE_INVALID
            self.compiled[index] = None
        return self.state[index], reason

    def pstate(self, index):
        return self.state[index] | self.reason[index] << 4

    def snapshot(self, index):
        return self.compiled[index]


def generator_low_first(profile):
    return np.asarray(profile.generator[::-1], dtype=np.int64)
