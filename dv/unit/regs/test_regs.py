"""Register block: map, access rules, interrupts, statistics and the profile compiler."""

import random
import shutil
import subprocess
import tempfile
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from cbt_ref import (
    IRQ_ALL, IRQ_BITS, RECORD_PULSE_LATENCY, IrqRef, PERASE_MASK, PEXT_MASK, PROF_COMPILING, PROF_INVALID, PROF_VALID, PROFILES,
    PSOFT_MASK, REGISTERS, STAT_BASE, STATISTICS, apb_manual, expected_entry, expected_reject, gen_entry,
    is_primitive, load_profile, pcode_addr, pcode_value, perase_addr, perase_value, pext_addr, pext_value,
    psoft_addr, psoft_value, CLOCK_NS,
    pstate_addr, start_bench,
    PARITY_COUNT_W, PTP_MASK, TP_ETA_MAX, ptp_addr, ptp_value,
    stat_event_bit, stat_event_value, state_entry, table_entry, wait_compile,
)

ROOT = Path(__file__).resolve().parents[3]
COMMIT = REGISTERS["PROFILE_COMMIT"][0]
IRQ_STATUS = REGISTERS["IRQ_STATUS"][0]
IRQ_ENABLE = REGISTERS["IRQ_ENABLE"][0]
IRQ_COAL_COUNT = REGISTERS["IRQ_COAL_COUNT"][0]
IRQ_COAL_TIME = REGISTERS["IRQ_COAL_TIME"][0]
RECORD = 1 << IRQ_BITS["RECORD"]
FAILED = 1 << IRQ_BITS["FAILED"]
COMPILE_LIMIT = 300

PRIMITIVE_SET = [0x1D, 0x2B, 0x63, 0x87, 0xF5, 0x4D, 0xC3]


def init_inputs(dut):
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0
    dut.flush_active.value = 0
    dut.prod_idx.value = 0
    dut.dma_halted.value = 0
    dut.dma_err_seq.value = 0
    dut.input_idle.value = 0
    dut.stat_events_flat.value = 0
    dut.irq_events.value = 0


async def start(dut):
    return await start_bench(dut, init_inputs)


def states(dut):
    return int(dut.prof_state_flat.value)


async def compile_and_measure(bench, p):
    """Commit profile p and count the cycles it spends compiling."""
    dut = bench.dut
    await bench.write(COMMIT, p)
    assert state_entry(states(dut), p) == PROF_COMPILING, "commit did not start a compile"
    cycles = 0
    while state_entry(states(dut), p) == PROF_COMPILING:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        assert cycles <= 2 * COMPILE_LIMIT, "compile never ended"
    await FallingEdge(dut.clk)
    return cycles


async def check_profile(bench, p, poly, fcr, n, k, depth=1, max_list=0, ext_en=0, beta=0,
                        erase_en=0, erase_max=0, tp_eta=0):
    await bench.write(pcode_addr(p), pcode_value(poly, fcr, n, k))
    await bench.write(psoft_addr(p), psoft_value(depth=depth, max_list=max_list, budget=0x155))
    await bench.write(pext_addr(p), pext_value(ext_en, beta))
    await bench.write(perase_addr(p), perase_value(erase_en, erase_max))
    await bench.write(ptp_addr(p), ptp_value(tp_eta))
    cycles = await compile_and_measure(bench, p)
    reason = expected_reject(poly, fcr, n, k, depth, max_list, erase_max, erase_en, tp_eta)
    pstate = await bench.read(pstate_addr(p))
    state = PROF_VALID if reason == 0 else PROF_INVALID
    assert pstate == (reason << 4) | state, \
        f"profile {p} poly {poly:#x} fcr {fcr} n {n} k {k}: PSTATE {pstate:#x}, want reason {reason}"
    assert cycles <= COMPILE_LIMIT, f"compile took {cycles} cycles"
    if reason == 0:
        want = expected_entry(poly, fcr, n, k)
        entry = table_entry(int(bench.dut.prof_table_flat.value), p)
        gen = gen_entry(int(bench.dut.prof_gen_flat.value), p)
        user = {"poly": poly, "fcr": fcr, "n": n, "k": k, "depth": depth, "budget": 0x155,
                "max_list": max_list, "stop_rule": 0, "overload": 0, "ext_en": ext_en, "beta": beta,
                "erase_en": erase_en, "erase_max": erase_max, "tp_eta": tp_eta, "index": p}
        for name, value in user.items():
            assert entry[name] == value, f"profile {p} field {name}: {entry[name]} != {value}"
        for name in ("red", "alpha_fcr", "alpha_1mfcr", "alpha_top", "nk", "t", "roots"):
            assert entry[name] == want[name], f"profile {p} {name}: {entry[name]} != {want[name]}"
        assert gen == want["gen"], f"profile {p} generator {gen} != {want['gen']}"
    return reason, cycles


# Map and access rules

@cocotb.test()
async def test_reset_values(dut):
    bench = await start(dut)
    for name, (addr, _, reset_value, _) in REGISTERS.items():
        value = await bench.read(addr)
        assert value == reset_value, f"{name} resets to {value:#x}, want {reset_value:#x}"
    for index, (name, _) in enumerate(STATISTICS):
        value = await bench.read(STAT_BASE + 4 * index)
        assert value == 0, f"{name} resets to {value:#x}"
    for p in range(PROFILES):
        for addr in (pcode_addr(p), psoft_addr(p), pstate_addr(p), pext_addr(p), perase_addr(p),
                     ptp_addr(p)):
            value = await bench.read(addr)
            assert value == 0, f"profile register {addr:#x} resets to {value:#x}"
    assert states(dut) == 0
    assert int(dut.ctrl_in_en.value) == 0 and int(dut.ctrl_enc_en.value) == 0
    assert int(dut.screen_thr.value) == 0x18
    assert int(dut.watchdog.value) == 0x4000
    assert int(dut.comb_timeout.value) == 0x10000
    assert int(dut.ring_log2.value) == 6
    assert int(dut.slot_base.value) == 0 and int(dut.ring_base.value) == 0
    assert int(dut.ext_base.value) == 0
    assert int(dut.cons_idx.value) == 0
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_read_write(dut):
    bench = await start(dut)
    rng = random.Random(11)
    for name, (addr, access, reset_value, mask) in REGISTERS.items():
        if access != "RW":
            continue
        patterns = [0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A] + \
            [rng.getrandbits(32) for _ in range(4)]
        for pattern in patterns:
            if name == "RING_LOG2":
                pattern = (pattern & ~0x1F) | rng.randint(6, 16)
            await bench.write(addr, pattern)
            value = await bench.read(addr)
            assert value == pattern & mask, f"{name}: wrote {pattern:#x}, read {value:#x}"
    # Outputs follow the registers
    await bench.write(REGISTERS["SLOT_BASE_LO"][0], 0x12345678)
    await bench.write(REGISTERS["SLOT_BASE_HI"][0], 0x9ABCDEF0)
    await bench.write(REGISTERS["RING_BASE_LO"][0], 0x0FEDCBA9)
    await bench.write(REGISTERS["RING_BASE_HI"][0], 0x87654321)
    await bench.write(REGISTERS["EXT_BASE_LO"][0], 0x2468ACE1)
    await bench.write(REGISTERS["EXT_BASE_HI"][0], 0x13579BDF)
    await bench.write(REGISTERS["RING_LOG2"][0], 16)
    await bench.write(REGISTERS["CONS_IDX"][0], 0xDEADBEEF)
    await bench.write(REGISTERS["SCREEN_THR"][0], 0x7F)
    await bench.write(REGISTERS["WATCHDOG"][0], 0x123456)
    await bench.write(REGISTERS["COMB_TIMEOUT"][0], 0xABCDEF)
    await bench.write(REGISTERS["CTRL"][0], 0x3)
    assert int(dut.slot_base.value) == 0x9ABCDEF0_12345600
    assert int(dut.ring_base.value) == 0x87654321_0FEDCBA0
    assert int(dut.ext_base.value) == 0x13579BDF_2468A000
    assert int(dut.ring_log2.value) == 16
    assert int(dut.cons_idx.value) == 0xDEADBEEF
    assert int(dut.screen_thr.value) == 0x7F
    assert int(dut.watchdog.value) == 0x123456
    assert int(dut.comb_timeout.value) == 0xABCDEF
    assert int(dut.ctrl_in_en.value) == 1 and int(dut.ctrl_enc_en.value) == 1
    await bench.write(REGISTERS["CTRL"][0], 0x2)
    assert int(dut.ctrl_in_en.value) == 0 and int(dut.ctrl_enc_en.value) == 1
    # Profile staging registers
    pext_patterns = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00007F01, 0xFFFF80FE]
    perase_patterns = [0xFFFFFFFF, 0x00003F01, 0x5A5A5A5A, 0xA5A5A5A5, 0xFFFFC0FE, 0x00001E00]
    ptp_patterns = [0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0xFFFFFFF8, 0x00000003, 0x00000004, 0x00000007]
    for p in range(PROFILES):
        await bench.write(pcode_addr(p), 0x01020304 * (p + 1) & 0xFFFFFFFF)
        await bench.write(psoft_addr(p), 0xFFFFFFFF if p % 2 else 0x5A5A5A5A)
        await bench.write(pext_addr(p), pext_patterns[p % len(pext_patterns)])
        await bench.write(perase_addr(p), perase_patterns[p % len(perase_patterns)])
        await bench.write(ptp_addr(p), ptp_patterns[p % len(ptp_patterns)])
    for p in range(PROFILES):
        assert await bench.read(pcode_addr(p)) == 0x01020304 * (p + 1) & 0xFFFFFFFF
        assert await bench.read(psoft_addr(p)) == (0xFFFFFFFF if p % 2 else 0x5A5A5A5A) & PSOFT_MASK
        value = await bench.read(pext_addr(p))
        want = pext_patterns[p % len(pext_patterns)] & PEXT_MASK
        assert value == want, f"PEXT {p} reads {value:#x}, want {want:#x}"
        value = await bench.read(perase_addr(p))
        want = perase_patterns[p % len(perase_patterns)] & PERASE_MASK
        assert value == want, f"PERASE {p} reads {value:#x}, want {want:#x}"
        value = await bench.read(ptp_addr(p))
        want = ptp_patterns[p % len(ptp_patterns)] & PTP_MASK
        assert value == want, f"PTP {p} reads {value:#x}, want {want:#x}"


@cocotb.test()
async def test_read_only_inputs(dut):
    bench = await start(dut)
    status_inputs = {"flush_active": 0x1, "dma_halted": 0x2, "input_idle": 0x8}
    for signal, bit in status_inputs.items():
        getattr(dut, signal).value = 1
        await ClockCycles(dut.clk, 1)
        assert await bench.read(REGISTERS["STATUS"][0]) == bit, signal
        getattr(dut, signal).value = 0
    dut.prod_idx.value = 0x87654321
    dut.dma_err_seq.value = 0x13579BDF
    for name, addr in (("PROD_IDX", 0x044), ("DMA_ERR_SEQ", 0x04C)):
        before = await bench.read(addr)
        await bench.write(addr, 0x11111111)
        assert await bench.read(addr) == before, f"{name} took a write"
    assert await bench.read(0x044) == 0x87654321
    assert await bench.read(0x04C) == 0x13579BDF
    for name in ("ID", "STATUS"):
        addr = REGISTERS[name][0]
        before = await bench.read(addr)
        await bench.write(addr, 0xFFFFFFFF)
        assert await bench.read(addr) == before, f"{name} took a write"
    await bench.write(pstate_addr(3), 0xFFFFFFFF)
    assert await bench.read(pstate_addr(3)) == 0
    for index in range(len(STATISTICS)):
        await bench.write(STAT_BASE + 4 * index, 0xFFFFFFFF)
        assert await bench.read(STAT_BASE + 4 * index) == 0


@cocotb.test()
async def test_flush_start(dut):
    bench = await start(dut)
    ctrl = REGISTERS["CTRL"][0]
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.ctrl_flush_start.value):
                pulses.append(1)

    watcher = cocotb.start_soon(watch())
    await bench.write(ctrl, 0x10)
    await ClockCycles(dut.clk, 4)
    assert len(pulses) == 1, f"{len(pulses)} flush pulses for one write"
    assert await bench.read(ctrl) == 0x00, "FLUSH reads 1 without a flush running"
    dut.flush_active.value = 1
    await bench.write(ctrl, 0x11)
    await ClockCycles(dut.clk, 4)
    assert len(pulses) == 1, "a write during a flush started another"
    assert await bench.read(ctrl) == 0x11
    dut.flush_active.value = 0
    await bench.write(ctrl, 0x01)
    await ClockCycles(dut.clk, 4)
    assert len(pulses) == 1, "writing 0 to FLUSH started a flush"
    watcher.cancel()


@cocotb.test()
async def test_flush_start_after_reset(dut):
    bench = await start(dut)
    ctrl = REGISTERS["CTRL"][0]
    starts = []

    # CTRL resets to 0, so nothing may start a flush before software writes FLUSH
    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            starts.append((int(dut.rst_n.value), int(dut.ctrl_flush_start.value)))

    watcher = cocotb.start_soon(watch())
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.ctrl_flush_start.value) == 0, "flush start is set during reset"
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    in_reset = [value for level, value in starts if level == 0]
    after = [value for level, value in starts if level == 1]
    assert len(in_reset) >= 3 and len(after) >= 8
    assert not any(in_reset), f"flush start during reset: {in_reset}"
    assert not any(after), f"flush start after reset without a write: {after}"

    starts.clear()
    assert await bench.read(ctrl) == 0x00, "CTRL.FLUSH reads 1 after reset"
    await bench.write(ctrl, 0x10)
    await ClockCycles(dut.clk, 4)
    count = sum(value for _, value in starts)
    assert count == 1, f"{count} flush starts for one write"
    watcher.cancel()


@cocotb.test()
async def test_slave_errors(dut):
    bench = await start(dut)
    unmapped = [0x01C, 0x058, 0x060, 0x078, 0x0F4, 0x0F8, 0x0FC, 0x100, 0x200, 0x3FC,
                0x418, 0x41C, 0x438, 0x43C, 0x5F8, 0x5FC, 0x600, 0x7E0, 0x800, 0xFFC]
    for addr in unmapped:
        assert await bench.read(addr, error=True) == 0, f"unmapped {addr:#x} read data"
        await bench.write(addr, 0xFFFFFFFF, error=True)
    # Partial strobes change nothing
    for name in ("SCREEN_THR", "CONS_IDX", "IRQ_ENABLE", "IRQ_COAL_COUNT", "IRQ_COAL_TIME",
                 "SLOT_BASE_HI", "EXT_BASE_LO", "EXT_BASE_HI"):
        addr, _, reset_value, _ = REGISTERS[name]
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            await bench.write(addr, 0xFFFFFFFF, strb=strobe, error=True)
        assert await bench.read(addr) == reset_value, f"{name} changed on a partial write"
    await bench.write(pcode_addr(2), 0xFFFFFFFF, strb=0x3, error=True)
    assert await bench.read(pcode_addr(2)) == 0
    for strobe in (0x0, 0x1, 0x3, 0xD):
        await bench.write(pext_addr(6), 0xFFFFFFFF, strb=strobe, error=True)
    assert await bench.read(pext_addr(6)) == 0, "PEXT changed on a partial write"
    for strobe in (0x0, 0x1, 0x2, 0xD):
        await bench.write(perase_addr(6), 0xFFFFFFFF, strb=strobe, error=True)
    assert await bench.read(perase_addr(6)) == 0, "PERASE changed on a partial write"
    for strobe in (0x0, 0x1, 0x7, 0xE):
        await bench.write(ptp_addr(6), 0xFFFFFFFF, strb=strobe, error=True)
    assert await bench.read(ptp_addr(6)) == 0, "PTP changed on a partial write"
    await bench.write(COMMIT, 1, strb=0x1, error=True)
    assert await bench.read(COMMIT) == 0, "a partial write committed a profile"
    await bench.write(REGISTERS["ID"][0], 0, strb=0x1, error=True)
    # RING_LOG2 outside 6..16
    ring = REGISTERS["RING_LOG2"][0]
    for value in (0, 1, 5, 17, 20, 31):
        await bench.write(ring, value, error=True)
        assert await bench.read(ring) == 6, f"RING_LOG2 took {value}"
    for value in (6, 11, 16):
        await bench.write(ring, value)
        assert await bench.read(ring) == value


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    bench = await start(dut)
    await bench.write(REGISTERS["CONS_IDX"][0], 0x1234)
    # Reset in the middle of idle time, then start an access in the first cycle after release
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 0 and int(dut.pslverr.value) == 0 and int(dut.irq.value) == 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    rdata, error, waits = await apb_manual(dut, REGISTERS["ID"][0])
    assert rdata == 0x43520100 and not error, f"first read gave {rdata:#x}, error {error}"
    dut._log.info("read in the first cycle after reset took %d wait states", waits)
    assert await bench.read(REGISTERS["CONS_IDX"][0]) == 0, "CONS_IDX survived the reset"

    # A write in the first cycle
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    _, error, _ = await apb_manual(dut, REGISTERS["CONS_IDX"][0], write=True, data=0xCAFE)
    assert not error
    rdata, error, waits = await apb_manual(dut, REGISTERS["CONS_IDX"][0])
    assert rdata == 0xCAFE and not error and waits == 0


@cocotb.test()
async def test_extrinsic_registers(dut):
    bench = await start(dut)
    ext_lo = REGISTERS["EXT_BASE_LO"][0]
    ext_hi = REGISTERS["EXT_BASE_HI"][0]

    # Low 12 bits of EXT_BASE_LO read 0 and take writes without an error
    await bench.write(ext_hi, 0x0000_0001)
    await bench.write(ext_lo, 0x7654_3FFF)
    assert await bench.read(ext_lo) == 0x7654_3000
    assert int(dut.ext_base.value) == 0x1_7654_3000
    await bench.write(ext_lo, 0x0000_0FFF)
    assert await bench.read(ext_lo) == 0
    assert int(dut.ext_base.value) == 0x1_0000_0000
    for bit in range(32):
        await bench.write(ext_lo, 1 << bit)
        value = await bench.read(ext_lo)
        want = (1 << bit) & 0xFFFFF000
        assert value == want, f"EXT_BASE_LO bit {bit}: read {value:#x}"
        assert int(dut.ext_base.value) == 1 << 32 | want, f"ext_base after bit {bit}"
    for bit in range(32):
        await bench.write(ext_hi, 1 << bit)
        assert await bench.read(ext_hi) == 1 << bit
        assert int(dut.ext_base.value) == (1 << bit) << 32 | 1 << 31

    # PEXT fields, bit by bit, and no overlap with PCODE or PSOFT of the same profile
    for bit in range(32):
        await bench.write(pext_addr(9), 1 << bit)
        value = await bench.read(pext_addr(9))
        assert value == (1 << bit) & PEXT_MASK, f"PEXT bit {bit}: read {value:#x}"
    await bench.write(pext_addr(9), 0)
    await bench.write(pcode_addr(9), 0xFFFFFFFF)
    await bench.write(psoft_addr(9), 0xFFFFFFFF)
    assert await bench.read(pext_addr(9)) == 0, "a PCODE or PSOFT write reached PEXT"
    await bench.write(pext_addr(9), 0xFFFFFFFF)
    await bench.write(pcode_addr(9), 0)
    await bench.write(psoft_addr(9), 0)
    assert await bench.read(pext_addr(9)) == PEXT_MASK, "a PCODE or PSOFT write cleared PEXT"
    await bench.write(pext_addr(9), 0)
    assert await bench.read(pcode_addr(9)) == 0 and await bench.read(psoft_addr(9)) == 0, \
        "a PEXT write reached PCODE or PSOFT"
    for p in range(PROFILES):
        if p != 9:
            assert await bench.read(pext_addr(p)) == 0, f"a write to profile 9 reached PEXT {p}"


# Interrupts

async def pulse_in_access(dut, signal, value):
    """Drive signal for exactly the access cycle of the next APB write."""
    while True:
        await FallingEdge(dut.clk)
        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value):
            break
    signal.value = value
    await RisingEdge(dut.clk)
    signal.value = 0


async def pulse(dut, signal, value):
    await FallingEdge(dut.clk)
    signal.value = value
    await FallingEdge(dut.clk)
    signal.value = 0


@cocotb.test()
async def test_irq_status(dut):
    bench = await start(dut)
    for name, bit in IRQ_BITS.items():
        await pulse(dut, dut.irq_events, 1 << bit)
        if name == "RECORD":
            await ClockCycles(dut.clk, RECORD_PULSE_LATENCY)
        assert await bench.read(IRQ_STATUS) == 1 << bit, f"{name} not set"
        assert int(dut.irq.value) == 0, "irq without enable"
        await bench.write(IRQ_STATUS, 0)
        assert await bench.read(IRQ_STATUS) == 1 << bit, "writing 0 cleared"
        await bench.write(IRQ_STATUS, ~(1 << bit) & 0xFFFFFFFF)
        assert await bench.read(IRQ_STATUS) == 1 << bit, "clearing other bits cleared this one"
        await bench.write(IRQ_STATUS, 1 << bit)
        assert await bench.read(IRQ_STATUS) == 0, f"{name} not cleared"
    # Set wins over clear in the same cycle, RECORD in test_record_clear_same_cycle
    await pulse(dut, dut.irq_events, 0x7F)
    await ClockCycles(dut.clk, RECORD_PULSE_LATENCY)
    clear = cocotb.start_soon(pulse_in_access(dut, dut.irq_events, 0x06))
    await bench.write(IRQ_STATUS, 0x7F)
    await clear
    assert await bench.read(IRQ_STATUS) == 0x06, "clear won over a new event"
    await bench.write(IRQ_STATUS, 0x7F)
    assert await bench.read(IRQ_STATUS) == 0


@cocotb.test()
async def test_irq_line(dut):
    bench = await start(dut)
    rng = random.Random(5)
    for _ in range(40):
        enable = rng.getrandbits(7)
        events = rng.getrandbits(7)
        await bench.write(IRQ_ENABLE, enable)
        await pulse(dut, dut.irq_events, events)
        await FallingEdge(dut.clk)
        status = await bench.read(IRQ_STATUS)
        assert status == events
        assert int(dut.irq.value) == int(bool(status & enable)), \
            f"irq {int(dut.irq.value)} with status {status:#x} enable {enable:#x}"
        # Enabling or disabling alone moves the line
        await bench.write(IRQ_ENABLE, 0)
        assert int(dut.irq.value) == 0
        await bench.write(IRQ_ENABLE, 0x7F)
        assert int(dut.irq.value) == int(bool(status))
        await bench.write(IRQ_STATUS, 0x7F)
        assert int(dut.irq.value) == 0, "irq stayed high after clearing"


# Interrupt coalescing
# These tests step the block one edge at a time against IrqRef. APB accesses
# are driven by hand so that every write lands on a known edge.

class CycleBench:
    """Drives irq_events and APB edge by edge and checks irq after every edge."""

    def __init__(self, dut, ref=None):
        self.dut = dut
        self.ref = ref if ref is not None else IrqRef()
        self.writes = []
        self.phase = None
        self.current = None
        self.reads = []
        self.irq_rises = []
        self.last_irq = 0
        self.edges = 0

    def write(self, address, data):
        self.writes.append((address, data))

    @property
    def idle(self):
        return not self.writes and self.phase is None

    async def tick(self, events=0):
        """One edge. Called after a falling edge, returns after the next one."""
        dut = self.dut
        write = None
        if self.phase == "setup":
            dut.penable.value = 1
            self.phase = "access"
            write = self.current
        elif self.writes:
            self.current = self.writes.pop(0)
            address, data = self.current
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = 1
            dut.paddr.value = address
            dut.pwdata.value = data
            dut.pstrb.value = 0xF
            self.phase = "setup"
        dut.irq_events.value = events
        await RisingEdge(dut.clk)
        self.edges += 1
        self.ref.step(events, write)
        await ReadOnly()
        irq = int(dut.irq.value)
        assert irq == self.ref.irq, \
            f"edge {self.ref.edge}: irq {irq}, reference {self.ref.irq} (status {self.ref.status:#x}, " \
            f"enable {self.ref.enable:#x}, pending {self.ref.pending})"
        if irq and not self.last_irq:
            self.irq_rises.append(self.ref.edge)
        self.last_irq = irq
        if write is not None:
            assert not int(dut.pslverr.value), f"write {write} answered pslverr"
        await FallingEdge(dut.clk)
        if self.phase == "access":
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
            self.phase = None
        dut.irq_events.value = 0

    async def ticks(self, count, events=0):
        for _ in range(count):
            await self.tick(events)

    async def settle(self):
        """Finish the queued writes."""
        while not self.idle:
            await self.tick()

    async def setup(self, enable=RECORD, count=1, time=0):
        for address, data in ((IRQ_ENABLE, enable), (IRQ_COAL_COUNT, count), (IRQ_COAL_TIME, time),
                              (IRQ_STATUS, IRQ_ALL)):
            self.write(address, data)
        await self.settle()

    async def clear_record(self):
        self.write(IRQ_STATUS, RECORD)
        await self.settle()

    async def drain(self):
        """Empty the count through an event at count 1 and clear RECORD."""
        self.write(IRQ_COAL_COUNT, 1)
        await self.settle()
        await self.ticks(RECORD_PULSE_LATENCY + 2)
        assert self.ref.pending == 0
        await self.clear_record()

    async def reset(self, cycles=3):
        dut = self.dut
        assert self.idle
        dut.rst_n.value = 0
        await ReadOnly()
        assert int(dut.irq.value) == 0, "irq high in reset"
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.ref.reset()
        self.last_irq = 0
        await self.ticks(2)


async def cycle_bench(dut):
    await start(dut)
    bench = CycleBench(dut)
    return bench


async def record_rise(bench, events, bound=100):
    """Edges from the edge that samples a RECORD pulse to the rise of irq."""
    before = len(bench.irq_rises)
    await bench.tick(events)
    pulse_edge = bench.ref.edge
    for _ in range(bound):
        if len(bench.irq_rises) > before:
            return bench.irq_rises[-1] - pulse_edge
        await bench.tick()
    raise AssertionError(f"no irq within {bound} edges of the pulse")


@cocotb.test()
async def test_record_latency(dut):
    """Reset values: every record raises RECORD two edges after its pulse, FAILED at the pulse edge."""
    bench = await cycle_bench(dut)
    await bench.setup()
    latencies = []
    for gap in (0, 1, 2, 5):
        latencies.append(await record_rise(bench, RECORD))
        await bench.clear_record()
        await bench.ticks(gap)
    dut._log.info("RECORD pulse to irq: %s edges", latencies)
    assert latencies == [RECORD_PULSE_LATENCY] * 4
    # FAILED is never coalesced, even with a large count and time
    await bench.setup(enable=FAILED, count=50, time=1000)
    latency = await record_rise(bench, RECORD | FAILED)
    assert latency == 0, f"FAILED took {latency} edges"
    assert bench.ref.pending == 1


@cocotb.test()
async def test_record_back_to_back(dut):
    """One record every cycle at count 1 makes one event per record, with no record lost."""
    bench = await cycle_bench(dut)
    await bench.setup()
    await bench.ticks(40, RECORD)
    await bench.ticks(4)
    assert bench.ref.events == 40
    # Count 3: one event per three records
    await bench.setup(count=3)
    before = bench.ref.events
    await bench.ticks(30, RECORD)
    await bench.ticks(4)
    assert bench.ref.events - before == 10


@cocotb.test()
async def test_record_threshold(dut):
    """RECORD waits for IRQ_COAL_COUNT records, 0 acts as 1, and the count restarts after each event."""
    bench = await cycle_bench(dut)
    rng = random.Random(21)
    for count in (2, 3, 7, 16, 0xFFFF):
        await bench.setup(count=count)
        shown = 16 if count > 1000 else count
        for _ in range(count - 1 if count <= 1000 else 0):
            await bench.ticks(rng.randrange(0, 4))
            await bench.tick(RECORD)
        if count > 1000:
            # 65,534 records back to back, then the last one
            await bench.ticks(count - 1, RECORD)
        await bench.ticks(5)
        assert not bench.last_irq, f"RECORD after {count - 1} of {count} records"
        latency = await record_rise(bench, RECORD)
        assert latency == RECORD_PULSE_LATENCY, f"count {count}: {latency} edges"
        assert bench.ref.pending == 0
        dut._log.info("count %d: event on record %d", count, shown if count <= 1000 else count)
    # 0 acts as 1
    await bench.setup(count=0)
    assert await record_rise(bench, RECORD) == RECORD_PULSE_LATENCY


@cocotb.test()
async def test_record_time(dut):
    """RECORD comes IRQ_COAL_TIME cycles after the oldest record of the count, not the newest."""
    bench = await cycle_bench(dut)
    for time in (1, 2, 3, 10, 257):
        await bench.drain()
        await bench.setup(count=1000, time=time)
        await bench.tick(RECORD)
        oldest = bench.ref.edge
        # Later records do not move the deadline
        while bench.ref.edge < oldest + time + RECORD_PULSE_LATENCY and not bench.last_irq:
            await bench.tick(RECORD if bench.ref.edge % 3 == 0 else 0)
        await bench.ticks(2)
        assert bench.irq_rises and bench.irq_rises[-1] == oldest + time + RECORD_PULSE_LATENCY, \
            f"time {time}: oldest at {oldest}, irq rose at {bench.irq_rises[-1:]}"
        await bench.clear_record()
    # Time 0 is off: the count alone decides
    await bench.drain()
    await bench.setup(count=2, time=0)
    await bench.tick(RECORD)
    await bench.ticks(500)
    assert not bench.last_irq, "RECORD with IRQ_COAL_TIME 0"
    assert await record_rise(bench, RECORD) == RECORD_PULSE_LATENCY


@cocotb.test()
async def test_record_count_and_time(dut):
    """Both rules met in the same cycle make one event, and a record in the event's cycle starts a new count."""
    bench = await cycle_bench(dut)
    time, count = 6, 4
    await bench.setup(count=count, time=time)
    # Records at offsets 0, 2, 4 and 6 from the oldest: the fourth completes the
    # count in the same cycle as the time rule fires.
    start = bench.ref.edge + 1
    for offset in range(time + 1):
        await bench.tick(RECORD if offset % 2 == 0 else 0)
    assert bench.ref.edge == start + time
    events = bench.ref.events
    await bench.ticks(RECORD_PULSE_LATENCY + 2)
    assert bench.ref.events == events + 1, "both rules together did not make exactly one event"
    assert bench.irq_rises[-1] == start + time + RECORD_PULSE_LATENCY
    assert bench.ref.pending == 0
    await bench.clear_record()
    # A record sampled at the edge that ends the event's cycle belongs to the
    # next count and starts its own time
    await bench.ticks(count, RECORD)
    await bench.tick(RECORD)
    carried = bench.ref.edge
    assert bench.ref.pending == 1, "the record in the event cycle was not carried over"
    await bench.ticks(1)
    assert bench.irq_rises[-1] == carried + 1, "no event for the count of four"
    await bench.clear_record()
    assert not bench.last_irq
    await bench.ticks(time + RECORD_PULSE_LATENCY)
    assert bench.irq_rises[-1] == carried + time + RECORD_PULSE_LATENCY, \
        f"carried record at edge {carried}, irq rose at {bench.irq_rises[-1]}"


@cocotb.test()
async def test_record_lowered(dut):
    """Lowering either register below what is pending makes the event at once."""
    bench = await cycle_bench(dut)
    await bench.setup(count=100, time=0)
    await bench.ticks(5, RECORD)
    await bench.ticks(20)
    assert not bench.last_irq
    bench.write(IRQ_COAL_COUNT, 3)
    await bench.settle()
    write_edge = bench.ref.edge
    await bench.ticks(4)
    assert bench.irq_rises[-1] == write_edge + RECORD_PULSE_LATENCY, \
        f"count lowered at edge {write_edge}, irq rose at {bench.irq_rises[-1]}"
    await bench.clear_record()
    # The oldest record is 200 edges old when the time is set to 50
    await bench.tick(RECORD)
    await bench.ticks(200)
    assert not bench.last_irq
    bench.write(IRQ_COAL_TIME, 50)
    await bench.settle()
    write_edge = bench.ref.edge
    await bench.ticks(4)
    assert bench.irq_rises[-1] == write_edge + RECORD_PULSE_LATENCY
    await bench.clear_record()
    # Raising the count keeps the records already counted
    await bench.setup(count=4, time=0)
    await bench.ticks(3, RECORD)
    bench.write(IRQ_COAL_COUNT, 6)
    await bench.settle()
    await bench.ticks(2, RECORD)
    await bench.ticks(4)
    assert not bench.last_irq, "RECORD at 5 records with the count raised to 6"
    assert await record_rise(bench, RECORD) == RECORD_PULSE_LATENCY


@cocotb.test()
async def test_record_clear_same_cycle(dut):
    """A clear of RECORD at the edge that sets it leaves it set; one edge later clears it."""
    bench = await cycle_bench(dut)
    outcomes = {}
    for offset in range(-3, 4):
        await bench.setup()
        pulse_edge = bench.ref.edge + 5
        set_edge = pulse_edge + RECORD_PULSE_LATENCY
        clear_edge = set_edge + offset
        # A write queued before a tick has its setup at that edge and its access at the next
        while bench.ref.edge < clear_edge + 6:
            if bench.ref.edge + 2 == clear_edge:
                bench.write(IRQ_STATUS, RECORD)
            await bench.tick(RECORD if bench.ref.edge + 1 == pulse_edge else 0)
        assert bench.irq_rises[-1] == set_edge
        outcomes[offset] = bench.last_irq
    dut._log.info("RECORD after a clear at offsets from the set edge: %s", outcomes)
    assert outcomes == {-3: 1, -2: 1, -1: 1, 0: 1, 1: 0, 2: 0, 3: 0}, outcomes


@cocotb.test()
async def test_record_reset_with_pending(dut):
    """A reset empties the count and the age of the oldest record."""
    bench = await cycle_bench(dut)
    await bench.setup(count=4, time=30)
    await bench.ticks(3, RECORD)
    await bench.ticks(5)
    await bench.reset()
    # Reset values again: count 1, time 0
    assert bench.ref.pending == 0
    await bench.setup(count=4, time=30)
    await bench.ticks(40)
    assert not bench.last_irq, "records from before the reset raised RECORD"
    await bench.ticks(3, RECORD)
    await bench.ticks(10)
    assert not bench.last_irq, "records from before the reset were still counted"
    await bench.tick(RECORD)
    await bench.ticks(RECORD_PULSE_LATENCY + 1)
    assert bench.last_irq
    # A reset between the record and its event drops the event
    await bench.setup(count=1)
    await bench.tick(RECORD)
    await bench.reset(cycles=1)
    await bench.ticks(5)
    assert not bench.last_irq


@cocotb.test()
async def test_record_random(dut):
    """Random records, other events, register writes, clears and resets against IrqRef, edge by edge."""
    bench = await cycle_bench(dut)
    rng = random.Random(33)
    count_values = [0, 1, 2, 3, 5, 8, 40, 0xFFFF]
    time_values = [0, 0, 1, 2, 7, 30, 200, 0xFFFFFF]
    for round_index in range(12):
        await bench.setup(enable=rng.choice([RECORD, RECORD | FAILED, IRQ_ALL]),
                          count=rng.choice(count_values), time=rng.choice(time_values))
        density = rng.choice([0.05, 0.3, 0.9])
        for _ in range(1500):
            if bench.idle and rng.random() < 0.03:
                choice = rng.random()
                if choice < 0.3:
                    bench.write(IRQ_COAL_COUNT, rng.choice(count_values) | rng.getrandbits(32) & 0xFFFF0000)
                elif choice < 0.55:
                    bench.write(IRQ_COAL_TIME, rng.choice(time_values) | rng.getrandbits(32) & 0xFF000000)
                elif choice < 0.9:
                    bench.write(IRQ_STATUS, rng.choice([RECORD, IRQ_ALL, FAILED, rng.getrandbits(32)]))
                else:
                    bench.write(IRQ_ENABLE, rng.getrandbits(7))
            events = RECORD if rng.random() < density else 0
            if rng.random() < 0.05:
                events |= rng.getrandbits(7) & ~RECORD
            await bench.tick(events)
        await bench.settle()
        if round_index % 4 == 3:
            await bench.reset()
    dut._log.info("%d RECORD events over %d edges", bench.ref.events, bench.edges)
    assert bench.ref.events > 100


# Statistics

@cocotb.test()
async def test_statistics(dut):
    bench = await start(dut)
    rng = random.Random(7)
    expected = [0] * len(STATISTICS)
    width = len(STATISTICS)
    for _ in range(300):
        events = rng.getrandbits(width) & rng.getrandbits(width)
        value = 0
        for index, (_, field) in enumerate(STATISTICS):
            if events >> index & 1:
                value |= 1 << stat_event_bit(field)
                expected[index] += 1
        await FallingEdge(dut.clk)
        dut.stat_events_flat.value = value
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = 0
    for index, (name, _) in enumerate(STATISTICS):
        value = await bench.read(STAT_BASE + 4 * index)
        assert value == expected[index], f"{name} reads {value}, want {expected[index]}"
    # STAT_CLEAR needs bit 0
    await bench.write(REGISTERS["STAT_CLEAR"][0], 0xFFFFFFFE)
    assert await bench.read(STAT_BASE) == expected[0], "STAT_CLEAR without bit 0 cleared"
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    for index, (name, _) in enumerate(STATISTICS):
        assert await bench.read(STAT_BASE + 4 * index) == 0, f"{name} not cleared"
    # Clear wins over an event in the same cycle
    every_event = stat_event_value({field: 1 for _, field in STATISTICS})
    clear = cocotb.start_soon(pulse_in_access(dut, dut.stat_events_flat, every_event))
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    await clear
    for index, (name, _) in enumerate(STATISTICS):
        assert await bench.read(STAT_BASE + 4 * index) == 0, f"{name} kept a same-cycle event"


async def rising_edges(dut, count):
    """count rising edges from a falling edge, without a Python wake-up on each of them"""
    await Timer((count - 1) * CLOCK_NS, unit="ns")
    await RisingEdge(dut.clk)


@cocotb.test()
async def test_statistics_carry(dut):
    """Count past the 16-bit boundary of the split counters with one event every cycle."""
    bench = await start(dut)
    count = 70000
    field = STATISTICS[10][1]
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = 1 << stat_event_bit(field)
    await rising_edges(dut, count)
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = 0
    assert await bench.read(STAT_BASE + 4 * 10) == count
    # Reads at a fixed spacing while the count passes 0xFFFF -> 0x10000
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    dut.stat_events_flat.value = 1 << stat_event_bit(field)
    await rising_edges(dut, 0xFFE0)
    values = [await bench.read(STAT_BASE + 4 * 10) for _ in range(30)]
    dut.stat_events_flat.value = 0
    steps = {later - earlier for earlier, later in zip(values, values[1:])}
    assert len(steps) == 1 and steps.pop() > 0, f"uneven counting across the carry: {values}"
    assert values[0] < 0x10000 < values[-1]


@cocotb.test()
async def test_statistics_parity_count(dut):
    """PARITY_ERRORS adds every parity error of a cycle, past the 16-bit boundary of its halves,
    while the other counters still count one per pulse."""
    bench = await start(dut)
    rng = random.Random(11)
    parity = next(i for i, (name, _) in enumerate(STATISTICS) if name == "PARITY_ERRORS")
    ok = next(i for i, (name, _) in enumerate(STATISTICS) if name == "WORDS_OK")
    max_count = (1 << PARITY_COUNT_W) - 1

    async def drive(cycles, counts):
        total = pulses = 0
        for _ in range(cycles):
            count = counts()
            pulse_ok = rng.getrandbits(1)
            await FallingEdge(dut.clk)
            dut.stat_events_flat.value = stat_event_value({"parity_errors": count,
                                                           "word_ok": pulse_ok})
            total += count
            pulses += pulse_ok
        await FallingEdge(dut.clk)
        dut.stat_events_flat.value = 0
        return total, pulses

    # Small counts, every value of the field
    total, pulses = await drive(200, lambda: rng.randrange(max_count + 1))
    assert await bench.read(STAT_BASE + 4 * parity) == total
    assert await bench.read(STAT_BASE + 4 * ok) == pulses

    # Large steps across 0xFFFF and on to the next boundary of the low bits
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    total, _ = await drive(3000, lambda: rng.choice((max_count, max_count - 1, 17, 25)))
    assert total > 0x10000
    assert await bench.read(STAT_BASE + 4 * parity) == total

    # Every step size from just below the boundary
    for step in range(1, max_count + 1):
        await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
        below = 0x10000 - rng.randrange(1, step + 1)
        first, _ = await drive(below // max_count, lambda: max_count)
        rest, _ = await drive(1, lambda: below - first)
        assert await bench.read(STAT_BASE + 4 * parity) == below
        crossed, _ = await drive(3, lambda: step)
        value = await bench.read(STAT_BASE + 4 * parity)
        assert value == below + crossed, f"step {step} from {below:#x}: {value:#x}"


# Profile compiler

@cocotb.test()
async def test_compile_accept(dut):
    bench = await start(dut)
    await bench.write(IRQ_ENABLE, 1 << IRQ_BITS["COMPILE_DONE"])
    reason, cycles = await check_profile(bench, 0, 0x1D, 0, 255, 223, depth=8, max_list=4)
    assert reason == 0
    assert await bench.read(COMMIT) == 0
    assert await bench.read(IRQ_STATUS) == 1 << IRQ_BITS["COMPILE_DONE"]
    assert int(dut.irq.value) == 1
    dut._log.info("RS(255,223) compiled in %d cycles", cycles)


async def reject_case(dut, cases):
    bench = await start(dut)
    for p, case in enumerate(cases):
        poly, fcr, n, k, depth, max_list, want = case
        assert expected_reject(poly, fcr, n, k, depth, max_list) == want, f"reference disagrees on {case}"
        await bench.write(IRQ_STATUS, 0x7F)
        reason, _ = await check_profile(bench, p % PROFILES, poly, fcr, n, k, depth, max_list)
        assert reason == want
        assert await bench.read(IRQ_STATUS) == 1 << IRQ_BITS["COMPILE_DONE"], "no COMPILE_DONE on reject"


@cocotb.test()
async def test_reject_n_range(dut):
    # n < 2 outranks every later rule
    await reject_case(dut, [(0x1D, 0, 0, 0, 1, 0, 1), (0x1D, 0, 1, 0, 1, 0, 1),
                            (0x00, 0, 1, 3, 0, 7, 1)])


@cocotb.test()
async def test_reject_nk_odd(dut):
    await reject_case(dut, [(0x1D, 0, 255, 224, 1, 0, 2), (0x1D, 0, 10, 11, 1, 0, 2),
                            (0x00, 0, 3, 0, 0, 7, 2)])


@cocotb.test()
async def test_reject_nk_range(dut):
    await reject_case(dut, [(0x1D, 0, 255, 221, 1, 0, 3), (0x1D, 0, 10, 10, 1, 0, 3),
                            (0x1D, 0, 10, 12, 1, 0, 3), (0x1D, 0, 200, 0, 0, 7, 3),
                            (0x1D, 0, 34, 0, 1, 0, 3)])


@cocotb.test()
async def test_reject_k_zero(dut):
    await reject_case(dut, [(0x1D, 0, 2, 0, 1, 0, 4), (0x1D, 0, 32, 0, 1, 0, 4),
                            (0x00, 0, 8, 0, 0, 7, 4)])


@cocotb.test()
async def test_reject_depth(dut):
    await reject_case(dut, [(0x1D, 0, 255, 223, 0, 0, 5), (0x1D, 0, 255, 223, 9, 0, 5),
                            (0x1D, 0, 255, 223, 15, 0, 5), (0x00, 0, 255, 223, 0, 7, 5)])


@cocotb.test()
async def test_reject_poly(dut):
    # Bit 0 clear, irreducible but not primitive (0x11B), reducible with bit 0 set
    await reject_case(dut, [(0x1C, 0, 255, 223, 1, 0, 6), (0x1B, 0, 255, 223, 1, 0, 6),
                            (0x01, 0, 255, 223, 1, 0, 6), (0xFF, 3, 255, 223, 8, 7, 6)])


@cocotb.test()
async def test_reject_list(dut):
    await reject_case(dut, [(0x1D, 0, 255, 223, 1, 5, 7), (0x2B, 9, 100, 90, 8, 7, 7)])


@cocotb.test()
async def test_reject_erase_max(dut):
    """Rule 8 at its boundary, with and without ERASE_EN, and behind every earlier rule."""
    bench = await start(dut)
    cases = [
        # poly, fcr, n, k, depth, max_list, erase_en, erase_max, reason
        (0x1D, 0, 255, 223, 1, 0, 1, 30, 0),
        (0x1D, 0, 255, 223, 1, 0, 1, 31, 8),
        (0x1D, 0, 255, 223, 1, 0, 0, 31, 8),
        (0x1D, 0, 255, 223, 1, 0, 0, 63, 8),
        (0x1D, 0, 40, 32, 1, 4, 1, 6, 0),
        (0x1D, 0, 40, 32, 1, 4, 1, 7, 8),
        (0x2B, 5, 10, 8, 1, 0, 1, 0, 0),
        (0x2B, 5, 10, 8, 1, 0, 1, 1, 8),
        (0x2B, 5, 10, 8, 1, 0, 0, 1, 8),
        (0x87, 1, 34, 2, 8, 0, 1, 30, 0),
        (0x87, 1, 34, 2, 8, 0, 1, 31, 8),
        (0x1D, 0, 40, 32, 1, 5, 1, 63, 7),
        (0x1B, 0, 40, 32, 1, 0, 1, 63, 6),
        (0x1D, 0, 40, 32, 9, 0, 0, 63, 5),
        (0x1D, 0, 40, 0, 1, 0, 1, 63, 3),
        (0x1D, 0, 40, 33, 1, 0, 1, 63, 2),
    ]
    for index, (poly, fcr, n, k, depth, max_list, erase_en, erase_max, want) in enumerate(cases):
        assert expected_reject(poly, fcr, n, k, depth, max_list, erase_max) == want, \
            f"reference disagrees on case {index}"
        await bench.write(IRQ_STATUS, 0x7F)
        reason, cycles = await check_profile(bench, index % PROFILES, poly, fcr, n, k, depth, max_list,
                                             erase_en=erase_en, erase_max=erase_max)
        assert reason == want, f"case {index}: reason {reason}, want {want}"
        assert await bench.read(IRQ_STATUS) == 1 << IRQ_BITS["COMPILE_DONE"], f"case {index}: no COMPILE_DONE"
        if want == 0:
            assert cycles <= COMPILE_LIMIT


@cocotb.test()
async def test_erase_registers(dut):
    """PERASE bit by bit, apart from the other profile registers, and through a commit."""
    bench = await start(dut)
    for bit in range(32):
        await bench.write(perase_addr(7), 1 << bit)
        value = await bench.read(perase_addr(7))
        assert value == (1 << bit) & PERASE_MASK, f"PERASE bit {bit}: read {value:#x}"
    await bench.write(perase_addr(7), 0)
    for addr in (pcode_addr(7), psoft_addr(7), pext_addr(7)):
        await bench.write(addr, 0xFFFFFFFF)
    assert await bench.read(perase_addr(7)) == 0, "another profile register reached PERASE"
    await bench.write(perase_addr(7), 0xFFFFFFFF)
    assert await bench.read(pext_addr(7)) == PEXT_MASK
    assert await bench.read(psoft_addr(7)) == PSOFT_MASK
    assert await bench.read(pcode_addr(7)) == 0xFFFFFFFF
    for p in range(PROFILES):
        if p != 7:
            assert await bench.read(perase_addr(p)) == 0, f"a write to profile 7 reached PERASE {p}"

    # The compiled entry takes the fields of the commit, and a later write changes staging only
    assert (await check_profile(bench, 3, 0x1D, 0, 255, 223, erase_en=1, erase_max=30))[0] == 0
    await bench.write(perase_addr(3), perase_value(0, 12))
    entry = table_entry(int(dut.prof_table_flat.value), 3)
    assert (entry["erase_en"], entry["erase_max"]) == (1, 30), "a PERASE write changed a compiled entry"
    await bench.write(COMMIT, 3)
    await bench.write(perase_addr(3), perase_value(1, 5))
    assert await bench.read(pstate_addr(3)) == PROF_COMPILING, "the compile ended before the PERASE write"
    await wait_compile(bench)
    entry = table_entry(int(dut.prof_table_flat.value), 3)
    assert (entry["erase_en"], entry["erase_max"]) == (0, 12), "the recommit did not take PERASE"
    # A rejected commit leaves the last accepted entry
    before = table_entry(int(dut.prof_table_flat.value), 3)
    assert (await check_profile(bench, 3, 0x1D, 0, 255, 223, erase_en=1, erase_max=31))[0] == 8
    assert table_entry(int(dut.prof_table_flat.value), 3) == before
    assert await bench.read(pstate_addr(3)) == (8 << 4) | PROF_INVALID


# Test-pattern profile register and rule 9

@cocotb.test()
async def test_ptp_register(dut):
    """PTP bit by bit, every TP_ETA value, and apart from the other profile registers."""
    bench = await start(dut)
    for bit in range(32):
        await bench.write(ptp_addr(10), 1 << bit)
        value = await bench.read(ptp_addr(10))
        assert value == (1 << bit) & PTP_MASK, f"PTP bit {bit}: read {value:#x}"
    # 5 to 7 are held as written and only refused at commit
    for tp_eta in range(8):
        await bench.write(ptp_addr(10), 0xFFFFFFF8 | tp_eta)
        value = await bench.read(ptp_addr(10))
        assert value == tp_eta, f"PTP wrote TP_ETA {tp_eta}, read {value:#x}"
    await bench.write(ptp_addr(10), 0)
    for addr in (pcode_addr(10), psoft_addr(10), pext_addr(10), perase_addr(10)):
        await bench.write(addr, 0xFFFFFFFF)
    assert await bench.read(ptp_addr(10)) == 0, "another profile register reached PTP"
    await bench.write(ptp_addr(10), 0xFFFFFFFF)
    await bench.write(ptp_addr(10), 0)
    assert await bench.read(perase_addr(10)) == PERASE_MASK, "a PTP write reached PERASE"
    assert await bench.read(pext_addr(10)) == PEXT_MASK, "a PTP write reached PEXT"
    assert await bench.read(psoft_addr(10)) == PSOFT_MASK, "a PTP write reached PSOFT"
    assert await bench.read(pcode_addr(10)) == 0xFFFFFFFF, "a PTP write reached PCODE"
    assert await bench.read(pstate_addr(10)) == PROF_INVALID, "a PTP write reached PSTATE"
    await bench.write(ptp_addr(10), 0xFFFFFFFF)
    for p in range(PROFILES):
        if p != 10:
            assert await bench.read(ptp_addr(p)) == 0, f"a write to profile 10 reached PTP {p}"
    # The last block, at 0x5F4
    await bench.write(0x5F4, 5)
    assert await bench.read(ptp_addr(15)) == 5
    assert await bench.read(ptp_addr(10)) == PTP_MASK


@cocotb.test()
async def test_reject_tp_eta(dut):
    """Rule 9 at its bound and one past it, with ERASE_EN set and clear."""
    bench = await start(dut)
    cases = [
        # poly, fcr, n, k, erase_en, erase_max, tp_eta, reason
        (0x1D, 0, 3, 1, 0, 0, 3, 0),
        (0x1D, 0, 3, 1, 0, 0, 4, 9),
        (0x1D, 0, 3, 1, 1, 0, 3, 0),
        (0x1D, 0, 3, 1, 1, 0, 4, 9),
        (0x1D, 0, 33, 1, 1, 30, 3, 0),
        (0x1D, 0, 33, 1, 1, 30, 4, 9),
        (0x1D, 0, 33, 1, 1, 29, 4, 0),
        (0x1D, 0, 33, 1, 0, 30, 4, 0),
        (0x1D, 0, 4, 2, 0, 0, 4, 0),
        (0x2B, 7, 34, 2, 1, 30, 4, 0),
        (0x2B, 7, 34, 2, 1, 30, 5, 9),
        (0x87, 1, 255, 223, 1, 30, 4, 0),
        (0x87, 1, 255, 223, 0, 0, 0, 0),
        (0x1D, 0, 3, 1, 0, 0, 0, 0),
    ]
    for n, k in ((3, 1), (255, 223)):
        for erase_en in (0, 1):
            for tp_eta in (5, 6, 7):
                cases.append((0x1D, 0, n, k, erase_en, 0, tp_eta, 9))
    for index, (poly, fcr, n, k, erase_en, erase_max, tp_eta, want) in enumerate(cases):
        assert expected_reject(poly, fcr, n, k, 1, 0, erase_max, erase_en, tp_eta) == want, \
            f"reference disagrees on case {index}"
        await bench.write(IRQ_STATUS, 0x7F)
        reason, cycles = await check_profile(bench, index % PROFILES, poly, fcr, n, k,
                                             erase_en=erase_en, erase_max=erase_max, tp_eta=tp_eta)
        assert reason == want, f"case {index}: reason {reason}, want {want}"
        assert await bench.read(IRQ_STATUS) == 1 << IRQ_BITS["COMPILE_DONE"], f"case {index}: no COMPILE_DONE"
        assert cycles <= COMPILE_LIMIT, f"case {index}: compile took {cycles} cycles"


@cocotb.test()
async def test_tp_eta_rule_order(dut):
    """Rule 9 comes last: a profile that also breaks an earlier rule reports that rule."""
    bench = await start(dut)
    cases = [
        # poly, fcr, n, k, depth, max_list, erase_en, erase_max, tp_eta, reason
        (0x1D, 0, 33, 1, 1, 0, 1, 31, 4, 8),
        (0x1D, 0, 33, 1, 1, 0, 1, 40, 7, 8),
        (0x1D, 0, 3, 1, 1, 0, 0, 1, 5, 8),
        (0x1D, 0, 3, 1, 1, 0, 1, 63, 4, 8),
        (0x1D, 0, 3, 1, 1, 5, 1, 63, 7, 7),
        (0x1B, 0, 3, 1, 1, 0, 0, 0, 4, 6),
        (0x1D, 0, 3, 1, 0, 0, 0, 0, 4, 5),
        (0x1D, 0, 2, 0, 1, 0, 0, 0, 4, 4),
        (0x1D, 0, 3, 2, 1, 0, 0, 0, 7, 2),
        (0x1D, 0, 1, 1, 1, 0, 0, 0, 4, 1),
    ]
    for index, (poly, fcr, n, k, depth, max_list, erase_en, erase_max, tp_eta, want) in enumerate(cases):
        assert expected_reject(poly, fcr, n, k, depth, max_list, erase_max, erase_en, tp_eta) == want, \
            f"reference disagrees on case {index}"
        reason, _ = await check_profile(bench, (5 * index) % PROFILES, poly, fcr, n, k, depth, max_list,
                                        erase_en=erase_en, erase_max=erase_max, tp_eta=tp_eta)
        assert reason == want, f"case {index}: reason {reason}, want {want}"


@cocotb.test()
async def test_ptp_commit(dut):
    """TP_ETA reaches the compiled entry through a commit, and a write during a compile changes staging only."""
    bench = await start(dut)
    longest = 0
    for tp_eta in range(TP_ETA_MAX + 1):
        reason, cycles = await check_profile(bench, 2 * tp_eta, 0x1D, 0, 255, 223, erase_en=1,
                                             erase_max=30, tp_eta=tp_eta)
        assert reason == 0
        longest = max(longest, cycles)
    for tp_eta in range(TP_ETA_MAX + 1):
        entry = table_entry(int(dut.prof_table_flat.value), 2 * tp_eta)
        assert entry["tp_eta"] == tp_eta, f"profile {2 * tp_eta} compiled TP_ETA {entry['tp_eta']}"
    dut._log.info("longest compile with TP_ETA set %d cycles", longest)

    # A later PTP write changes staging only
    await bench.write(ptp_addr(4), ptp_value(1))
    assert table_entry(int(dut.prof_table_flat.value), 4)["tp_eta"] == 2, "a PTP write changed a compiled entry"
    # A write during the compile is kept for the next commit
    await bench.write(COMMIT, 4)
    await bench.write(ptp_addr(4), ptp_value(3))
    assert await bench.read(pstate_addr(4)) == PROF_COMPILING, "the compile ended before the PTP write"
    assert await bench.read(ptp_addr(4)) == 3
    await wait_compile(bench)
    assert await bench.read(pstate_addr(4)) == PROF_VALID
    assert table_entry(int(dut.prof_table_flat.value), 4)["tp_eta"] == 1, "the compile took a later PTP write"
    assert await bench.read(ptp_addr(4)) == 3
    await bench.write(COMMIT, 4)
    await wait_compile(bench)
    assert table_entry(int(dut.prof_table_flat.value), 4)["tp_eta"] == 3, "the recommit did not take PTP"

    # A rejected commit leaves the last accepted entry
    before = table_entry(int(dut.prof_table_flat.value), 4)
    assert (await check_profile(bench, 4, 0x1D, 0, 255, 223, tp_eta=5))[0] == 9
    assert table_entry(int(dut.prof_table_flat.value), 4) == before
    assert await bench.read(pstate_addr(4)) == (9 << 4) | PROF_INVALID
    assert state_entry(states(dut), 4) == PROF_INVALID
    # and a good recommit clears the reason
    await bench.write(ptp_addr(4), ptp_value(4))
    await bench.write(COMMIT, 4)
    await wait_compile(bench)
    assert await bench.read(pstate_addr(4)) == PROF_VALID
    assert table_entry(int(dut.prof_table_flat.value), 4)["tp_eta"] == 4


@cocotb.test()
async def test_tp_counters(dut):
    """The five fallback counters at 0x0E0 to 0x0F0 count their own pulses and clear with STAT_CLEAR."""
    bench = await start(dut)
    addresses = {"tp_taken": 0x0E0, "tp_ok": 0x0E4, "tp_screened": 0x0E8, "tp_failed": 0x0EC,
                 "tp_turned_away": 0x0F0}
    wanted = {"tp_taken": 13, "tp_ok": 7, "tp_screened": 4, "tp_failed": 2, "tp_turned_away": 9}
    rng = random.Random(17)
    left = dict(wanted)
    while any(left.values()):
        pulses = {name: 1 for name, count in left.items() if count and rng.random() < 0.6}
        for name in pulses:
            left[name] -= 1
        await FallingEdge(dut.clk)
        dut.stat_events_flat.value = stat_event_value(pulses)
        await FallingEdge(dut.clk)
        dut.stat_events_flat.value = 0
    for name, addr in addresses.items():
        value = await bench.read(addr)
        assert value == wanted[name], f"{name} at {addr:#x} reads {value}, want {wanted[name]}"
    for index, (name, _) in enumerate(STATISTICS):
        if STAT_BASE + 4 * index not in addresses.values():
            assert await bench.read(STAT_BASE + 4 * index) == 0, f"a fallback pulse reached {name}"
    # Read-only, and the words above the last counter are not mapped
    for addr in addresses.values():
        await bench.write(addr, 0xFFFFFFFF)
    for addr in (0x0F4, 0x0F8, 0x0FC):
        assert await bench.read(addr, error=True) == 0
        await bench.write(addr, 0xFFFFFFFF, error=True)
    for name, addr in addresses.items():
        assert await bench.read(addr) == wanted[name], f"{name} changed on a write"
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    for name, addr in addresses.items():
        assert await bench.read(addr) == 0, f"{name} not cleared"
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = stat_event_value({name: 1 for name in addresses})
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = 0
    for name, addr in addresses.items():
        assert await bench.read(addr) == 1, f"{name} did not count after the clear"


@cocotb.test()
async def test_alpha_top(dut):
    """alpha^(N-1) in two fields, from the shortest codes to N = 255."""
    bench = await start(dut)
    longest = 0
    for index, n in enumerate([3, 4, 5, 17, 34, 100, 129, 200, 254, 255]):
        for poly in (0x1D, 0xF5):
            k = n - 2 if n < 34 else n - 32
            reason, cycles = await check_profile(bench, index % PROFILES, poly, index, n, k,
                                                 erase_en=index % 2, erase_max=n - k - 2)
            assert reason == 0
            longest = max(longest, cycles)
    assert longest <= COMPILE_LIMIT
    dut._log.info("longest compile with erasures %d cycles", longest)


@cocotb.test()
async def test_reject_keeps_rejected_until_recommit(dut):
    bench = await start(dut)
    assert (await check_profile(bench, 5, 0x1D, 1, 255, 239))[0] == 0
    assert (await check_profile(bench, 5, 0x1D, 1, 255, 240))[0] == 2
    assert int(dut.prof_state_flat.value) >> 10 & 3 == PROF_INVALID
    assert (await check_profile(bench, 5, 0x63, 7, 60, 50))[0] == 0


@cocotb.test()
async def test_every_field_polynomial(dut):
    """All 128 odd POLY values: only the 16 primitive polynomials compile."""
    bench = await start(dut)
    accepted = []
    longest = 0
    for poly in range(1, 256, 2):
        reason, cycles = await check_profile(bench, poly % PROFILES, poly, poly % 255, 255, 239)
        longest = max(longest, cycles)
        if reason == 0:
            accepted.append(poly)
    assert accepted == [p for p in range(1, 256, 2) if is_primitive(p)]
    assert len(accepted) == 16
    dut._log.info("longest compile %d cycles", longest)


@cocotb.test()
async def test_compile_results(dut):
    """Derived constants and generator against galois, several polynomials, FCRs and n - k."""
    bench = await start(dut)
    rng = random.Random(3)
    longest = 0
    cases = []
    for poly in PRIMITIVE_SET:
        for fcr in (0, 1, 112, 120, 254, 255, rng.randint(2, 253)):
            nk = rng.choice([2, 4, 6, 16, 32, 2 * rng.randint(1, 16)])
            n = rng.choice([255, rng.randint(nk + 1, 255)])
            k = n - nk
            cases.append((poly, fcr, n, k))
    cases += [(0x1D, 0, 33, 1), (0x2B, 255, 3, 1), (0x87, 120, 255, 223), (0xF5, 1, 34, 2)]
    for index, (poly, fcr, n, k) in enumerate(cases):
        p = index % PROFILES
        reason, cycles = await check_profile(bench, p, poly, fcr, n, k, depth=1 + index % 8,
                                             max_list=index % 5)
        assert reason == 0
        longest = max(longest, cycles)
    dut._log.info("%d profiles compiled, longest %d cycles", len(cases), longest)


@cocotb.test()
async def test_commit_while_busy(dut):
    bench = await start(dut)
    await bench.write(pcode_addr(1), pcode_value(0x1D, 0, 255, 223))
    await bench.write(psoft_addr(1), psoft_value(depth=2))
    await bench.write(pcode_addr(2), pcode_value(0x2B, 3, 100, 80))
    await bench.write(psoft_addr(2), psoft_value(depth=2))
    await bench.write(COMMIT, 1)
    assert await bench.read(COMMIT) == 0x101, "BUSY or index wrong while compiling"
    assert await bench.read(REGISTERS["STATUS"][0]) == 0x4
    assert await bench.read(pstate_addr(1)) == PROF_COMPILING
    await bench.write(COMMIT, 2, error=True)
    assert await bench.read(COMMIT) == 0x101, "a refused commit changed PROFILE_COMMIT"
    assert await bench.read(pstate_addr(2)) == PROF_INVALID, "a refused commit started profile 2"
    # Staging writes during the compile only change staging
    await bench.write(pcode_addr(1), pcode_value(0x63, 5, 50, 40))
    await wait_compile(bench)
    assert await bench.read(pstate_addr(1)) == PROF_VALID
    entry = table_entry(int(dut.prof_table_flat.value), 1)
    assert (entry["poly"], entry["fcr"], entry["n"], entry["k"]) == (0x1D, 0, 255, 223)
    assert await bench.read(pcode_addr(1)) == pcode_value(0x63, 5, 50, 40)
    assert await bench.read(REGISTERS["STATUS"][0]) == 0
    await bench.write(COMMIT, 2)
    await wait_compile(bench)
    assert await bench.read(COMMIT) == 2
    assert await bench.read(pstate_addr(2)) == PROF_VALID


@cocotb.test()
async def test_pext_commit(dut):
    """EXT_EN and BETA reach the compiled entry through a commit, and add no compile rule."""
    bench = await start(dut)
    rng = random.Random(5)
    settings = [(ext_en, beta) for ext_en in (0, 1) for beta in (0, 1, 0x40, 0x55, 0x7F)]
    settings += [(rng.getrandbits(1), rng.getrandbits(7)) for _ in range(6)]
    for index, (ext_en, beta) in enumerate(settings):
        p = (3 * index) % PROFILES
        reason, _ = await check_profile(bench, p, 0x1D, index, 40, 32, depth=2, ext_en=ext_en, beta=beta)
        assert reason == 0
    # Reject reasons are those of the code fields alone
    cases = [(0x1D, 0, 40, 33, 1, 0), (0x1D, 0, 40, 32, 9, 0), (0x1B, 0, 40, 32, 1, 0),
             (0x1D, 0, 40, 32, 1, 5)]
    for index, (poly, fcr, n, k, depth, max_list) in enumerate(cases):
        reason, _ = await check_profile(bench, 11, poly, fcr, n, k, depth, max_list, ext_en=1, beta=0x7F)
        assert reason == expected_reject(poly, fcr, n, k, depth, max_list) != 0, f"case {index}"
    # A rejected commit leaves the last accepted entry, EXT fields included
    assert (await check_profile(bench, 12, 0x2B, 3, 60, 50, ext_en=1, beta=0x33))[0] == 0
    before = table_entry(int(dut.prof_table_flat.value), 12)
    assert (await check_profile(bench, 12, 0x2B, 3, 60, 51, ext_en=0, beta=0x4C))[0] == 2
    assert table_entry(int(dut.prof_table_flat.value), 12) == before


@cocotb.test()
async def test_pext_staging_during_compile(dut):
    """A PEXT write during a compile changes staging only, and the next commit takes it."""
    bench = await start(dut)
    await bench.write(pext_addr(1), pext_value(1, 0x21))
    await bench.write(pext_addr(2), pext_value(1, 0x12))
    await load_profile(bench, 2, 0x1D, 0, 40, 32)
    await bench.write(pcode_addr(1), pcode_value(0x1D, 0, 255, 223))
    await bench.write(psoft_addr(1), psoft_value(depth=8))
    await bench.write(COMMIT, 1)
    await bench.write(pext_addr(1), pext_value(0, 0x5E))
    await bench.write(pext_addr(2), pext_value(0, 0x6A))
    assert await bench.read(pstate_addr(1)) == PROF_COMPILING, "the compile ended before the PEXT write"
    assert await bench.read(pext_addr(1)) == pext_value(0, 0x5E)
    entry = table_entry(int(dut.prof_table_flat.value), 2)
    assert (entry["ext_en"], entry["beta"]) == (1, 0x12), "a PEXT write changed a compiled entry"
    await wait_compile(bench)
    assert await bench.read(pstate_addr(1)) == PROF_VALID
    entry = table_entry(int(dut.prof_table_flat.value), 1)
    assert (entry["ext_en"], entry["beta"]) == (1, 0x21), \
        f"compiled EXT_EN {entry['ext_en']} BETA {entry['beta']:#x}, want the values at the commit"
    assert await bench.read(pext_addr(1)) == pext_value(0, 0x5E)
    entry = table_entry(int(dut.prof_table_flat.value), 2)
    assert (entry["ext_en"], entry["beta"]) == (1, 0x12)
    await bench.write(COMMIT, 1)
    await wait_compile(bench)
    entry = table_entry(int(dut.prof_table_flat.value), 1)
    assert (entry["ext_en"], entry["beta"]) == (0, 0x5E), "the recommit did not take the new PEXT"
    assert (entry["n"], entry["k"], entry["depth"]) == (255, 223, 8)


@cocotb.test()
async def test_recommit_keeps_old_entry(dut):
    """While a valid profile recompiles its old compiled entry stays in place."""
    bench = await start(dut)
    await load_profile(bench, 4, 0x1D, 0, 255, 223)
    before = table_entry(int(dut.prof_table_flat.value), 4)
    await bench.write(pcode_addr(4), pcode_value(0x2B, 1, 200, 190))
    await bench.write(COMMIT, 4)
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert table_entry(int(dut.prof_table_flat.value), 4) == before
    await wait_compile(bench)
    after = table_entry(int(dut.prof_table_flat.value), 4)
    assert (after["poly"], after["n"], after["k"]) == (0x2B, 200, 190)


@cocotb.test()
async def test_header_matches_map(dut):
    """include/cbt_regs.h gives the same addresses and fields as the specification."""
    del dut
    compiler = shutil.which("gcc") or shutil.which("cc")
    assert compiler, "no C compiler to check the header"
    checks = []
    for name, (addr, _, reset_value, _) in REGISTERS.items():
        checks.append((f"CBT_REG_{name}", addr))
    for name in ("ID", "SCREEN_THR", "WATCHDOG", "COMB_TIMEOUT", "IRQ_COAL_COUNT", "IRQ_COAL_TIME",
                 "RING_LOG2"):
        checks.append((f"CBT_RESET_{name}", REGISTERS[name][2]))
    for name in ("SCREEN_THR", "WATCHDOG", "COMB_TIMEOUT", "IRQ_COAL_COUNT", "IRQ_COAL_TIME",
                 "RING_LOG2"):
        checks.append((f"CBT_{name}_MASK", REGISTERS[name][3]))
    for index, (name, _) in enumerate(STATISTICS):
        checks.append((f"CBT_REG_{name}", STAT_BASE + 4 * index))
    for p in (0, 1, 15):
        checks += [(f"CBT_REG_PCODE({p})", pcode_addr(p)), (f"CBT_REG_PSOFT({p})", psoft_addr(p)),
                   (f"CBT_REG_PSTATE({p})", pstate_addr(p)), (f"CBT_REG_PEXT({p})", pext_addr(p)),
                   (f"CBT_REG_PERASE({p})", perase_addr(p)), (f"CBT_REG_PTP({p})", ptp_addr(p))]
    for name, bit in IRQ_BITS.items():
        checks.append((f"CBT_IRQ_{name}", 1 << bit))
    checks += [
        ("CBT_CTRL_IN_EN", 1 << 0), ("CBT_CTRL_ENC_EN", 1 << 1), ("CBT_CTRL_FLUSH", 1 << 4),
        ("CBT_STATUS_FLUSH_ACTIVE", 1), ("CBT_STATUS_DMA_HALTED", 2),
        ("CBT_STATUS_COMPILE_BUSY", 4), ("CBT_STATUS_INPUT_IDLE", 8),
        ("CBT_PROFILE_COMMIT_BUSY", 1 << 8),
        ("CBT_PCODE(0x1D, 2, 255, 223)", pcode_value(0x1D, 2, 255, 223)),
        ("CBT_PSOFT(8, 0x155, 4, 1, 1)", psoft_value(8, 0x155, 4, 1, 1)),
        ("CBT_PEXT(1, 0x55)", pext_value(1, 0x55)), ("CBT_PEXT(0, 0x7F)", pext_value(0, 0x7F)),
        ("CBT_PERASE(1, 30)", perase_value(1, 30)), ("CBT_PERASE(0, 0x3F)", perase_value(0, 0x3F)),
        ("CBT_PTP(3)", ptp_value(3)), ("CBT_PTP(4)", 4), ("CBT_PTP(0xF)", 7),
        ("CBT_PTP_TP_ETA_SHIFT", 0), ("CBT_PTP_TP_ETA_MASK", PTP_MASK), ("CBT_PTP_TP_ETA_MAX", TP_ETA_MAX),
        ("CBT_STAT_COUNT", len(STATISTICS)), ("CBT_STAT_COUNT", 29),
        ("CBT_REG_TP_TAKEN", 0x0E0), ("CBT_REG_TP_OK", 0x0E4), ("CBT_REG_TP_SCREENED", 0x0E8),
        ("CBT_REG_TP_FAILED", 0x0EC), ("CBT_REG_TP_TURNED_AWAY", 0x0F0),
        ("CBT_EXT_BASE_LO_MASK", REGISTERS["EXT_BASE_LO"][3]),
        ("CBT_PSTATE_STATE(0x61)", 1), ("CBT_PSTATE_REJECT(0x61)", 6),
        ("CBT_REC_SEQ(0x1122334455667788ull)", 0x55667788),
        ("CBT_REC_TAG(0x0000ABCD00000000ull)", 0xABCD),
        ("CBT_REC_CW(0x0005000000000000ull)", 5),
        ("CBT_REC_PROFILE(0x00A0000000000000ull)", 0xA),
        ("CBT_REC_STATUS(0x0200000000000000ull)", 2),
        ("CBT_REC_PATH(0x0C00000000000000ull)", 3),
        ("CBT_REC_FLAGS(0x1FFull)", 0xFF),
        ("CBT_REC_CORRECTED(0xAB00ull)", 0xAB),
        ("CBT_REC_LIST(0x70000ull)", 7),
        ("CBT_REC_PASSES(0xF00000ull)", 0xF),
        ("CBT_REC_K(0xDF000000ull)", 0xDF),
        ("CBT_REC_ERASED(0xA500000000ull)", 0xA5),
        ("CBT_REC_ERASE_LIMIT(0x10000000000ull)", 1),
        ("CBT_REC_ERASE_LIMIT(0xFF00000000ull)", 0),
        ("CBT_FLAG_SCREENED", 1 << 0), ("CBT_FLAG_COMBINED", 1 << 6), ("CBT_FLAG_EXT_VALID", 1 << 7),
        ("CBT_STATUS_OK", 0), ("CBT_STATUS_FAILED", 1), ("CBT_STATUS_ABORTED", 2),
        ("CBT_PATH_HARD", 0), ("CBT_PATH_SOFT", 1), ("CBT_PATH_BYPASS", 2), ("CBT_PATH_NONE", 3),
        ("CBT_REJECT_LIST", 7), ("CBT_REJECT_ERASE_MAX", 8), ("CBT_REJECT_TP_ETA", 9), ("CBT_PROF_STATE_COMPILING", 2),
    ]
    lines = ["#include <stdio.h>", "#include <stdint.h>", '#include "cbt_regs.h"', "int main(void) {"]
    for expression, _ in checks:
        lines.append(f'  printf("%llu\\n", (unsigned long long)({expression}));')
    lines += ["  return 0;", "}"]
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "check.c"
        program = Path(folder) / "check"
        source.write_text("\n".join(lines) + "\n")
        subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(ROOT / "include"),
                        str(source), "-o", str(program)], check=True)
        output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout
    values = [int(line) for line in output.split()]
    assert len(values) == len(checks)
    for (expression, want), got in zip(checks, values):
        assert got == want, f"{expression} is {got:#x}, want {want:#x}"
