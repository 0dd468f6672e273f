"""Register map, profile compile reference and APB helpers shared by the regs and encoder suites."""

import importlib
import logging
import sys
from dataclasses import dataclass

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster



def import_without_rewrite(name):
    """Import a module past pytest's assertion rewriting, which cocotb applies to every file.

    The rewritten asserts inside galois's numba kernels fail to compile, so the
    hook is taken off the import path while galois loads."""
    hooks = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        return importlib.import_module(name)
    finally:
        sys.meta_path[0:0] = hooks


galois = import_without_rewrite("galois")

CLOCK_NS = 10
SYM_W = 8
NK_MAX = 32
RED_CONSTS = 7
PROFILES = 16

# Register map from the interface specification: address, access, reset value, writable mask
REGISTERS = {
    "ID": (0x000, "RO", 0x43520100, 0),
    "CTRL": (0x004, "RW", 0, 0x3),
    "STATUS": (0x008, "RO", 0, 0),
    "SCREEN_THR": (0x00C, "RW", 0x18, 0xFF),
    "WATCHDOG": (0x010, "RW", 0x4000, 0xFFFFFF),
    "COMB_TIMEOUT": (0x014, "RW", 0x10000, 0xFFFFFF),
    "PROFILE_COMMIT": (0x018, "COMMIT", 0, 0),
    "IRQ_STATUS": (0x020, "W1C", 0, 0x7F),
    "IRQ_ENABLE": (0x024, "RW", 0, 0x7F),
    "IRQ_COAL_COUNT": (0x028, "RW", 1, 0xFFFF),
    "IRQ_COAL_TIME": (0x02C, "RW", 0, 0xFFFFFF),
    "SLOT_BASE_LO": (0x030, "RW", 0, 0xFFFFFF00),
    "SLOT_BASE_HI": (0x034, "RW", 0, 0xFFFFFFFF),
    "RING_BASE_LO": (0x038, "RW", 0, 0xFFFFFFF0),
    "RING_BASE_HI": (0x03C, "RW", 0, 0xFFFFFFFF),
    "RING_LOG2": (0x040, "RW", 6, 0x1F),
    "PROD_IDX": (0x044, "RO", 0, 0),
    "CONS_IDX": (0x048, "RW", 0, 0xFFFFFFFF),
    "DMA_ERR_SEQ": (0x04C, "RO", 0, 0),
    "EXT_BASE_LO": (0x050, "RW", 0, 0xFFFFF000),
    "EXT_BASE_HI": (0x054, "RW", 0, 0xFFFFFFFF),
    "STAT_CLEAR": (0x07C, "WO", 0, 0),
}

# Statistics registers in address order, with the stat_events_t field each one counts
STATISTICS = [
    ("FRAMES_ACCEPTED", "frame_accepted"),
    ("FRAMES_INVALID", "frame_invalid_profile"),
    ("FRAMES_SHORT", "frame_short"),
    ("FRAMES_LONG", "frame_long"),
    ("BEATS_DROPPED", "beat_dropped"),
    ("COPIES_LATE", "copy_late"),
    ("COPIES_DUPLICATE", "copy_duplicate"),
    ("COPIES_MISMATCH", "copy_profile_mismatch"),
    ("SLOTS_EVICTED", "slot_evicted"),
    ("SLOTS_TIMEOUT", "slot_timeout"),
    ("WORDS_ENTERED", "word_entered"),
    ("WORDS_OK", "word_ok"),
    ("WORDS_FAILED", "word_failed"),
    ("WORDS_ABORTED", "word_aborted"),
    ("WORDS_ESCALATED", "word_escalated"),
    ("WORDS_SCREENED", "word_screened"),
    ("PARITY_ERRORS", "parity_errors"),
    ("WORDS_POISONED", "word_poisoned"),
    ("FLUSH_WORDS", "flush_dropped_word"),
    ("ENC_LENGTH_ERRORS", "enc_length_error"),
    ("ENC_INVALID", "enc_invalid_profile"),
    ("ERASED_SYMBOLS", "erased_symbol"),
    ("WORDS_ERASED", "word_erased"),
    ("WORDS_ERASE_LIMIT", "word_erase_limit"),
    ("TP_TAKEN", "tp_taken"),
    ("TP_OK", "tp_ok"),
    ("TP_SCREENED", "tp_screened"),
    ("TP_FAILED", "tp_failed"),
    ("TP_TURNED_AWAY", "tp_turned_away"),
]
STAT_BASE = 0x080

# stat_events_t as declared in cbt_pkg, first field in the most significant bit. Every
# field is a one-cycle pulse except parity_errors, the number of parity errors in the cycle.
STAT_EVENT_FIELDS = [
    "tp_taken", "tp_ok", "tp_screened", "tp_failed", "tp_turned_away",
    "frame_accepted", "frame_invalid_profile", "frame_short", "frame_long", "beat_dropped",
    "copy_late", "copy_duplicate", "copy_profile_mismatch",
    "slot_evicted", "slot_timeout", "word_entered", "word_ok", "word_failed", "word_aborted",
    "word_escalated", "word_screened", "parity_errors", "word_poisoned", "flush_dropped_word",
    "enc_length_error", "enc_invalid_profile", "erased_symbol", "word_erased", "word_erase_limit",
]
PARITY_COUNT_W = 6
STAT_EVENT_WIDTHS = {"parity_errors": PARITY_COUNT_W}


def stat_event_bit(name):
    """Least significant bit of a stat_events_t field."""
    index = STAT_EVENT_FIELDS.index(name)
    return sum(STAT_EVENT_WIDTHS.get(field, 1) for field in STAT_EVENT_FIELDS[index + 1:])


def stat_event_value(counts):
    """stat_events_t with each named field set to its count (1 for a pulse)."""
    value = 0
    for name, count in counts.items():
        assert 0 <= count < (1 << STAT_EVENT_WIDTHS.get(name, 1)), f"{name} = {count}"
        value |= count << stat_event_bit(name)
    return value


IRQ_BITS = {"RECORD": 0, "FAILED": 1, "DROP": 2, "PARITY": 3, "DMA_ERROR": 4,
            "COMPILE_DONE": 5, "FLUSH_DONE": 6}

IRQ_ALL = 0x7F

# Edges from a RECORD pulse at the register block to IRQ_STATUS.RECORD under the
# count rule. The pulse comes from the reorder buffer, two edges after the
# record's B handshake, so this is the 4 cycles of the specification less those two.
RECORD_PULSE_LATENCY = 2


class IrqRef:
    """IRQ_STATUS, IRQ_ENABLE and the RECORD coalescing rules, stepped once per clock edge.

    Other sources set their bit at the edge that samples their event. A RECORD
    pulse sampled at edge x enters the count at x. The rules are checked on
    the count and registers as they stand after each edge e, and an event
    found there sets RECORD at edge e + 2 and empties the count, so a pulse
    sampled at edge e + 1 opens the next count. A register write takes effect
    at its access edge and so applies from the next cycle."""

    def __init__(self):
        self.events = 0
        self.reset()

    def reset(self):
        self.status = 0
        self.enable = 0
        self.coal_count = REGISTERS["IRQ_COAL_COUNT"][2]
        self.coal_time = REGISTERS["IRQ_COAL_TIME"][2]
        self.pending = 0
        self.oldest = None
        self.edge = 0
        self.record_sets = set()

    @property
    def irq(self):
        return int(bool(self.status & self.enable))

    def rule_met(self, edge):
        """Either rule on the state after the given edge."""
        if self.pending == 0:
            return False
        if self.pending >= max(self.coal_count, 1):
            return True
        return self.coal_time != 0 and edge - self.oldest >= self.coal_time

    def step(self, events=0, write=None):
        """One clock edge with the events it samples and an APB write (address, data) in its access phase."""
        self.edge += 1
        edge = self.edge
        if self.rule_met(edge - 1):
            self.record_sets.add(edge + 1)
            self.events += 1
            self.pending = 0
            self.oldest = None
        if events >> IRQ_BITS["RECORD"] & 1:
            if self.pending == 0:
                self.oldest = edge
            self.pending += 1
        direct = events & IRQ_ALL & ~(1 << IRQ_BITS["RECORD"])
        if edge in self.record_sets:
            self.record_sets.discard(edge)
            direct |= 1 << IRQ_BITS["RECORD"]
        if write is not None:
            address, data = write
            if address == REGISTERS["IRQ_STATUS"][0]:
                self.status &= ~data & IRQ_ALL
            elif address == REGISTERS["IRQ_ENABLE"][0]:
                self.enable = data & IRQ_ALL
            elif address == REGISTERS["IRQ_COAL_COUNT"][0]:
                self.coal_count = data & 0xFFFF
            elif address == REGISTERS["IRQ_COAL_TIME"][0]:
                self.coal_time = data & 0xFFFFFF
        self.status |= direct


PROF_INVALID, PROF_VALID, PROF_COMPILING = 0, 1, 2
PSOFT_MASK = 0x0F | (0x7FF << 8) | (0x7 << 20) | (1 << 24) | (1 << 25)
PEXT_MASK = 0x1 | (0x7F << 8)
PERASE_MASK = 0x1 | (0x3F << 8)
PTP_MASK = 0x7
TP_ETA_MAX = 4


def pcode_addr(p):
    return 0x400 + 0x20 * p


def psoft_addr(p):
    return 0x404 + 0x20 * p


def pstate_addr(p):
    return 0x408 + 0x20 * p


def pext_addr(p):
    return 0x40C + 0x20 * p


def perase_addr(p):
    return 0x410 + 0x20 * p


def ptp_addr(p):
    return 0x414 + 0x20 * p


def pcode_value(poly, fcr, n, k):
    return (poly & 0xFF) | (fcr & 0xFF) << 8 | (n & 0xFF) << 16 | (k & 0xFF) << 24


def psoft_value(depth=1, budget=0, max_list=0, stop_rule=0, overload=0):
    return (depth & 0xF) | (budget & 0x7FF) << 8 | (max_list & 0x7) << 20 | \
        (stop_rule & 1) << 24 | (overload & 1) << 25


def pext_value(ext_en=0, beta=0):
    return (ext_en & 1) | (beta & 0x7F) << 8


def perase_value(erase_en=0, erase_max=0):
    return (erase_en & 1) | (erase_max & 0x3F) << 8


def ptp_value(tp_eta=0):
    return tp_eta & PTP_MASK


# Compiled entry layout (prof_snap_t, packed, first field most significant)
SNAP_FIELDS = [
    ("tp_eta", 3), ("poly", 8), ("fcr", 8), ("n", 8), ("k", 8), ("depth", 4), ("budget", 11),
    ("max_list", 3), ("stop_rule", 1), ("overload", 1), ("ext_en", 1), ("beta", 7),
    ("erase_en", 1), ("erase_max", 6),
    ("index", 4),
    ("red", 8 * RED_CONSTS), ("alpha_fcr", 8), ("alpha_1mfcr", 8), ("alpha_top", 8), ("nk", 6),
    ("t", 5),
    ("roots", 8 * NK_MAX),
]
SNAP_W = sum(width for _, width in SNAP_FIELDS)
GEN_W = 8 * NK_MAX


def unpack_bytes(value, count):
    return [(value >> (8 * i)) & 0xFF for i in range(count)]


def decode_snap(value):
    fields = {}
    position = SNAP_W
    for name, width in SNAP_FIELDS:
        position -= width
        fields[name] = (value >> position) & ((1 << width) - 1)
    fields["red"] = unpack_bytes(fields["red"], RED_CONSTS)
    fields["roots"] = unpack_bytes(fields["roots"], NK_MAX)
    return fields


def table_entry(dut_value, p):
    return decode_snap((dut_value >> (p * SNAP_W)) & ((1 << SNAP_W) - 1))


def gen_entry(dut_value, p):
    return unpack_bytes((dut_value >> (p * GEN_W)) & ((1 << GEN_W) - 1), NK_MAX)


def state_entry(dut_value, p):
    return (dut_value >> (2 * p)) & 0x3


# Profile compile reference

_fields = {}


def gf_field(poly):
    if poly not in _fields:
        # Pure-Python arithmetic: a JIT-compiled field takes seconds to build per polynomial
        _fields[poly] = galois.GF(2**SYM_W, irreducible_poly=0x100 | poly, primitive_element=2,
                                  compile="python-calculate")
    return _fields[poly]


def is_primitive(poly):
    return bool(galois.Poly.Int(0x100 | poly).is_primitive())


def expected_reject(poly, fcr, n, k, depth, max_list, erase_max=0, erase_en=0, tp_eta=0):
    del fcr
    if n < 2:
        return 1
    if (n - k) % 2:
        return 2
    if not (2 <= n - k <= 32 and k < n):
        return 3
    if k < 1:
        return 4
    if not 1 <= depth <= 8:
        return 5
    if not (poly & 1) or not is_primitive(poly):
        return 6
    if max_list > 4:
        return 7
    if erase_max > n - k - 2:
        return 8
    if tp_eta > TP_ETA_MAX or tp_eta > (n - erase_max if erase_en else n):
        return 9
    return 0


def expected_entry(poly, fcr, n, k):
    """Derived constants of an accepted profile, from galois."""
    field = gf_field(poly)
    modulus = galois.Poly.Int(0x100 | poly)
    nk = n - k
    alpha = field(2)
    red = [int(galois.Poly.Degrees([SYM_W + i]) % modulus) for i in range(RED_CONSTS)]
    roots = [int(alpha ** ((fcr + i) % 255)) for i in range(nk)] + [0] * (NK_MAX - nk)
    # galois.ReedSolomon forms its generator this way, and building the whole code
    # (check matrix included) took about a second per profile
    generator = galois.Poly.Roots(alpha ** (fcr + np.arange(nk)))
    coeffs = [int(c) for c in generator.coeffs[::-1]]
    assert coeffs[nk] == 1 and len(coeffs) == nk + 1
    gen = coeffs[:nk] + [0] * (NK_MAX - nk)
    return {
        "red": red,
        "alpha_fcr": int(alpha ** fcr),
        "alpha_1mfcr": int(alpha ** ((1 - fcr) % 255)),
        "alpha_top": int(alpha ** (n - 1)),
        "nk": nk,
        "t": nk // 2,
        "roots": roots,
        "gen": gen,
    }


# Bench control

@dataclass
class Bench:
    dut: object
    apb: ApbMaster

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=-1, error=False):
        # The host returns inside the access phase; wait for the write edge
        await self.apb.write(addr, data, strb=strb, error_expected=error)
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)


def quiet_apb_log():
    for name in ("cocotb.apb_host", "cocotb.apb_host.None"):
        logging.getLogger(name).setLevel(logging.WARNING)


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def start_bench(dut, init_inputs):
    """Start the clock, hold reset, set the inputs and release reset after a clock edge."""
    # A falling edge on rst_n before the first clock, so every flop starts in reset
    dut.rst_n.value = 1
    init_inputs(dut)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()
    await Timer(1, unit="ns")
    apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
    apb.return_int = True
    quiet_apb_log()
    await reset(dut)
    await FallingEdge(dut.clk)
    return Bench(dut=dut, apb=apb)


async def apb_manual(dut, addr, write=False, data=0, strb=0xF):
    """One APB access started in the current cycle, for exact timing around reset.

    Returns (read data, pslverr, wait states)."""
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = addr
    dut.pwdata.value = data
    dut.pstrb.value = strb if write else 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    waits = 0
    await FallingEdge(dut.clk)
    while not int(dut.pready.value):
        waits += 1
        await FallingEdge(dut.clk)
    rdata = int(dut.prdata.value)
    error = int(dut.pslverr.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    return rdata, error, waits


async def load_profile(bench, p, poly, fcr, n, k, depth=1, max_list=0, wait=True):
    await bench.write(pcode_addr(p), pcode_value(poly, fcr, n, k))
    await bench.write(psoft_addr(p), psoft_value(depth=depth, max_list=max_list))
    await bench.write(REGISTERS["PROFILE_COMMIT"][0], p)
    if wait:
        await wait_compile(bench)


async def wait_compile(bench, limit=2000):
    """Poll PROFILE_COMMIT.BUSY as software would."""
    for _ in range(limit):
        if not (await bench.read(REGISTERS["PROFILE_COMMIT"][0])) & 0x100:
            return
    raise AssertionError("compile still busy after polling")
