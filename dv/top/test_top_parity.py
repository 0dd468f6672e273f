"""Parity flips deposited into the frame buffer, the hard word buffer and the retention store."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import channel
from model.hard import STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_POISONED, FLAG_RETRIED
from model.top_model import IRQ_PARITY, frame_beats

from codes import encode
from tb import IRQ_STATUS, random_message, start_bench, standard_setup

FIELDS = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2)
PARITY_ERRORS = 0x0C0


def flip_parity(memory, address, width):
    word = int(memory[address].value)
    memory[address].value = word ^ (1 << width)


async def wait_written(bench, memory, address, mask, value, bound=3000):
    for _ in range(bound):
        await RisingEdge(bench.dut.clk)
        if int(memory[address].value) & mask == value:
            return
    raise AssertionError(f"memory word {address} never took {value:#x}")


def two_error_frame(bench, fields):
    rng = bench.rng
    generator = np.random.default_rng(rng.randrange(1 << 30))
    llrs = []
    for _ in range(fields.depth):
        codeword = encode(fields, random_message(rng, fields.k))
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, [3, 30], generator, magnitude=2))
    return llrs


async def check_parity_outcome(bench, poisoned):
    await bench.finish(skip_stats=("PARITY_ERRORS",))
    count = await bench.read(PARITY_ERRORS)
    bench.check(count >= 1 + int(poisoned), f"PARITY_ERRORS {count}")
    bench.dut._log.info("PARITY_ERRORS %d; record of the word %s", count, bench.model.words[0].seen)
    if bench.errors:
        raise AssertionError(bench.errors[0])


@cocotb.test()
async def test_parity_frame_buffer(dut):
    bench = await start_bench(dut)
    await standard_setup(bench, {2: FIELDS})
    llrs = two_error_frame(bench, FIELDS)

    def poison(word):
        bench.model.mark_poisoned(word)
        word.loose = ("path", "retried")
        word.slot_unchecked = True
    bench.fixups[0] = poison
    bench.send_beats(frame_beats(llrs, profile=2, tag=1))

    # beat 10 is symbol 5 of codeword 0, in bank 0, sub-bank 0
    memory = dut.u_deinterleave.g_bank[0].g_sub[0].u_ram.mem
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) >= 13, "beat 10 to be written")
    flip_parity(memory, 10, 48)
    await bench.drain()
    bench.check(bench.records and bench.records[0].flags & FLAG_POISONED, "word 0 is not poisoned")
    await check_parity_outcome(bench, poisoned=True)


@cocotb.test()
async def test_parity_hard_buffer_retry(dut):
    fields = FIELDS.with_(depth=1)
    bench = await start_bench(dut)
    await standard_setup(bench, {2: fields})
    llrs = two_error_frame(bench, fields)

    def retried(word):
        bench.model.mark_retried(word)
    bench.fixups[0] = retried
    bench.send_beats(frame_beats(llrs, profile=2, tag=2))

    # the last symbol of the first word, hard slot 0
    last = fields.n - 1
    hard = int(channel_hard(llrs[0][last]))
    reliability = int(np.abs(llrs[0][last]).min())
    memory = dut.u_correct.u_hard_buf.g_bank[0].u_ram.mem
    await wait_written(bench, memory, last, 0xFFFF, hard << 8 | reliability)
    flip_parity(memory, last, 16)
    await bench.drain()
    bench.check(bench.model.words[0].record.status == STATUS_OK, "model: the word is not OK")
    await check_parity_outcome(bench, poisoned=False)


@cocotb.test()
async def test_parity_hard_buffer_and_retention(dut):
    fields = FIELDS.with_(depth=1)
    bench = await start_bench(dut)
    await standard_setup(bench, {2: fields})
    llrs = two_error_frame(bench, fields)

    def poison(word):
        bench.model.mark_poisoned(word, retried=True)
        word.loose = ("path",)
        word.slot_unchecked = True
    bench.fixups[0] = poison
    bench.send_beats(frame_beats(llrs, profile=2, tag=3))

    last = fields.n - 1
    hard = int(channel_hard(llrs[0][last]))
    reliability = int(np.abs(llrs[0][last]).min())
    sums = sum((int(v) & 0xFF) << (8 * bit) for bit, v in enumerate(llrs[0][last]))
    retention = dut.u_retention.g_bank[0].u_ram.mem
    hard_buffer = dut.u_correct.u_hard_buf.g_bank[0].u_ram.mem
    await wait_written(bench, retention, last, (1 << 64) - 1, sums)
    flip_parity(retention, last, 64)
    await wait_written(bench, hard_buffer, last, 0xFFFF, hard << 8 | reliability)
    flip_parity(hard_buffer, last, 16)
    await bench.drain()
    await check_parity_outcome(bench, poisoned=True)


def channel_hard(octet):
    return sum(1 << bit for bit, v in enumerate(octet) if v < 0)
