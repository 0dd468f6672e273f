"""Register block, interrupts and the profile compiler seen over APB."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from model import channel
from model.coalesce import IRQ_COAL_COUNT, IRQ_COAL_TIME
from model.hard import PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import (REJECT_DEPTH, REJECT_ERASE_MAX, REJECT_K_ZERO, REJECT_LIST, REJECT_N_RANGE,
                            REJECT_NK_ODD, REJECT_NK_RANGE, REJECT_POLY, REJECT_TP_ETA, STATE_INVALID, STATE_VALID,
                            ProfileFields)
from model.top_model import (IRQ_COMPILE_DONE, IRQ_DROP, IRQ_FAILED, IRQ_RECORD, STATISTICS, TP_STATISTICS,
                             frame_beats)

from unit.regs.cbt_ref import table_entry

from codes import encode
from tb import (CONS_IDX, CTRL, DMA_ERR_SEQ, ID, IRQ_ENABLE, IRQ_STATUS, PROD_IDX, PROFILE_COMMIT, RING_BASE_HI,
                RING_BASE_LO, RING_LOG2, SCREEN_THR, SLOT_BASE_HI, SLOT_BASE_LO, STAT_CLEAR, STATUS,
                STATUS_COMPILE_BUSY, STATUS_INPUT_IDLE, WATCHDOG, COMB_TIMEOUT, pcode, perase, psoft, pstate, ptp,
                random_message, standard_setup, start_bench, tp_copy_bank)

EXT_BASE_LO = 0x050
EXT_BASE_HI = 0x054


def pext(index):
    return 0x40C + 0x20 * index


def pext_value(ext_en, beta):
    return (ext_en & 1) | (beta & 0x7F) << 8


RESET_VALUES = {
    ID: 0x43520100, CTRL: 0, SCREEN_THR: 0x18, WATCHDOG: 0x4000, COMB_TIMEOUT: 0x10000,
    PROFILE_COMMIT: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0, SLOT_BASE_LO: 0, SLOT_BASE_HI: 0, RING_BASE_LO: 0,
    RING_BASE_HI: 0, RING_LOG2: 6, PROD_IDX: 0, CONS_IDX: 0, DMA_ERR_SEQ: 0, IRQ_COAL_COUNT: 1, IRQ_COAL_TIME: 0,
    EXT_BASE_LO: 0, EXT_BASE_HI: 0,
}

# read-write registers and their writable bits
RW_MASKS = {
    CTRL: 0x3, SCREEN_THR: 0xFF, WATCHDOG: 0xFFFFFF, COMB_TIMEOUT: 0xFFFFFF, IRQ_ENABLE: 0x7F,
    SLOT_BASE_LO: 0xFFFFFF00, SLOT_BASE_HI: 0xFFFFFFFF, RING_BASE_LO: 0xFFFFFFF0, RING_BASE_HI: 0xFFFFFFFF,
    CONS_IDX: 0xFFFFFFFF, IRQ_COAL_COUNT: 0xFFFF, IRQ_COAL_TIME: 0xFFFFFF, EXT_BASE_LO: 0xFFFFF000,
    EXT_BASE_HI: 0xFFFFFFFF,
}
CTRL_FLUSH = 1 << 4
IRQ_FLUSH_DONE = 1 << 6
PSOFT_MASK = 0xF | 0x7FF << 8 | 0x7 << 20 | 1 << 24 | 1 << 25
PEXT_MASK = 0x1 | 0x7F << 8
PERASE_MASK = 0x1 | 0x3F << 8
PTP_MASK = 0x7

READ_ONLY = [ID, STATUS, PROD_IDX, DMA_ERR_SEQ] + list(STATISTICS.values())

# 0x414 + 0x20 p is PTP p, so 0x414 and 0x5F4 are mapped
UNMAPPED = [0x01C, 0x058, 0x060, 0x078, 0x0F4, 0x0F8, 0x100, 0x3FC, 0x418, 0x41C, 0x5F8, 0x5FC, 0x600,
            0x800, 0xFFC]

GOOD = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2)


@cocotb.test()
async def test_register_reset_values(dut):
    bench = await start_bench(dut)
    for address, value in RESET_VALUES.items():
        got = await bench.read(address)
        bench.check(got == value, f"register {address:#05x} resets to {got:#x}, expected {value:#x}")
    for address in STATISTICS.values():
        got = await bench.read(address)
        bench.check(got == 0, f"counter {address:#05x} resets to {got:#x}")
    for index in range(16):
        for address in (pcode(index), psoft(index), pstate(index), pext(index), perase(index), ptp(index)):
            got = await bench.read(address)
            bench.check(got == 0, f"profile register {address:#05x} resets to {got:#x}")

    # STATUS resets to 0 in the map, yet INPUT_IDLE is defined as "no frame open", which holds after reset
    status = await bench.read(STATUS)
    bench.check(status & ~STATUS_INPUT_IDLE == 0, f"STATUS resets to {status:#x}")
    dut._log.info("STATUS after reset reads %#x (INPUT_IDLE %d)", status, status >> 3 & 1)
    await bench.read(STAT_CLEAR)
    await bench.finish(stats=False)


@cocotb.test()
async def test_register_access(dut):
    bench = await start_bench(dut)
    rng = bench.rng

    # read-write fields and reserved bits
    for address, mask in RW_MASKS.items():
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await bench.write(address, value)
            if address == CTRL and value & CTRL_FLUSH:
                # a flush with nothing in flight reads FLUSH 1 until it ends, within 64 cycles
                start = bench.cycle
                while (await bench.read(CTRL)) & CTRL_FLUSH:
                    bench.check(bench.cycle - start < 64, "flush with nothing in flight still running")
                bench.model.irq_status |= IRQ_FLUSH_DONE
            got = await bench.read(address)
            bench.check(got == value & mask, f"{address:#05x}: wrote {value:#x}, read {got:#x}, mask {mask:#x}")
    await bench.write(CTRL, 0)
    for index in (0, 7, 15):
        for value in (0xFFFFFFFF, rng.getrandbits(32)):
            await bench.write(pcode(index), value)
            bench.check(await bench.read(pcode(index)) == value, f"PCODE {index} does not hold {value:#x}")
            await bench.write(psoft(index), value)
            got = await bench.read(psoft(index))
            bench.check(got == value & PSOFT_MASK, f"PSOFT {index}: wrote {value:#x}, read {got:#x}")
            await bench.write(pext(index), value)
            got = await bench.read(pext(index))
            bench.check(got == value & PEXT_MASK, f"PEXT {index}: wrote {value:#x}, read {got:#x}")
            await bench.write(perase(index), value)
            got = await bench.read(perase(index))
            bench.check(got == value & PERASE_MASK, f"PERASE {index}: wrote {value:#x}, read {got:#x}")
            await bench.write(ptp(index), value)
            got = await bench.read(ptp(index))
            bench.check(got == value & PTP_MASK, f"PTP {index}: wrote {value:#x}, read {got:#x}")

    # EXT_BASE_LO bits [11:0] take a write without an error and read 0
    await bench.write(EXT_BASE_LO, 0x0000_0FFF)
    got = await bench.read(EXT_BASE_LO)
    bench.check(got == 0, f"EXT_BASE_LO reads {got:#x} after a write of 0xFFF")

    # RING_LOG2 takes 6 to 16 only
    for value in range(6, 17):
        await bench.write(RING_LOG2, value)
        bench.check(await bench.read(RING_LOG2) == value, f"RING_LOG2 does not hold {value}")
    for value in (0, 5, 17, 31, 0x3F1):
        await bench.write(RING_LOG2, value, expect_error=True)
        got = await bench.read(RING_LOG2)
        bench.check(got == 16, f"RING_LOG2 changed to {got} by the refused value {value:#x}")

    # read-only registers ignore writes without an error
    for address in READ_ONLY + [pstate(3)]:
        before = await bench.read(address)
        await bench.write(address, rng.getrandbits(32) | 1)
        got = await bench.read(address)
        bench.check(got == before, f"read-only {address:#05x} changed from {before:#x} to {got:#x}")

    # unmapped addresses and partial strobes answer pslverr and change nothing
    for address in UNMAPPED:
        await bench.read(address, expect_error=True)
        await bench.write(address, 0xFFFFFFFF, expect_error=True)
    await bench.write(SCREEN_THR, 0x40)
    for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
        await bench.write(SCREEN_THR, 0x99, expect_error=True, strobe=strobe)
        got = await bench.read(SCREEN_THR)
        bench.check(got == 0x40, f"SCREEN_THR became {got:#x} by a write with pstrb {strobe:#x}")
    await bench.write(pcode(2), 0x11111111)
    await bench.write(pcode(2), 0x22222222, expect_error=True, strobe=0x3)
    bench.check(await bench.read(pcode(2)) == 0x11111111, "PCODE changed by a partial write")
    await bench.write(pext(2), pext_value(1, 0x2C))
    await bench.write(EXT_BASE_LO, 0x1234_5000)
    for strobe in (0x0, 0x1, 0x3, 0xE):
        await bench.write(pext(2), 0, expect_error=True, strobe=strobe)
        await bench.write(EXT_BASE_LO, 0xFFFF_F000, expect_error=True, strobe=strobe)
    bench.check(await bench.read(pext(2)) == pext_value(1, 0x2C), "PEXT changed by a partial write")
    await bench.write(perase(2), 0x0601)
    for strobe in (0x0, 0x1, 0x3, 0xE):
        await bench.write(perase(2), 0x3F00, expect_error=True, strobe=strobe)
    bench.check(await bench.read(perase(2)) == 0x0601, "PERASE changed by a partial write")
    await bench.write(ptp(2), 0x5)
    for strobe in (0x0, 0x1, 0x3, 0xE):
        await bench.write(ptp(2), 0x2, expect_error=True, strobe=strobe)
    bench.check(await bench.read(ptp(2)) == 0x5, "PTP changed by a partial write")
    bench.check(await bench.read(EXT_BASE_LO) == 0x1234_5000, "EXT_BASE_LO changed by a partial write")

    # paddr[1:0] are ignored
    await bench.write(SCREEN_THR | 3, 0x5A)
    bench.check(await bench.read(SCREEN_THR | 1) == 0x5A, "paddr[1:0] are not ignored")

    # no wait states outside reset
    bench.check(max(bench.apb_waits) == 0, f"an access took {max(bench.apb_waits)} wait states")
    await bench.finish(stats=False, irq=False)


@cocotb.test()
async def test_irq_w1c(dut):
    bench = await start_bench(dut, b_latency=1)
    await standard_setup(bench, {4: GOOD})
    rng = bench.rng

    # a failing word sets RECORD and FAILED, the commit COMPILE_DONE, an invalid frame DROP
    codeword = encode(GOOD, random_message(rng, GOOD.k))
    broken = channel.plant_errors(channel.clean_llrs(codeword), codeword, list(range(10)), __import__("numpy").random.default_rng(1))
    bench.send_beats(frame_beats([broken, channel.clean_llrs(codeword)], profile=4))
    bench.send_beats(frame_beats([channel.clean_llrs(codeword)] * 2, profile=9))
    await bench.drain()
    for _ in range(20):
        await RisingEdge(dut.clk)
    expected = IRQ_RECORD | IRQ_FAILED | IRQ_DROP | IRQ_COMPILE_DONE
    bench.check(bench.model.words[0].record.status == STATUS_FAILED, "model: the broken word is not FAILED")
    status = await bench.read(IRQ_STATUS)
    bench.check(status == expected, f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    bench.check(int(dut.irq.value) == 0, "irq high with IRQ_ENABLE 0")

    # irq follows IRQ_STATUS & IRQ_ENABLE
    for enable in (IRQ_DROP, 1 << 6, IRQ_RECORD | IRQ_FAILED, 0x7F, 0):
        await bench.write(IRQ_ENABLE, enable)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        bench.check(int(dut.irq.value) == int(bool(status & enable)),
                    f"irq {int(dut.irq.value)} with status {status:#x} and enable {enable:#x}")

    # write 1 clears only the bits written
    await bench.write(IRQ_ENABLE, 0x7F)
    await bench.write(IRQ_STATUS, IRQ_FAILED | 1 << 6 | 0xFFFFFF80)
    got = await bench.read(IRQ_STATUS)
    bench.check(got == expected & ~IRQ_FAILED, f"IRQ_STATUS {got:#x} after clearing FAILED")
    await bench.write(IRQ_STATUS, 0)
    bench.check(await bench.read(IRQ_STATUS) == expected & ~IRQ_FAILED, "writing 0 changed IRQ_STATUS")
    await bench.write(IRQ_STATUS, 0x7F)
    bench.check(await bench.read(IRQ_STATUS) == 0, "IRQ_STATUS not cleared by writing 1s")
    await RisingEdge(dut.clk)
    bench.check(int(dut.irq.value) == 0, "irq stays high after the clear")

    # Set against clear. A record's B response is held and then released so that its
    # handshake lands at a swept offset from the access phase of the clear. RECORD is set
    # 4 edges after the handshake, so a handshake 5 or more edges before the clear is
    # cleared, and from 4 edges before on the event meets or follows the clear and stays.
    await bench.program_profile(5, GOOD.with_(depth=1))
    # the consumer's CONS_IDX writes would delay the clear behind the APB lock
    bench.consumer.cancel()
    release = {"cycle": 1 << 40}
    bench.monitor.b_hold = lambda burst, cycle: hasattr(burst, "record") and cycle < release["cycle"]
    results = []
    for offset in range(-7, 3):
        release["cycle"] = 1 << 40
        await bench.write(IRQ_STATUS, 0x7F)
        bench.send_beats(frame_beats([channel.clean_llrs(codeword)], profile=5, tag=offset & 0xFFFF))
        total = len(bench.model.words) + 1
        await bench.wait_for(lambda: len(bench.record_bursts) >= total and bench.monitor.b_queue,
                             "a record held for its response")
        now = bench.cycle + 8
        release["cycle"] = now + 2 + offset
        # wait on falling edges, where the monitor has counted the rising edge, so the
        # clear's access phase is taken at edge now + 3 exactly
        while bench.cycle < now:
            await FallingEdge(dut.clk)
        await bench.write(IRQ_STATUS, IRQ_RECORD)
        for _ in range(10):
            await RisingEdge(dut.clk)
        handshake = bench.record_bursts[-1].b_cycle
        results.append((offset, handshake - (now + 3), (await bench.read(IRQ_STATUS)) & IRQ_RECORD))
    bench.monitor.b_hold = None
    dut._log.info("RECORD after the clear, as (offset, response edge - clear edge, bit): %s", results)
    bench.check(all(value == (IRQ_RECORD if delta >= -4 else 0) for _, delta, value in results),
                f"RECORD by offset {results}, expected set from a handshake 4 edges before the clear on")
    await bench.finish(stats=False, irq=False)


@cocotb.test()
async def test_profile_compile_accept(dut):
    bench = await start_bench(dut)
    await bench.setup_output()
    rng = bench.rng
    shapes = {
        0: ProfileFields(poly=0x2B, fcr=1, n=24, k=20, depth=1, budget=100, max_list=4, stop_rule=1, overload=1),
        9: ProfileFields(poly=0xC3, fcr=99, n=64, k=32, depth=2, max_list=0),
        15: ProfileFields(poly=0x1D, fcr=255, n=3, k=1, depth=8),
    }
    for index, fields in shapes.items():
        start = bench.cycle
        await bench.write(pcode(index), fields.pcode)
        await bench.write(psoft(index), fields.psoft)
        bench.model.table.write(index, fields)
        await bench.write(PROFILE_COMMIT, index)
        commit_cycle = bench.cycle
        busy = await bench.read(PROFILE_COMMIT)
        bench.check(busy & 0xF == index, f"PROFILE_COMMIT reads {busy:#x} after committing {index}")
        value = await bench.wait_compile(index)
        took = bench.cycle - commit_cycle
        bench.check(took <= 300 + 8, f"compile of profile {index} took about {took} cycles")
        bench.check(value == STATE_VALID, f"PSTATE {index} reads {value:#x}")
        after = await bench.read(PROFILE_COMMIT)
        bench.check(after == index, f"PROFILE_COMMIT reads {after:#x} after the compile")
        del start

    # derived constants seen through the encoder and the decoder
    await bench.enable(soft=True, enc=True)
    bench.consumer = cocotb.start_soon(bench.run_consumer())
    expected = []
    for index, fields in shapes.items():
        message = random_message(rng, fields.k)
        bench.send_message(index, message)
        expected.append(encode(fields, message))
        codeword = encode(fields, message)
        llrs = [channel.clean_llrs(codeword)] * fields.depth
        if fields.n > 3:
            llrs = [channel.plant_errors(llrs[0], codeword, [1, 2], __import__("numpy").random.default_rng(index),
                                         magnitude=3)] + llrs[1:]
        bench.send_beats(frame_beats(llrs, profile=index, tag=index))
    await bench.drain()
    await bench.wait_for(lambda: sum(1 for b in bench.monitor.enc_out if b[1]) >= len(expected), "encoder output")
    got = split_codewords(bench.monitor.enc_out)
    bench.check(got == expected, f"encoder output {got} differs from {expected}")
    await bench.finish()


def split_codewords(beats):
    words, current = [], []
    for data, last, _ in beats:
        current.append(data)
        if last:
            words.append(current)
            current = []
    return words


@cocotb.test()
async def test_profile_compile_reject_rules(dut):
    bench = await start_bench(dut)
    cases = [
        (GOOD.with_(n=1, k=0, depth=0, poly=0), REJECT_N_RANGE),
        (GOOD.with_(n=0, k=0), REJECT_N_RANGE),
        (GOOD.with_(n=40, k=33, depth=9, poly=0x1C), REJECT_NK_ODD),
        (GOOD.with_(n=40, k=40), REJECT_NK_RANGE),
        (GOOD.with_(n=100, k=64, max_list=7), REJECT_NK_RANGE),
        (GOOD.with_(n=10, k=12), REJECT_NK_RANGE),
        (GOOD.with_(n=2, k=0, depth=0), REJECT_K_ZERO),
        (GOOD.with_(depth=0, poly=0x1C), REJECT_DEPTH),
        (GOOD.with_(depth=9), REJECT_DEPTH),
        (GOOD.with_(poly=0x1C, max_list=5), REJECT_POLY),
        (GOOD.with_(poly=0x1B), REJECT_POLY),
        (GOOD.with_(poly=0x00), REJECT_POLY),
        (GOOD.with_(max_list=5), REJECT_LIST),
        (GOOD.with_(max_list=7), REJECT_LIST),
        (GOOD.with_(n=3, k=1, depth=8, max_list=4), 0),
        # rule 8 after rule 7, whatever ERASE_EN is
        (GOOD.with_(erase_en=1, erase_max=6), 0),
        (GOOD.with_(erase_en=1, erase_max=7), REJECT_ERASE_MAX),
        (GOOD.with_(erase_en=0, erase_max=7), REJECT_ERASE_MAX),
        (GOOD.with_(erase_en=1, erase_max=63), REJECT_ERASE_MAX),
        (GOOD.with_(erase_en=1, erase_max=9, max_list=5), REJECT_LIST),
        (GOOD.with_(n=3, k=1, erase_en=1, erase_max=0), 0),
        (GOOD.with_(n=3, k=1, erase_en=1, erase_max=1), REJECT_ERASE_MAX),
        # rule 9 last: TP_ETA up to 4, and up to N - ERASE_MAX with ERASE_EN, N without
        (GOOD.with_(tp_eta=4), 0),
        (GOOD.with_(tp_eta=5), REJECT_TP_ETA),
        (GOOD.with_(tp_eta=7, erase_en=1, erase_max=6), REJECT_TP_ETA),
        (GOOD.with_(n=3, k=1, tp_eta=3), 0),
        (GOOD.with_(n=3, k=1, tp_eta=4), REJECT_TP_ETA),
        (GOOD.with_(n=33, k=1, erase_en=1, erase_max=30, tp_eta=3), 0),
        (GOOD.with_(n=33, k=1, erase_en=1, erase_max=30, tp_eta=4), REJECT_TP_ETA),
        (GOOD.with_(n=33, k=1, erase_en=0, erase_max=30, tp_eta=4), 0),
        (GOOD.with_(tp_eta=6, max_list=5), REJECT_LIST),
        (GOOD.with_(tp_eta=6, erase_max=7), REJECT_ERASE_MAX),
        (GOOD.with_(tp_eta=6, depth=0), REJECT_DEPTH),
    ]
    for number, (fields, reason) in enumerate(cases):
        index = number % 16
        await bench.program_profile(index, fields)
        value = await bench.read(pstate(index))
        want_state = STATE_VALID if reason == 0 else STATE_INVALID
        bench.check(value == want_state | reason << 4,
                    f"case {number} ({fields}): PSTATE {value:#x}, expected reason {reason}")

    # a rejected commit invalidates a valid profile, and a later good commit restores it
    await bench.program_profile(3, GOOD)
    await bench.program_profile(3, GOOD.with_(depth=0))
    bench.check(await bench.read(pstate(3)) == STATE_INVALID | REJECT_DEPTH << 4, "profile 3 not invalid")
    await bench.program_profile(3, GOOD)
    bench.check(await bench.read(pstate(3)) == STATE_VALID, "profile 3 not valid again")
    bench.check((await bench.read(IRQ_STATUS)) & IRQ_COMPILE_DONE, "COMPILE_DONE not set")
    await bench.finish(stats=False, irq=False)


@cocotb.test()
async def test_commit_while_busy(dut):
    bench = await start_bench(dut)
    await bench.write(pcode(1), GOOD.pcode)
    await bench.write(psoft(1), GOOD.psoft)
    await bench.write(pcode(2), GOOD.pcode)
    await bench.write(psoft(2), GOOD.psoft)
    await bench.write(pext(1), pext_value(1, 0x21))
    await bench.write(ptp(1), 3)
    bench.model.table.write(1, GOOD.with_(tp_eta=3))
    await bench.write(PROFILE_COMMIT, 1)
    busy = await bench.read(PROFILE_COMMIT)
    status = await bench.read(STATUS)
    state = await bench.read(pstate(1))
    await bench.write(PROFILE_COMMIT, 2, expect_error=True)
    await bench.write(PROFILE_COMMIT, 1, expect_error=True)

    # registers stay served during the compile, and staging writes reach only the next commit
    await bench.write(pcode(1), GOOD.with_(k=30).pcode)
    bench.check(await bench.read(pcode(1)) == GOOD.with_(k=30).pcode, "PCODE write during a compile lost")
    await bench.write(pext(1), pext_value(0, 0x5E))
    bench.check(await bench.read(pext(1)) == pext_value(0, 0x5E), "PEXT write during a compile lost")
    await bench.write(ptp(1), 1)
    bench.check(await bench.read(ptp(1)) == 1, "PTP write during a compile lost")
    still = await bench.read(pstate(1))
    bench.check(busy == 1 | 1 << 8, f"PROFILE_COMMIT reads {busy:#x} during the compile")
    bench.check(status & STATUS_COMPILE_BUSY, f"STATUS {status:#x} without COMPILE_BUSY during the compile")
    bench.check(state & 3 == 2, f"PSTATE 1 reads {state:#x} during the compile")
    bench.check(still & 3 == 2, f"PSTATE 1 reads {still:#x} after the PEXT write, the compile ended too early")
    await bench.wait_compile(1)
    bench.check(await bench.read(pstate(2)) == 0, "the refused commit changed profile 2")
    after = await bench.read(PROFILE_COMMIT)
    bench.check(after == 1, f"PROFILE_COMMIT reads {after:#x} after the refused commit")

    # the compiled entry took PEXT as it stood at the commit, and staging keeps the later write
    entry = table_entry(int(dut.prof_table.value), 1)
    bench.check((entry["ext_en"], entry["beta"]) == (1, 0x21),
                f"compiled EXT_EN {entry['ext_en']} BETA {entry['beta']:#x}, expected 1 and 0x21 from the commit")
    bench.check(await bench.read(pext(1)) == pext_value(0, 0x5E), "PEXT staging lost after the compile")
    bench.check(entry["tp_eta"] == 3, f"compiled TP_ETA {entry['tp_eta']}, expected 3 from the commit")
    bench.check(await bench.read(ptp(1)) == 1, "PTP staging lost after the compile")
    await bench.finish(stats=False, irq=False)


@cocotb.test()
async def test_first_cycle_access_after_reset(dut):
    bench = await start_bench(dut)
    await bench.write(CONS_IDX, 0x1234)
    await bench.write(SCREEN_THR, 0x77)

    # read with its setup phase in the first cycle after rst_n rises
    await bench.reset()
    rdata, error, waits = await bench.apb(ID, setup_now=True)
    bench.check(rdata == 0x43520100 and not error,
                f"ID read with its setup in the first cycle after reset gave {rdata:#x}, pslverr {int(error)}, {waits} wait states")
    dut._log.info("read in the first cycle after reset: %d wait states", waits)
    bench.check(await bench.read(CONS_IDX) == 0, "CONS_IDX survived the reset")
    bench.check(await bench.read(SCREEN_THR) == 0x18, "SCREEN_THR survived the reset")

    # write in the first cycle after release
    await bench.reset()
    _, error, waits = await bench.apb(SCREEN_THR, 0x33, write=True, setup_now=True)
    bench.check(not error, "first write answered pslverr")
    dut._log.info("write in the first cycle after reset: %d wait states", waits)
    rdata, error, waits = await bench.apb(SCREEN_THR)
    bench.check(rdata == 0x33 and not error and waits == 0, f"read back {rdata:#x}, {waits} wait states")
    await bench.finish(stats=False, irq=False)


# Test-pattern counters

FALLBACK = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=1, max_list=0, tp_eta=2)


def fallback_llrs(codeword, rng, wrong, magnitude=20, weak_bit=True):
    """LLRs with ``wrong`` whole-symbol errors away from symbol 0 and, with ``weak_bit``, bit 3 of symbol 0
    inverted at magnitude 1, so that the word is t + 1 errors away and one test pattern brings it back."""
    generator = np.random.default_rng(rng.randrange(1 << 30))
    llrs = channel.clean_llrs(codeword, magnitude)
    positions = generator.choice(np.arange(1, len(codeword)), wrong, replace=False)
    llrs = channel.plant_errors(llrs, codeword, positions, generator, magnitude=magnitude)
    if weak_bit:
        llrs[0][3] = 1 if llrs[0][3] < 0 else -1
    return llrs


@cocotb.test()
async def test_fallback_counters_and_stat_clear(dut):
    """Words of a MAX_LIST 0 profile with TP_ETA 2: released, refused by the screen and undecoded by the
    fallback. Every TP counter is checked against the model, then cleared by STAT_CLEAR."""
    bench = await start_bench(dut)
    await standard_setup(bench, {6: FALLBACK}, screen=24)
    rng = bench.rng
    for _ in range(3):
        codeword = encode(FALLBACK, random_message(rng, FALLBACK.k))
        bench.send_beats(frame_beats([fallback_llrs(codeword, rng, 4)], profile=6, tag=len(bench.model.words)))
    # two strong errors: corrected on the hard path, screened there and refused again by the fallback
    codeword = encode(FALLBACK, random_message(rng, FALLBACK.k))
    bench.send_beats(frame_beats([fallback_llrs(codeword, rng, 2, magnitude=28, weak_bit=False)], profile=6, tag=3))
    # nine errors: no pattern of two flips comes within reach
    codeword = encode(FALLBACK, random_message(rng, FALLBACK.k))
    bench.send_beats(frame_beats([fallback_llrs(codeword, rng, 9, weak_bit=False)], profile=6, tag=4))
    await bench.drain()
    for _ in range(20):
        await RisingEdge(dut.clk)

    words = bench.model.words
    bench.check([w.outcome for w in words] == ["test-pattern"] * 5, f"model outcomes {[w.outcome for w in words]}")
    bench.check(all(w.record.path == PATH_SOFT and w.record.tp_route == 2 for w in words),
                "model: a word without path test-pattern")
    bench.check([w.record.status for w in words[:3]] == [STATUS_OK] * 3, "stimulus: a fallback word not OK")
    expected = {"TP_TAKEN": 5, "TP_OK": 3, "TP_SCREENED": 1, "TP_FAILED": 1, "TP_TURNED_AWAY": 0}
    bench.check({name: bench.model.stats[name] for name in TP_STATISTICS} == expected,
                f"model TP counters {bench.model.stats}")
    for name in TP_STATISTICS:
        value = await bench.read(STATISTICS[name])
        bench.check(value == expected[name], f"{name} reads {value}, expected {expected[name]}")
    escalated = await bench.read(STATISTICS["WORDS_ESCALATED"])
    bench.check(escalated == 0, f"WORDS_ESCALATED reads {escalated} with no engine dispatch")

    # the copy bank of take t holds the LLR sums of that word, bit b of position j in byte b
    for take in range(1, 4):
        array = bench.tp_copy_array(tp_copy_bank(take))
        bench.check(len(array) == 256 and len(array[0]) == 65, f"copy bank of take {take}: {len(array)} words "
                    f"of {len(array[0])} bits")
        llrs = bench.model.words[take].llrs
        for j in range(FALLBACK.n):
            value = int(array[j].value) & ((1 << 64) - 1)
            stored = [(value >> (8 * b) & 0xFF) - ((value >> (8 * b) & 0x80) << 1) for b in range(8)]
            if stored != [int(v) for v in llrs[j]]:
                bench.check(False, f"copy bank {tp_copy_bank(take)} position {j} holds {stored}, "
                            f"word {take} has {list(llrs[j])}")
                break

    await bench.write(STAT_CLEAR, 1)
    bench.model.stats = {name: 0 for name in bench.model.stats}
    for name, address in STATISTICS.items():
        value = await bench.read(address)
        bench.check(value == 0, f"{name} reads {value} after STAT_CLEAR")
    await bench.finish()
