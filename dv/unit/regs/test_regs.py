"""Register block: map, access rules, interrupts, statistics and the profile compiler."""

import random
import shutil
import subprocess
import tempfile
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from cbt_ref import (
    IRQ_BITS, PROF_COMPILING, PROF_INVALID, PROF_VALID, PROFILES, PSOFT_MASK, REGISTERS,
    STAT_BASE, STATISTICS, apb_manual, expected_entry, expected_reject, gen_entry, is_primitive,
    load_profile, pcode_addr, pcode_value, psoft_addr, psoft_value, pstate_addr, start_bench,
    stat_event_bit, state_entry, table_entry, wait_compile,
)

ROOT = Path(__file__).resolve().parents[3]
COMMIT = REGISTERS["PROFILE_COMMIT"][0]
IRQ_STATUS = REGISTERS["IRQ_STATUS"][0]
IRQ_ENABLE = REGISTERS["IRQ_ENABLE"][0]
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


async def check_profile(bench, p, poly, fcr, n, k, depth=1, max_list=0):
    await bench.write(pcode_addr(p), pcode_value(poly, fcr, n, k))
    await bench.write(psoft_addr(p), psoft_value(depth=depth, max_list=max_list, budget=0x155))
    cycles = await compile_and_measure(bench, p)
    reason = expected_reject(poly, fcr, n, k, depth, max_list)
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
                "max_list": max_list, "stop_rule": 0, "overload": 0, "index": p}
        for name, value in user.items():
            assert entry[name] == value, f"profile {p} field {name}: {entry[name]} != {value}"
        for name in ("red", "alpha_fcr", "alpha_1mfcr", "nk", "t", "roots"):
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
        for addr in (pcode_addr(p), psoft_addr(p), pstate_addr(p)):
            value = await bench.read(addr)
            assert value == 0, f"profile register {addr:#x} resets to {value:#x}"
    assert states(dut) == 0
    assert int(dut.ctrl_in_en.value) == 0 and int(dut.ctrl_enc_en.value) == 0
    assert int(dut.screen_thr.value) == 0x18
    assert int(dut.watchdog.value) == 0x4000
    assert int(dut.comb_timeout.value) == 0x10000
    assert int(dut.ring_log2.value) == 6
    assert int(dut.slot_base.value) == 0 and int(dut.ring_base.value) == 0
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
    await bench.write(REGISTERS["RING_LOG2"][0], 16)
    await bench.write(REGISTERS["CONS_IDX"][0], 0xDEADBEEF)
    await bench.write(REGISTERS["SCREEN_THR"][0], 0x7F)
    await bench.write(REGISTERS["WATCHDOG"][0], 0x123456)
    await bench.write(REGISTERS["COMB_TIMEOUT"][0], 0xABCDEF)
    await bench.write(REGISTERS["CTRL"][0], 0x3)
    assert int(dut.slot_base.value) == 0x9ABCDEF0_12345600
    assert int(dut.ring_base.value) == 0x87654321_0FEDCBA0
    assert int(dut.ring_log2.value) == 16
    assert int(dut.cons_idx.value) == 0xDEADBEEF
    assert int(dut.screen_thr.value) == 0x7F
    assert int(dut.watchdog.value) == 0x123456
    assert int(dut.comb_timeout.value) == 0xABCDEF
    assert int(dut.ctrl_in_en.value) == 1 and int(dut.ctrl_enc_en.value) == 1
    await bench.write(REGISTERS["CTRL"][0], 0x2)
    assert int(dut.ctrl_in_en.value) == 0 and int(dut.ctrl_enc_en.value) == 1
    # Profile staging registers
    for p in range(PROFILES):
        await bench.write(pcode_addr(p), 0x01020304 * (p + 1) & 0xFFFFFFFF)
        await bench.write(psoft_addr(p), 0xFFFFFFFF if p % 2 else 0x5A5A5A5A)
    for p in range(PROFILES):
        assert await bench.read(pcode_addr(p)) == 0x01020304 * (p + 1) & 0xFFFFFFFF
        assert await bench.read(psoft_addr(p)) == (0xFFFFFFFF if p % 2 else 0x5A5A5A5A) & PSOFT_MASK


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
    unmapped = [0x01C, 0x028, 0x02C, 0x050, 0x060, 0x078, 0x0D4, 0x0D8, 0x0FC, 0x100, 0x200, 0x3FC,
                0x40C, 0x410, 0x41C, 0x5EC, 0x5FC, 0x600, 0x7E0, 0x800, 0xFFC]
    for addr in unmapped:
        assert await bench.read(addr, error=True) == 0, f"unmapped {addr:#x} read data"
        await bench.write(addr, 0xFFFFFFFF, error=True)
    # Partial strobes change nothing
    for name in ("SCREEN_THR", "CONS_IDX", "IRQ_ENABLE", "SLOT_BASE_HI"):
        addr, _, reset_value, _ = REGISTERS[name]
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            await bench.write(addr, 0xFFFFFFFF, strb=strobe, error=True)
        assert await bench.read(addr) == reset_value, f"{name} changed on a partial write"
    await bench.write(pcode_addr(2), 0xFFFFFFFF, strb=0x3, error=True)
    assert await bench.read(pcode_addr(2)) == 0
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
        assert await bench.read(IRQ_STATUS) == 1 << bit, f"{name} not set"
        assert int(dut.irq.value) == 0, "irq without enable"
        await bench.write(IRQ_STATUS, 0)
        assert await bench.read(IRQ_STATUS) == 1 << bit, "writing 0 cleared"
        await bench.write(IRQ_STATUS, ~(1 << bit) & 0xFFFFFFFF)
        assert await bench.read(IRQ_STATUS) == 1 << bit, "clearing other bits cleared this one"
        await bench.write(IRQ_STATUS, 1 << bit)
        assert await bench.read(IRQ_STATUS) == 0, f"{name} not cleared"
    # Set wins over clear in the same cycle
    await pulse(dut, dut.irq_events, 0x7F)
    clear = cocotb.start_soon(pulse_in_access(dut, dut.irq_events, 0x05))
    await bench.write(IRQ_STATUS, 0x7F)
    await clear
    assert await bench.read(IRQ_STATUS) == 0x05, "clear won over a new event"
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
    every_event = (1 << width) - 1
    clear = cocotb.start_soon(pulse_in_access(dut, dut.stat_events_flat, every_event))
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    await clear
    for index, (name, _) in enumerate(STATISTICS):
        assert await bench.read(STAT_BASE + 4 * index) == 0, f"{name} kept a same-cycle event"


@cocotb.test()
async def test_statistics_carry(dut):
    """Count past the 16-bit boundary of the split counters with one event every cycle."""
    bench = await start(dut)
    count = 70000
    field = STATISTICS[10][1]
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = 1 << stat_event_bit(field)
    await ClockCycles(dut.clk, count)
    await FallingEdge(dut.clk)
    dut.stat_events_flat.value = 0
    assert await bench.read(STAT_BASE + 4 * 10) == count
    # Reads at a fixed spacing while the count passes 0xFFFF -> 0x10000
    await bench.write(REGISTERS["STAT_CLEAR"][0], 1)
    dut.stat_events_flat.value = 1 << stat_event_bit(field)
    await ClockCycles(dut.clk, 0xFFE0)
    values = [await bench.read(STAT_BASE + 4 * 10) for _ in range(30)]
    dut.stat_events_flat.value = 0
    steps = {later - earlier for earlier, later in zip(values, values[1:])}
    assert len(steps) == 1 and steps.pop() > 0, f"uneven counting across the carry: {values}"
    assert values[0] < 0x10000 < values[-1]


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
    for name in ("ID", "SCREEN_THR", "WATCHDOG", "COMB_TIMEOUT", "RING_LOG2"):
        checks.append((f"CBT_RESET_{name}", REGISTERS[name][2]))
    for index, (name, _) in enumerate(STATISTICS):
        checks.append((f"CBT_REG_{name}", STAT_BASE + 4 * index))
    for p in (0, 1, 15):
        checks += [(f"CBT_REG_PCODE({p})", pcode_addr(p)), (f"CBT_REG_PSOFT({p})", psoft_addr(p)),
                   (f"CBT_REG_PSTATE({p})", pstate_addr(p))]
    for name, bit in IRQ_BITS.items():
        checks.append((f"CBT_IRQ_{name}", 1 << bit))
    checks += [
        ("CBT_CTRL_IN_EN", 1 << 0), ("CBT_CTRL_ENC_EN", 1 << 1), ("CBT_CTRL_FLUSH", 1 << 4),
        ("CBT_STATUS_FLUSH_ACTIVE", 1), ("CBT_STATUS_DMA_HALTED", 2),
        ("CBT_STATUS_COMPILE_BUSY", 4), ("CBT_STATUS_INPUT_IDLE", 8),
        ("CBT_PROFILE_COMMIT_BUSY", 1 << 8),
        ("CBT_PCODE(0x1D, 2, 255, 223)", pcode_value(0x1D, 2, 255, 223)),
        ("CBT_PSOFT(8, 0x155, 4, 1, 1)", psoft_value(8, 0x155, 4, 1, 1)),
        ("CBT_PSTATE_STATE(0x61)", 1), ("CBT_PSTATE_REJECT(0x61)", 6),
        ("CBT_REC_SEQ(0x1122334455667788ull)", 0x55667788),
        ("CBT_REC_TAG(0x0000ABCD00000000ull)", 0xABCD),
        ("CBT_REC_CW(0x0005000000000000ull)", 5),
        ("CBT_REC_PROFILE(0x00A0000000000000ull)", 0xA),
        ("CBT_REC_STATUS(0x0200000000000000ull)", 2),
        ("CBT_REC_PATH(0x0C00000000000000ull)", 3),
        ("CBT_REC_FLAGS(0x7Full)", 0x7F),
        ("CBT_REC_CORRECTED(0xAB00ull)", 0xAB),
        ("CBT_REC_LIST(0x70000ull)", 7),
        ("CBT_REC_PASSES(0xF00000ull)", 0xF),
        ("CBT_REC_K(0xDF000000ull)", 0xDF),
        ("CBT_FLAG_SCREENED", 1 << 0), ("CBT_FLAG_COMBINED", 1 << 6),
        ("CBT_STATUS_OK", 0), ("CBT_STATUS_FAILED", 1), ("CBT_STATUS_ABORTED", 2),
        ("CBT_PATH_HARD", 0), ("CBT_PATH_SOFT", 1), ("CBT_PATH_BYPASS", 2), ("CBT_PATH_NONE", 3),
        ("CBT_REJECT_LIST", 7), ("CBT_PROF_STATE_COMPILING", 2),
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
