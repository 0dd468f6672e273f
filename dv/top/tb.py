"""Top-level testbench of cbt_top: bus models, port monitor, model checker and register access."""

import random
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from model import channel, extrinsic, top_model
from model.hard import PATH_BYPASS, PATH_HARD, PATH_SOFT, STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from model.profiles import STATE_COMPILING, ProfileFields
from model.flush import FlushModel
from model.records import FLAG_BUS_ERROR, FLAG_POISONED, Record, reserved_bits
from model.test_pattern import ROUTE_BYPASS, ROUTE_ENGINE_FAILURE
from model.top_model import IRQ_COMPILE_DONE, STATISTICS, TopModel, slot_beats

import cover_points as coverage

CLOCK_PS = 3125

# Register map
ID = 0x000
CTRL = 0x004
STATUS = 0x008
SCREEN_THR = 0x00C
WATCHDOG = 0x010
COMB_TIMEOUT = 0x014
PROFILE_COMMIT = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
SLOT_BASE_LO = 0x030
SLOT_BASE_HI = 0x034
RING_BASE_LO = 0x038
RING_BASE_HI = 0x03C
RING_LOG2 = 0x040
PROD_IDX = 0x044
CONS_IDX = 0x048
DMA_ERR_SEQ = 0x04C
EXT_BASE_LO = 0x050
EXT_BASE_HI = 0x054
STAT_CLEAR = 0x07C

CTRL_IN_EN = 1 << 0
CTRL_ENC_EN = 1 << 1
STATUS_DMA_HALTED = 1 << 1
STATUS_COMPILE_BUSY = 1 << 2
STATUS_INPUT_IDLE = 1 << 3

SLOT_BASE = 0x0000_0012_3400_0000
RING_BASE = 0x0000_0056_7800_0000
EXT_BASE = 0x0000_009A_BC00_0000

# never written by the block, so a byte left at it was missed
EXT_FILL = 0x80

# The fallback's copy of the words it holds: the load fills bank t mod 4 for its t-th take since reset or
# the last flush (a restart counts as a take). The parity bit is bit 64, above the 64 data bits.
TP_COPY_BANKS = 4
TP_COPY = "u_tp.g_copy[{bank}].u_ram.mem"

AXI_OKAY = 0
AXI_SLVERR = 2


def pcode(index):
    return 0x400 + 0x20 * index


def psoft(index):
    return 0x404 + 0x20 * index


def pstate(index):
    return 0x408 + 0x20 * index


def pext(index):
    return 0x40C + 0x20 * index


def perase(index):
    return 0x410 + 0x20 * index


def ptp(index):
    return 0x414 + 0x20 * index


def tp_copy_bank(take):
    """Copy bank that the fallback's load fills for its take number ``take`` (0 the first since reset or flush)."""
    return take % TP_COPY_BANKS


class CheckError(AssertionError):
    pass


def burst_message(burst, k):
    """The k message bytes of a data burst, by strobe (None where a byte is not strobed)."""
    out = []
    for i in range(k):
        data, strobe, _ = burst.beats[i // 16]
        lane = i % 16
        out.append(data >> (8 * lane) & 0xFF if strobe >> lane & 1 else None)
    return out


# AXI write subordinate

@dataclass
class Burst:
    address: int
    length: int
    size: int
    attributes: dict
    aw_cycle: int
    beats: list = field(default_factory=list)
    w_cycles: list = field(default_factory=list)
    b_cycle: int = -1
    # cycle after whose rising edge the subordinate raised bvalid for this burst
    b_raised: int = -1
    response: int = AXI_OKAY
    cons_at_issue: int = 0
    # address of the burst before it on AW when that one still had W beats to send
    behind: int = None


class StallPlan:
    """Ready and response stalls of one AXI channel: random gaps plus scheduled long holds."""

    def __init__(self, probability=0.0, rng=None):
        self.probability = probability
        self.rng = rng or random.Random(1)
        self.holds = []

    def hold(self, start, length):
        self.holds.append((start, start + length))

    def stalled(self, cycle):
        for start, stop in self.holds:
            if start <= cycle < stop:
                return True
        return self.probability > 0 and self.rng.random() < self.probability


class PortMonitor:
    """One coroutine per cycle: drives the AXI subordinate and records every handshake."""

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.dut = dut
        self.cycle = 0
        self.last_progress = 0
        self.aw_stall = StallPlan(rng=bench.rng)
        self.w_stall = StallPlan(rng=bench.rng)
        self.b_stall = StallPlan(rng=bench.rng)
        self.response_for = None
        self.b_hold = None
        self.b_latency = 2
        self.on_soft_beat = []
        self.on_burst = []
        self.on_response = []
        self.enc_in = []
        self.enc_out = []
        self.soft_cycles = []
        # the subordinate's outputs and the values last written to them
        self.pins = {name: getattr(dut, f"m_axi_{name}") for name in ("awready", "wready", "bvalid", "bid", "bresp")}
        self.driven = {}
        self.reset_state()

    def reset_state(self):
        self.aw_queue = []
        self.w_pending = []
        self.bursts = []
        self.b_queue = []
        self.b_busy = None
        self.aw_ready = 0
        self.w_ready = 0
        self.b_valid = 0

    async def run(self):
        dut = self.dut
        clk = dut.clk
        s_valid, s_ready = dut.s_axis_soft_tvalid, dut.s_axis_soft_tready
        e_valid, e_ready = dut.s_axis_enc_tvalid, dut.s_axis_enc_tready
        o_valid, o_ready = dut.m_axis_enc_tvalid, dut.m_axis_enc_tready
        aw_valid, w_valid, b_ready = dut.m_axi_awvalid, dut.m_axi_wvalid, dut.m_axi_bready
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            cycle = self.cycle
            if not self.bench.in_reset:
                if int(s_valid.value) and int(s_ready.value):
                    self.last_progress = cycle
                    beat = (int(dut.s_axis_soft_tdata.value), int(dut.s_axis_soft_tuser.value),
                            bool(int(dut.s_axis_soft_tlast.value)))
                    self.soft_cycles.append(cycle)
                    for callback in self.on_soft_beat:
                        callback(beat, cycle)
                if int(e_valid.value) and int(e_ready.value):
                    self.last_progress = cycle
                    self.enc_in.append((int(dut.s_axis_enc_tdata.value), int(dut.s_axis_enc_tuser.value),
                                        bool(int(dut.s_axis_enc_tlast.value)), cycle))
                if int(o_valid.value) and int(o_ready.value):
                    self.last_progress = cycle
                    self.enc_out.append((int(dut.m_axis_enc_tdata.value), bool(int(dut.m_axis_enc_tlast.value)), cycle))
                # a valid or ready is read only while its partner is driven high
                self._axi_sample(cycle, self.aw_ready and int(aw_valid.value), self.w_ready and int(w_valid.value),
                                 self.b_valid and int(b_ready.value))
            self._axi_drive(cycle)

    def _axi_sample(self, cycle, aw_valid, w_valid, b_ready):
        dut = self.dut
        if aw_valid and self.aw_ready:
            self.last_progress = cycle
            attributes = {name: int(getattr(dut, f"m_axi_aw{name}").value)
                          for name in ("id", "burst", "lock", "cache", "prot", "qos")}
            burst = Burst(address=int(dut.m_axi_awaddr.value), length=int(dut.m_axi_awlen.value) + 1,
                          size=int(dut.m_axi_awsize.value), attributes=attributes, aw_cycle=cycle,
                          cons_at_issue=self.bench.cons_idx)
            if self.aw_queue:
                burst.behind = self.aw_queue[-1].address
            self.aw_queue.append(burst)
            self.bursts.append(burst)
        if w_valid and self.w_ready:
            self.last_progress = cycle
            self.w_pending.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value),
                                   bool(int(dut.m_axi_wlast.value)), cycle))
        if self.b_valid and b_ready:
            self.last_progress = cycle
            burst = self.b_busy
            burst.b_cycle = cycle
            self.b_busy = None
            for callback in self.on_response:
                callback(burst)

        # W beats go to the oldest AW that still misses beats, in order
        while self.aw_queue and self.w_pending:
            burst = self.aw_queue[0]
            data, strobe, last, beat_cycle = self.w_pending.pop(0)
            burst.beats.append((data, strobe, last))
            burst.w_cycles.append(beat_cycle)
            if len(burst.beats) == burst.length:
                self.aw_queue.pop(0)
                burst.response = self.response_for(burst) if self.response_for else AXI_OKAY
                self.b_queue.append((cycle + self.b_latency, burst))
                for callback in self.on_burst:
                    callback(burst)

    def _axi_drive(self, cycle):
        if self.bench.in_reset:
            self.aw_ready = self.w_ready = self.b_valid = 0
        else:
            self.aw_ready = 0 if self.aw_stall.stalled(cycle) else 1
            self.w_ready = 0 if self.w_stall.stalled(cycle) else 1
            held = self.b_queue and self.b_hold is not None and self.b_hold(self.b_queue[0][1], cycle)
            if self.b_busy is None and self.b_queue and self.b_queue[0][0] <= cycle and not held \
                    and not self.b_stall.stalled(cycle):
                self.b_busy = self.b_queue.pop(0)[1]
                self.b_busy.b_raised = cycle
                self._drive("bresp", self.b_busy.response)
            self.b_valid = 1 if self.b_busy is not None else 0
        self._drive("awready", self.aw_ready)
        self._drive("wready", self.w_ready)
        self._drive("bvalid", self.b_valid)
        self._drive("bid", 0)

    def _drive(self, name, value):
        # A write costs a simulator callback, so an output is written only when it changes.
        # Nothing else drives these inputs after start().
        if self.driven.get(name) != value:
            self.pins[name].value = value
            self.driven[name] = value


# Bench

class Bench:
    def __init__(self, dut, seed=None, soft_pause=0.0, enc_pause=0.0, sink_pause=0.0, stall=0.0, b_latency=2):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.rng = random.Random(self.seed)
        self.in_reset = True
        # the block has the soft engines and the escalation scheduler wired in
        self.model = TopModel(soft_engines=True)
        self.cons_idx = 0
        self.ring_log2 = 6
        self.watchdog = 0x4000
        self.auto_consume = True
        self.apb_lock = Lock()
        self.errors = []
        self.records = []
        self.data_bursts = []
        self.record_bursts = []
        self.expected_data = 0
        self.halted = False
        self.injected = {}
        self.fixups = {}
        self.monitor = PortMonitor(self)
        self.monitor.b_latency = b_latency
        for plan in (self.monitor.aw_stall, self.monitor.w_stall, self.monitor.b_stall):
            plan.probability = stall
        self.monitor.on_soft_beat.append(self._soft_beat)
        self.monitor.on_burst.append(self._burst_done)
        self.monitor.on_response.append(self._response)
        self.monitor.response_for = self._response_for
        self.soft_pause = soft_pause
        self.enc_pause = enc_pause
        self.sink_pause = sink_pause
        self.apb_waits = []
        # soft path: data writes by word, timing-dependent outcomes seen on the bus
        self.writes = {}
        # seqs whose escalation may be bypassed (queue full under the bypass policy)
        self.bypass_admissible = set()
        # when set, every escalated word of a profile with the bypass overload policy may be bypassed,
        # and every word the fallback may take may also find its queue full (turned away)
        self.bypass_by_policy = False
        # seqs that may find the fallback queue full
        self.turn_away_admissible = set()
        self.bypassed = []
        self.timed_out = []
        self.record_cycles = {}
        # codewords sent under each frame tag, for the erasure cover points; None once a tag was
        # sent again with other codewords
        self.sent = {}
        # extrinsic output: register images, memory of the region by slot index, bursts by word
        self.ext_base = 0
        self.pext_written = {}
        self.perase_written = {}
        self.ptp_written = {}
        self.ext_memory = {}
        self.ext_bursts = []
        self.ext_writes = {}
        self.ext_checked = 0
        # check the hard path's speculative extrinsic write of a word the engine rewrites
        self.check_speculative_ext = True

    # Start and reset
    async def start(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                     "m_axis_enc_tready", "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bresp", "m_axi_bid"):
            getattr(dut, name).value = 0
        for name in ("s_axis_soft_tvalid", "s_axis_soft_tdata", "s_axis_soft_tuser", "s_axis_soft_tlast",
                     "s_axis_enc_tvalid", "s_axis_enc_tdata", "s_axis_enc_tuser", "s_axis_enc_tlast"):
            getattr(dut, name).value = 0

        # rst_n falls before the clock starts, so the reset reaches the block as an
        # edge and no checker samples the random start state outside reset.
        dut.rst_n.value = 1
        await Timer(1, "ns")
        dut.rst_n.value = 0
        await Timer(1, "ns")
        # The simulator toggles the clock itself, not a Python task twice a cycle.
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2 + 1, impl="gpi").start()
        await Timer(1, "ns")
        self.soft = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_soft"), dut.clk, dut.rst_n,
                                    reset_active_level=False, byte_size=48)
        self.enc = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_enc"), dut.clk, dut.rst_n,
                                   reset_active_level=False)
        self.enc_sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_enc"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        for port in (self.soft, self.enc, self.enc_sink):
            port.log.setLevel("WARNING")
        self._set_pauses()
        cocotb.start_soon(self.monitor.run())
        await self.reset()
        for _ in range(4):
            await RisingEdge(dut.clk)

    def _set_pauses(self):
        for port, probability in ((self.soft, self.soft_pause), (self.enc, self.enc_pause),
                                  (self.enc_sink, self.sink_pause)):
            if probability > 0:
                port.set_pause_generator(self._pauses(probability))
            else:
                port.clear_pause_generator()

    def _pauses(self, probability):
        rng = random.Random(self.rng.random())
        while True:
            yield rng.random() < probability

    async def reset(self, cycles=4, mid_cycle=False, before_release=None):
        """rst_n low for a few cycles with every bus model reset too, then released."""
        dut = self.dut
        if mid_cycle:
            await Timer(self.rng.randrange(1, CLOCK_PS - 1), "ps")
        else:
            await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        self.soft.clear()
        self.enc.clear()
        self.enc_sink.clear()
        self.monitor.reset_state()
        dut.psel.value = 0
        dut.penable.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self._check_reset_outputs()
        self.model.reset()
        self.cons_idx = 0
        self.ring_log2 = 6
        self.watchdog = 0x4000
        self.records = []
        self.data_bursts = []
        self.record_bursts = []
        self.halted = False
        self.injected = {}
        self.fixups = {}
        self.writes = {}
        self.bypass_admissible = set()
        self.turn_away_admissible = set()
        self.bypassed = []
        self.timed_out = []
        self.record_cycles = {}
        self.ext_base = 0
        self.pext_written = {}
        self.perase_written = {}
        self.ptp_written = {}
        self.ext_bursts = []
        self.ext_writes = {}
        if before_release is not None:
            before_release()
        dut.rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.monitor.cycle

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("s_axis_soft_tready", "s_axis_enc_tready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
                     "m_axis_enc_tvalid", "pready", "pslverr", "irq"):
            self.check(int(getattr(dut, name).value) == 0, f"{name} is 1 in reset")

    def check(self, condition, message):
        if not condition:
            self.errors.append(message)
            self.dut._log.error(message)
            if len(self.errors) > 20:
                raise CheckError("\n".join(self.errors[:20]))

    @property
    def cycle(self):
        return self.monitor.cycle

    # APB
    async def apb(self, address, data=0, write=False, strobe=0xF, setup_now=False):
        """One APB4 access, returning (rdata, pslverr, wait states)."""
        dut = self.dut
        async with self.apb_lock:
            if not setup_now:
                await RisingEdge(dut.clk)
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(write)
            dut.paddr.value = address
            dut.pwdata.value = data if write else 0
            dut.pstrb.value = strobe if write else 0
            dut.pprot.value = self.rng.randrange(8)
            await RisingEdge(dut.clk)
            dut.penable.value = 1
            waits = 0
            while True:
                await RisingEdge(dut.clk)
                if int(dut.pready.value):
                    break
                waits += 1
                if waits > 1000:
                    raise CheckError(f"APB access to {address:#05x} got no pready in 1000 cycles")
            rdata = int(dut.prdata.value)
            error = bool(int(dut.pslverr.value))
            dut.psel.value = 0
            dut.penable.value = 0
            self.monitor.last_progress = self.cycle
            if not self.in_reset and self.cycle - self.release_cycle > 8:
                self.apb_waits.append(waits)
            return rdata, error, waits

    async def read(self, address, expect_error=False):
        rdata, error, _ = await self.apb(address)
        self.check(error == expect_error, f"read of {address:#05x}: pslverr {int(error)}, expected {int(expect_error)}")
        return rdata

    async def write(self, address, data, expect_error=False, strobe=0xF):
        _, error, _ = await self.apb(address, data, write=True, strobe=strobe)
        self.check(error == expect_error, f"write of {data:#x} to {address:#05x}: pslverr {int(error)}, expected {int(expect_error)}")
        if address == CONS_IDX and not error:
            self.cons_idx = data
        if address == RING_LOG2 and not error:
            self.ring_log2 = data & 0x1F
        if address == WATCHDOG and not error:
            self.watchdog = data & 0xFFFFFF
        if address == EXT_BASE_LO and not error:
            self.ext_base = (self.ext_base & ~0xFFFFFFFF) | (data & 0xFFFFF000)
        if address == EXT_BASE_HI and not error:
            self.ext_base = (self.ext_base & 0xFFFFFFFF) | (data & 0xFFFFFFFF) << 32
        return error

    # Set-up
    async def program_profile(self, index, fields, wait=True):
        await self.write(pcode(index), fields.pcode)
        await self.write(psoft(index), fields.psoft)
        # PEXT only when it changes, so a bench without extrinsic profiles never touches it
        if fields.pext != self.pext_written.get(index, 0):
            await self.write(pext(index), fields.pext)
            self.pext_written[index] = fields.pext
        # PERASE likewise, so benches without erasures never write it
        if fields.perase != self.perase_written.get(index, 0):
            await self.write(perase(index), fields.perase)
            self.perase_written[index] = fields.perase
        # PTP likewise
        if fields.ptp != self.ptp_written.get(index, 0):
            await self.write(ptp(index), fields.ptp)
            self.ptp_written[index] = fields.ptp
        self.model.table.write(index, fields)
        await self.write(PROFILE_COMMIT, index)
        if wait:
            return await self.wait_compile(index)

    async def wait_compile(self, index, limit=400):
        start = self.cycle
        while True:
            value = await self.read(pstate(index))
            if value & 3 != STATE_COMPILING:
                break
            if self.cycle - start > limit:
                raise CheckError(f"profile {index} still compiling after {limit} cycles")
        state, reason = self.model.commit(index)
        self.check(value & 3 == state and value >> 4 & 0xF == reason,
                   f"profile {index}: PSTATE {value:#x}, model state {state} reason {reason}")
        coverage.sample_compile(reason)
        return value

    async def setup_ext(self, base=EXT_BASE):
        await self.write(EXT_BASE_LO, base & 0xFFFFFFFF)
        await self.write(EXT_BASE_HI, base >> 32)

    async def setup_output(self, ring_log2=6, screen=None, ext_base=None):
        if ext_base is not None:
            await self.setup_ext(ext_base)
        await self.write(SLOT_BASE_LO, SLOT_BASE & 0xFFFFFFFF)
        await self.write(SLOT_BASE_HI, SLOT_BASE >> 32)
        await self.write(RING_BASE_LO, RING_BASE & 0xFFFFFFFF)
        await self.write(RING_BASE_HI, RING_BASE >> 32)
        await self.write(RING_LOG2, ring_log2)
        if screen is not None:
            await self.write(SCREEN_THR, screen)
            self.model.screen_threshold = screen

    async def enable(self, soft=True, enc=False):
        await self.write(CTRL, (CTRL_IN_EN if soft else 0) | (CTRL_ENC_EN if enc else 0))

    # Stimulus
    def send_beats(self, beats):
        """Queue (tdata, tuser, tlast) beats; the source ends each queued frame at a tlast beat."""
        start = 0
        for i, (_, _, last) in enumerate(beats):
            if last:
                self._queue_soft(beats[start:i + 1])
                start = i + 1
        if start < len(beats):
            raise ValueError("the beat list must end on a tlast beat")

    def note_sent(self, tag, codewords):
        """The codewords, by codeword index, that frames of ``tag`` carry before the channel."""
        codewords = [tuple(int(v) for v in c) for c in codewords]
        known = self.sent.get(tag, codewords)
        self.sent[tag] = codewords if known == codewords else None

    def sent_codeword(self, word):
        codewords = self.sent.get(word.tag)
        if codewords is None or word.cw >= len(codewords):
            return None
        return codewords[word.cw]

    def _queue_soft(self, beats):
        frame = AxiStreamFrame([b[0] for b in beats], tuser=[b[1] for b in beats])
        self.soft.send_nowait(frame)

    def send_message(self, profile, data):
        frame = AxiStreamFrame(bytes(data), tuser=[profile] * len(data))
        self.enc.send_nowait(frame)

    # Checker
    def _soft_beat(self, beat, cycle):
        before = len(self.model.words)
        self.model.accept_beat(*beat)
        for word in self.model.words[before:]:
            fixup = self.fixups.pop(word.seq, None)
            if fixup is not None:
                fixup(word)

    def _response_for(self, burst):
        if self.in_ext_region(burst.address):
            offset = burst.address - self.ext_base
            index = offset // extrinsic.SLOT_BYTES
            chunk = offset % extrinsic.SLOT_BYTES // extrinsic.CHUNK_BYTES
            if ("ext", index, chunk) in self.injected:
                return self.injected.pop(("ext", index, chunk))
            return self.injected.pop(("ext", index), AXI_OKAY)
        region = "record" if RING_BASE <= burst.address < RING_BASE + (16 << 16) else "data"
        index = (burst.address - (RING_BASE if region == "record" else SLOT_BASE)) // (16 if region == "record" else 256)
        return self.injected.pop((region, index), AXI_OKAY)

    def inject_slverr(self, region, seq, chunk=None, response=AXI_SLVERR):
        """The next burst of the region to the slot of ``seq`` gets ``response``; for "ext" optionally one chunk."""
        key = (region, seq % (1 << self.ring_log2))
        if chunk is not None:
            key += (chunk,)
        self.injected[key] = response

    def in_ext_region(self, address):
        return self.ext_base <= address < self.ext_base + extrinsic.SLOT_BYTES * (1 << self.ring_log2)

    def region(self, address, size):
        if RING_BASE <= address < RING_BASE + 16 * size:
            return "ring"
        if SLOT_BASE <= address < SLOT_BASE + 256 * size:
            return "data"
        return "ext" if self.in_ext_region(address) else None

    def _burst_done(self, burst):
        attributes = burst.attributes
        self.check(attributes == {"id": 0, "burst": 1, "lock": 0, "cache": 3, "prot": 0, "qos": 0},
                   f"burst at {burst.address:#x} has attributes {attributes}")
        self.check(burst.size == 4, f"burst at {burst.address:#x} has awsize {burst.size}")
        self.check(burst.beats[-1][2] and not any(b[2] for b in burst.beats[:-1]),
                   f"burst at {burst.address:#x}: wlast is not on its last beat")
        size = 1 << self.ring_log2
        if RING_BASE <= burst.address < RING_BASE + 16 * size:
            self._record_burst(burst, size)
        elif SLOT_BASE <= burst.address < SLOT_BASE + 256 * size:
            if burst.behind is not None and self.region(burst.behind, size) == "ext":
                coverage.sample_meet("data_behind_ext")
            self._data_burst(burst, size)
        elif self.in_ext_region(burst.address):
            self._ext_burst(burst, size)
        else:
            self.check(False, f"write outside the slots, the ring and the extrinsic region at {burst.address:#x}")

    # Admissible data writes
    @staticmethod
    def sequences(word):
        """Write sequences the specification allows for the word's outcome."""
        first = word.writes[0] if word.writes else list(word.slot)
        if word.outcome in ("soft", "test-pattern"):
            return [[first, list(word.slot)]]
        if word.outcome in ("bypass", "timeout"):
            # the final content is what the hard path wrote; a repeat of it is allowed
            return [[first], [first, first]]
        return [[first]]

    def bypass_allowed(self, word):
        return word.seq in self.bypass_admissible or (self.bypass_by_policy and word.profile.fields.overload == 1)

    def turn_away_allowed(self, word):
        return word.seq in self.turn_away_admissible or self.bypass_by_policy

    def admissible(self, word):
        sequences = self.sequences(word)
        first = sequences[0][0]
        if word.outcome in ("soft", "test-pattern") and (self.bypass_allowed(word)
                                                       or getattr(word, "bus_error_first", False)):
            # bypassed, or a bus error on the hard write before the word reached the soft path
            # (resolved at the record from its path)
            sequences += [[first], [first, first]]
        if ROUTE_BYPASS in self.model.tp_routes(word) and self.bypass_allowed(word):
            # the engine queue was full and the fallback took the word
            sequences.append([first, list(self.model.tp_result(word).slot)])
        if word.outcome == "test-pattern" and word.tp_route == ROUTE_ENGINE_FAILURE and self.turn_away_allowed(word):
            # the fallback queue was full: the engine completes the word as it would without the fallback
            if word.timed_out:
                sequences += [[first], [first, first]]
            else:
                sequences.append([first, list(word.hard[:word.k])])
        return sequences

    def slot_word(self, address, size):
        """Sequence number of the word a data write at ``address`` belongs to, or None.

        The word of a slot is the oldest one without a record: the window keeps the others out.
        """
        if (address - SLOT_BASE) % 256 != 0:
            return None
        index = (address - SLOT_BASE) // 256
        return next((s for s in range(len(self.records), len(self.model.words)) if s % size == index), None)

    def _data_burst(self, burst, size):
        self.check((burst.address - SLOT_BASE) % 256 == 0, f"data burst at {burst.address:#x} not on a slot")
        seq = self.slot_word(burst.address, size)
        if seq is None:
            self.check(False, f"data write at {burst.address:#x} matches no word without a record")
            return
        burst.seq = seq
        self.data_bursts.append(burst)
        word = self.model.words[seq]
        writes = self.writes.setdefault(seq, [])
        writes.append(burst)
        self.check(((seq - burst.cons_at_issue) & 0xFFFFFFFF) < size,
                   f"word {seq}: data write issued with CONS_IDX {burst.cons_at_issue}, outside the window")
        expected = slot_beats(word.slot)
        if burst.length != len(expected):
            self.check(False, f"word {seq}: data burst of {burst.length} beats, expected {len(expected)}")
            return
        for beat, ((_, strobe, _), (_, want_strobe)) in enumerate(zip(burst.beats, expected)):
            self.check(strobe == want_strobe, f"word {seq} beat {beat}: wstrb {strobe:#06x}, expected {want_strobe:#06x}")
        if getattr(word, "slot_unchecked", False) or getattr(word, "flush", None):
            # a flush word is judged at its record, where the outcome is known
            return
        position = len(writes) - 1
        content = burst_message(burst, word.k)
        allowed = [s[position] for s in self.admissible(word) if len(s) > position]
        self.check(bool(allowed), f"word {seq}: data write {position + 1}, outcome {word.outcome} allows fewer")
        if allowed:
            self.check(content in allowed, f"word {seq}: data write {position + 1} holds {bytes(content).hex()}, "
                       f"allowed {[bytes(a).hex() for a in allowed]}")

    def _ext_burst(self, burst, size):
        offset = burst.address - self.ext_base
        index = offset // extrinsic.SLOT_BYTES
        within = offset % extrinsic.SLOT_BYTES
        chunk = within // extrinsic.CHUNK_BYTES
        self.ext_bursts.append(burst)
        self.check(within % extrinsic.CHUNK_BYTES == 0,
                   f"extrinsic burst at {burst.address:#x} not on a chunk of slot {index}")
        seq = next((s for s in range(len(self.records), len(self.model.words)) if s % size == index), None)
        if seq is None:
            self.check(False, f"extrinsic write at {burst.address:#x} matches no word without a record")
            return
        word = self.model.words[seq]
        burst.seq = seq
        burst.chunk = chunk
        self.check(bool(word.profile.ext_en),
                   f"word {seq}: extrinsic write at {burst.address:#x} for profile {word.profile.index} without EXT_EN")
        self.check(((seq - burst.cons_at_issue) & 0xFFFFFFFF) < size,
                   f"word {seq}: extrinsic write issued with CONS_IDX {burst.cons_at_issue}, outside the window")
        expected = extrinsic.bursts(self.ext_base, seq, size, word.profile.n)
        if chunk >= len(expected) or within % extrinsic.CHUNK_BYTES:
            self.check(False, f"word {seq} (n {word.profile.n}): extrinsic burst at {burst.address:#x} "
                       f"outside its {len(expected)} chunks")
            return
        self.ext_writes.setdefault(seq, []).append(burst)
        _, awlen, strobes = expected[chunk]
        self.check(burst.length == awlen + 1,
                   f"word {seq} chunk {chunk}: extrinsic burst of {burst.length} beats, expected {awlen + 1}")
        self.check(burst.length <= extrinsic.CHUNK_BEATS,
                   f"word {seq} chunk {chunk}: awlen {burst.length - 1} over {extrinsic.CHUNK_BEATS - 1}")
        got = [strobe for _, strobe, _ in burst.beats]
        self.check(got == strobes[:len(got)] and len(got) == len(strobes),
                   f"word {seq} chunk {chunk}: wstrb {[hex(v) for v in got]}, expected {[hex(v) for v in strobes]}")

        # into memory, by strobe and only within the beats a chunk may have
        memory = self.ext_memory.setdefault(index, bytearray([EXT_FILL]) * extrinsic.SLOT_BYTES)
        for beat, (data, strobe, _) in enumerate(burst.beats[:len(strobes)]):
            base = within + extrinsic.BEAT_BYTES * beat
            for lane in range(extrinsic.BEAT_BYTES):
                if strobe >> lane & 1:
                    memory[base + lane] = data >> (8 * lane) & 0xFF

    def ext_write_groups(self, seq):
        """The word's extrinsic bursts split into whole writes (chunks 0 to C - 1 in order), or None."""
        word = self.model.words[seq]
        chunks = len(extrinsic.bursts(0, seq, 1, word.profile.n))
        bursts = self.ext_writes.get(seq, [])
        if len(bursts) % chunks or [b.chunk for b in bursts] != list(range(chunks)) * (len(bursts) // chunks):
            return None
        return [bursts[i:i + chunks] for i in range(0, len(bursts), chunks)]

    @staticmethod
    def ext_write_values(bursts, n):
        data = bytearray()
        for burst in bursts:
            for value, strobe, _ in burst.beats:
                data += value.to_bytes(16, "little")
        return extrinsic.slot_values(bytes(data[:8 * n]))

    def _check_ext(self, word, record, issued, size):
        """At the record: the word's extrinsic writes against its outcome, and for EXT_VALID its slot."""
        seq = word.seq
        bursts = self.ext_writes.get(seq, [])
        for burst in bursts:
            self.check(0 <= burst.b_cycle < issued,
                       f"record {seq} issued at cycle {issued} before its extrinsic response ({burst.b_cycle})")
        if not word.profile.ext_en:
            self.check(not bursts, f"word {seq}: {len(bursts)} extrinsic bursts for a profile without EXT_EN")
            return
        n = word.profile.n
        expected = self.model.extrinsic(word, record)
        # ABORTED, poisoned and bus-error words may stop anywhere in their writes
        settled = (record.status != STATUS_ABORTED and not record.flags & (FLAG_POISONED | FLAG_BUS_ERROR)
                   and not getattr(word, "slot_undefined", False) and not getattr(word, "slot_unchecked", False))
        if settled or expected is not None:
            groups = self.ext_write_groups(seq)
            # the hard path writes every word once, an engine again only when it releases OK
            writes = 2 if record.status == STATUS_OK and record.path == PATH_SOFT else 1
            if groups is None or len(groups) != writes:
                self.check(False, f"word {seq} (status {record.status}, path {record.path}): extrinsic chunks "
                           f"{[b.chunk for b in bursts]}, expected {writes} whole writes")
                groups = None
            if groups and writes == 2:
                self.check(max(b.aw_cycle for b in groups[0]) < min(b.aw_cycle for b in groups[1]),
                           f"word {seq}: an engine extrinsic chunk issued before a hard-path chunk")
            if groups and self.check_speculative_ext and settled:
                hard = self.model.hard_extrinsic(word)
                first = self.ext_write_values(groups[0], n)
                self.check(np.array_equal(first, hard), f"word {seq}: hard-path extrinsic write "
                           f"{_ext_mismatch(first, hard)}")
            if groups and expected is not None:
                final = self.ext_write_values(groups[-1], n)
                self.check(np.array_equal(final, expected),
                           f"word {seq}: last extrinsic write {_ext_mismatch(final, expected)}")
        if expected is None:
            return

        # the slot as software reads it
        index = seq % size
        memory = self.ext_memory.get(index, bytearray([EXT_FILL]) * extrinsic.SLOT_BYTES)
        slot = extrinsic.slot_values(bytes(memory[:8 * n]))
        self.check(bytes(memory[:8 * n]) == extrinsic.slot_bytes(expected),
                   f"word {seq}: extrinsic slot {index} {_ext_mismatch(slot, expected)}")
        self.ext_checked += 1
        coverage.sample_ext(word, record, expected)
        coverage.sample_competition(*self.model.extrinsic_competition(word, record))

    def _check_writes(self, word):
        """At the word's record: its data writes match its outcome, in order, and leave the final slot."""
        if getattr(word, "slot_undefined", False):
            return
        bursts = self.writes.get(word.seq, [])
        if not bursts:
            self.check(False, f"record {word.seq} issued without a data write")
        for earlier, later in zip(bursts, bursts[1:]):
            self.check(earlier.aw_cycle < later.aw_cycle,
                       f"word {word.seq}: second data write issued before the first")
        if getattr(word, "slot_unchecked", False):
            return
        contents = [burst_message(b, word.k) for b in bursts]
        self.check(contents in self.sequences(word),
                   f"word {word.seq} ({word.outcome}): {len(contents)} data writes do not match the outcome")
        # the slot's content when the record is issued is the model's final slot
        if contents:
            self.check(contents[-1] == list(word.slot), f"word {word.seq}: slot holds "
                       f"{bytes(contents[-1]).hex()} at its record, expected {bytes(word.slot).hex()}")

    def _record_burst(self, burst, size):
        self.record_bursts.append(burst)
        self.check(burst.length == 1 and burst.beats[0][1] == 0xFFFF,
                   f"record burst at {burst.address:#x}: {burst.length} beats, wstrb {burst.beats[0][1]:#06x}")
        value = burst.beats[0][0]
        record = Record.unpack(value)
        burst.record = record
        seq = len(self.records)
        self.record_cycles[seq] = burst.aw_cycle
        if seq < len(self.model.words):
            word = self.model.words[seq]
            # timing-dependent outcomes, admitted for this word and seen on the bus
            if record.status != STATUS_ABORTED:
                self._reconcile_fallback(word, record)
            if record.path == PATH_BYPASS and word.outcome == "soft" and self.bypass_allowed(word):
                self.model.mark_bypassed(word)
                self.bypassed.append(seq)
            if word.outcome == "timeout":
                self.timed_out.append(seq)
            if record.status != STATUS_ABORTED:
                for name in word.loose_fields:
                    # not fixed by the specification: taken as seen, within range
                    field_value = getattr(record, name)
                    self.check(field_value <= word.profile.max_list,
                               f"record {seq}: timeout with {name} {field_value} over the profile's maximum list size")
                    setattr(word.record, name, field_value)
        self.records.append(record)
        self.check(reserved_bits(value) == 0, f"record {seq}: reserved bits set ({reserved_bits(value):#x})")
        self.check(burst.address == RING_BASE + 16 * (seq % size),
                   f"record {seq} written at {burst.address:#x}, expected entry {seq % size}")
        self.check(((seq - burst.cons_at_issue) & 0xFFFFFFFF) < size,
                   f"record {seq} issued with CONS_IDX {burst.cons_at_issue}, outside the window")
        if seq >= len(self.model.words):
            self.check(False, f"record {record} has no word in the model")
            return
        word = self.model.words[seq]
        expected = word.record
        if (getattr(word, "bus_error_first", False) and word.outcome in ("soft", "test-pattern")
                and record.path == PATH_HARD):
            # the hard write failed before the word reached the soft path: path as reached,
            # one data write, no soft result
            self.model.bus_error_before_soft(word)
            expected = word.record
        if getattr(word, "flush", None):
            expected = FlushModel.expected(word, record)
        ext_valid = int(expected.status == STATUS_OK and bool(word.profile.ext_en))
        if expected.ext_valid != ext_valid:
            self.check(False, f"model record {seq}: ext_valid {expected.ext_valid}, the rule gives {ext_valid}")
            expected = replace(expected, ext_valid=ext_valid)
        word.seen = record
        self.check(record == expected, f"record {seq}: got {record}, expected {expected}")

        # every data write of the word answered before its record is issued
        issued = min(burst.aw_cycle, burst.w_cycles[0])
        for data in self.writes.get(seq, []):
            self.check(0 <= data.b_cycle < issued,
                       f"record {seq} issued at cycle {issued} before its data response ({data.b_cycle})")
        self._check_writes(word)
        self._check_ext(word, expected, issued, size)
        coverage.sample_record(word, record)
        coverage.sample_erasure(word, self.sent_codeword(word))

    def _reconcile_fallback(self, word, record):
        """The fallback's load-dependent outcomes of a word, as its record shows them.

        TP_ROUTE not 0 on a route the word can take means the fallback
        produced the result (route 1 also needs a full engine queue to be
        admitted). TP_ROUTE 0 on a word the model sends to the fallback means
        the fallback queue was full: path bypass for a request of the
        correction stream, or the engine's own FAILED (or timeout) result on
        the engine-failure route. Anything else is left to the record check.
        """
        model = self.model
        routes = model.tp_routes(word)
        if not routes:
            return
        route = record.tp_route
        if route:
            if route not in routes or (route == ROUTE_BYPASS and not self.bypass_allowed(word)):
                return
            if word.outcome != "test-pattern" or word.tp_route != route:
                model.mark_test_pattern(word, route)
            return
        if word.outcome != "test-pattern":
            return
        if record.path == PATH_BYPASS and self.bypass_allowed(word):
            model.mark_turned_away(word, bypass=True)
            self.bypassed.append(word.seq)
        elif (record.path == PATH_SOFT and word.tp_route == ROUTE_ENGINE_FAILURE
              and self.turn_away_allowed(word)):
            model.mark_turned_away(word, bypass=False)

    # Fallback copy memory
    def tp_copy_array(self, bank):
        """Storage array of copy bank ``bank`` of the fallback, one word per stream index."""
        handle = self.dut
        for part in TP_COPY.format(bank=bank).split("."):
            name, _, index = part.partition("[")
            handle = getattr(handle, name)
            if index:
                handle = handle[int(index.rstrip("]"))]
        return handle

    def flip_tp_copy(self, bank, index):
        """Invert the parity bit (the top bit) of stream index ``index`` in copy bank ``bank``. The data bits
        stay, so a read of it returns the data intact with a parity error."""
        array = self.tp_copy_array(bank)
        array[index].value = int(array[index].value) ^ 1 << (len(array[0]) - 1)

    def _response(self, burst):
        record = getattr(burst, "record", None)
        if record is not None and not getattr(burst, "superseded", False):
            self.model.record_answered(record, burst.response == AXI_OKAY)

    # Waiting
    def soft_allowance(self):
        """Cycles a soft engine may work without a port moving: every pass of one escalated word
        up to WATCHDOG, while a word without a record is escalated (its engine's result is the next
        data write)."""
        pending = [w for w in self.model.words[len(self.records):] if w.escalated]
        if not pending:
            return 0
        return max(max(1, w.profile.max_list) for w in pending) * self.watchdog

    def drain_allowance(self):
        """Cycles the soft engines may take for every escalated word without a record, one after another,
        each pass up to WATCHDOG."""
        return sum(max(1, w.profile.max_list) * self.watchdog
                   for w in self.model.words[len(self.records):] if w.escalated)

    def pending_summary(self):
        seq = len(self.records)
        if seq >= len(self.model.words):
            return "no word without a record"
        word = self.model.words[seq]
        fields = word.profile.fields
        return (f"next word {seq}: outcome {word.outcome}, {len(self.writes.get(seq, []))} data writes, "
                f"model {word.record}, profile {fields}")

    async def wait_for(self, condition, what, bound=5000):
        """Wait until condition() holds, failing when no port moves for ``bound`` cycles
        (more while a soft engine may be working)."""
        while not condition():
            await RisingEdge(self.dut.clk)
            if self.cycle - self.monitor.last_progress > bound:
                if self.cycle - self.monitor.last_progress <= bound + self.soft_allowance():
                    continue
                raise CheckError(f"no progress for {self.cycle - self.monitor.last_progress} cycles while waiting "
                                 f"for {what} (records {len(self.records)}, model words {len(self.model.words)}; "
                                 f"{self.pending_summary()})")

    async def consume(self, lag=0):
        """Advance CONS_IDX behind the answered records."""
        answered = sum(1 for b in self.record_bursts
                       if b.b_cycle >= 0 and b.response == AXI_OKAY and not getattr(b, "superseded", False))
        target = max(0, answered - lag)
        if target != self.cons_idx:
            await self.write(CONS_IDX, target)

    async def run_consumer(self, period=16, lag=0):
        while True:
            for _ in range(period):
                await RisingEdge(self.dut.clk)
            if not self.in_reset:
                await self.consume(lag)

    async def drain(self, bound=5000):
        """Wait for every soft beat to be taken and every model word to be answered."""
        await self.wait_for(lambda: self.soft.empty() and not self.soft.active, "the soft input to drain", bound)
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await self.wait_for(lambda: len([b for b in self.record_bursts if b.b_cycle >= 0]) >= len(self.model.words),
                            "every record", bound)

    async def finish(self, stats=True, irq=True, skip_stats=()):
        """Final checks: nothing extra, PROD_IDX, counters and interrupt status against the model."""
        for _ in range(50):
            await RisingEdge(self.dut.clk)
        self.check(len(self.records) == len(self.model.words),
                   f"{len(self.records)} records for {len(self.model.words)} words")
        for word in self.model.words:
            if getattr(word, "slot_undefined", False):
                continue
            count = len(self.writes.get(word.seq, []))
            allowed = {len(s) for s in self.admissible(word)}
            self.check(count in allowed, f"word {word.seq} ({word.outcome}): {count} data writes, "
                       f"allowed {sorted(allowed)}")
        ext_records = sum(1 for record in self.records if record.ext_valid)
        self.check(self.ext_checked >= ext_records,
                   f"{ext_records} records with EXT_VALID, {self.ext_checked} extrinsic slots checked")
        okay = sum(1 for b in self.record_bursts if b.response == AXI_OKAY)
        produced = await self.read(PROD_IDX)
        self.check(produced == okay, f"PROD_IDX {produced}, expected {okay}")
        if stats:
            for name, address in STATISTICS.items():
                if name in skip_stats:
                    continue
                value = await self.read(address)
                self.check(value == self.model.stats[name], f"{name} reads {value}, expected {self.model.stats[name]}")
        if irq:
            status = await self.read(IRQ_STATUS)
            self.check(status == self.model.irq_status,
                       f"IRQ_STATUS {status:#x}, expected {self.model.irq_status:#x}")
        coverage.export()
        if self.errors:
            raise CheckError(f"{len(self.errors)} checks failed, first: {self.errors[0]}")


async def start_bench(dut, **options):
    bench = Bench(dut, **options)
    await bench.start()
    return bench


async def standard_setup(bench, profiles, ring_log2=6, screen=None, consumer=True, enc=False, ext_base=None):
    """Profiles as {index: ProfileFields}, output ring, input enabled, consumer running.

    EXT_BASE is written when ``ext_base`` is given or some profile has EXT_EN.
    """
    if ext_base is None and any(fields.ext_en for fields in profiles.values()):
        ext_base = EXT_BASE
    await bench.setup_output(ring_log2, screen, ext_base)
    for index, fields in profiles.items():
        await bench.program_profile(index, fields)
    if consumer:
        bench.consumer = cocotb.start_soon(bench.run_consumer())
    await bench.enable(soft=True, enc=enc)


def _ext_mismatch(got, expected):
    """First differing (j, b) of two extrinsic arrays, for a message."""
    diff = np.argwhere(np.asarray(got) != np.asarray(expected))
    if not len(diff):
        return "matches"
    j, b = (int(v) for v in diff[0])
    return f"differs in {len(diff)} values, first e({j}, {b}) = {int(got[j][b])}, expected {int(expected[j][b])}"


def random_message(rng, k):
    return [rng.randrange(256) for _ in range(k)]


def word_llrs(profile, codeword, rng, errors=0, strong=20, weak=None, error_magnitude=None):
    """LLRs of a codeword with ``errors`` planted symbol errors; weak errors unless error_magnitude is given."""
    import numpy as np
    generator = np.random.default_rng(rng.randrange(1 << 30))
    llrs = channel.clean_llrs(codeword, strong)
    if weak:
        for position in weak:
            llrs[position] = np.sign(llrs[position]) * 3
    positions = generator.choice(len(codeword), errors, replace=False) if errors else []
    magnitude = 2 if error_magnitude is None else error_magnitude
    return channel.plant_errors(llrs, codeword, positions, generator, magnitude=magnitude)
