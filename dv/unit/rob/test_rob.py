"""Reorder buffer and output DMA against the reference in rob_env."""

import random

import cocotb
from cocotb.triggers import FallingEdge

import rob_env
from rob_env import (ABORTED, EXT_BASE, EXT_SLOT_BYTES, FAILED, OK, PATH_HARD, PATH_SOFT,
                     RESP_DECERR, RESP_OKAY, RESP_SLVERR, ROB_DEPTH, Env, Result, add_extrinsic, check,
                     make_word, record_status)
from sizes import scaled


def new_env(dut, ring_log2=6, salt=0):
    return Env(dut, seed=random.getrandbits(32) ^ salt, ring_log2=ring_log2)


async def started(dut, ring_log2=6):
    env = new_env(dut, ring_log2)
    await env.reset()
    return env


def hard_word(env, k, status=OK, n=None):
    """A hard-path word, with extrinsic of n symbols when n is given."""
    word = make_word(env.rng, 0, soft_rate=0.0, aborted_rate=0.0, k=k)
    word.result = Result(status, PATH_HARD, corrected=3 if status == OK else 0)
    if n is not None:
        add_extrinsic(env.rng, word, n)
    return word


def soft_word(env, k, status=OK, n=None):
    word = make_word(env.rng, 0, soft_rate=1.0, aborted_rate=0.0, k=k)
    word.soft_source = 1
    word.result = Result(status, PATH_SOFT, corrected=5, list_size=2, passes=3)
    if n is not None:
        add_extrinsic(env.rng, word, n)
    return word


@cocotb.test()
async def test_random_out_of_order(dut):
    """Random words, results and data in any order, some rewritten by a soft source, ring of 64."""
    env = await started(dut)
    # 200 words in CI, 400 in make regress, and the second writes they need scale with them
    env.add_words(scaled(400, 200))
    await env.run_to_end()
    soft = sum(1 for w in env.words if len(w.writes) == 2)
    dut._log.info(f"{len(env.words)} words, {soft} written twice, {env.cycle} cycles, "
                  f"at most {env.max_outstanding} bursts outstanding")
    check(soft > scaled(50, 25), "too few words with a second data write")


@cocotb.test()
async def test_ring_sizes_wrap(dut):
    """Rings of 128 and 512 entries, each wrapped, with the consumer close behind."""
    env = await started(dut, ring_log2=7)
    # 150 and 530 words in CI, 300 and 700 in make regress: each ring still wraps
    small = scaled(300, 150)
    env.add_words(small)
    await env.run_to_end()
    # Ring size changes only with nothing in flight
    env.ring_log2 = 9
    env.ring_log2_port.set(9)
    env.add_words(scaled(700, 530), soft_rate=0.1)
    await env.run_to_end()
    check(env.next_seq - small > 512, "the larger ring did not wrap")


@cocotb.test()
async def test_address_carry(dut):
    """Bases just under a 4 GiB line, so that the slot and record addresses of
    a wrapping ring carry out of the bits that the index reaches and on into
    the upper word."""
    saved = rob_env.SLOT_BASE, rob_env.RING_BASE
    # index 8 and up carries out of bit 23 of a slot and bit 19 of a record
    rob_env.SLOT_BASE = 0x0000_0012_FFFF_F800
    rob_env.RING_BASE = 0x0000_0034_FFFF_FF80
    try:
        env = await started(dut)
        # 100 words in CI, 200 in make regress
        env.add_words(scaled(200, 100), soft_rate=0.1)
        await env.run_to_end()
        check(env.next_seq > 64, "the ring did not wrap")
    finally:
        rob_env.SLOT_BASE, rob_env.RING_BASE = saved


@cocotb.test()
async def test_slow_consumer(dut):
    """CONS_IDX held and then advanced slowly, so the window closes under traffic."""
    env = await started(dut)
    # 250 words in CI, 500 in make regress
    env.add_words(scaled(500, 250))
    env.consumer_rate = 0.02
    env.alloc_rate = 0.9

    blocked = 0
    toggle = env.cycle
    while not env.all_done():
        # Software stops reading for a while, then reads slowly
        if env.cycle >= toggle:
            env.consumer_enabled = not env.consumer_enabled
            toggle = env.cycle + (env.rng.randint(200, 2000) if env.consumer_enabled
                                  else env.rng.randint(500, 3000))
        await env.step()
        check(env.cycle < 600000, "slow consumer test did not finish")
        # Cycles in which entered words reach past the window
        if ((env.next_seq - env.cons) & 0xFFFFFFFF) > env.ring_size:
            blocked += 1
    await env.run(cycles=20)
    env.final_checks()
    check(blocked > 1000, f"window closed in only {blocked} cycles")


@cocotb.test()
async def test_long_stalls(dut):
    """wready, awready and bvalid each held off for 1,000 cycles under traffic."""
    env = await started(dut)
    env.add_words(250)
    await env.run(cycles=800)
    for name in ("w_stall_until", "aw_stall_until", "b_stall_until"):
        setattr(env, name, env.cycle + 1000)
        await env.run(cycles=1000)
        check(not env.all_done(), "traffic ended before the stall")
        await env.run(cycles=400)
    env.w_stall_until = env.aw_stall_until = env.b_stall_until = env.cycle + 1000
    await env.run(cycles=1000)
    await env.run_to_end()


@cocotb.test()
async def test_data_slverr(dut):
    """SLVERR and DECERR on data writes: those words FAILED with bus error, the rest unaffected."""
    env = await started(dut)
    # 150 words in CI, 300 in make regress; the errors injected scale with them
    env.add_words(scaled(300, 150))
    hit = set()

    def rule(burst):
        if burst["kind"] == "data" and burst["seq"] % 23 == 5:
            hit.add(burst["seq"])
            return RESP_SLVERR if burst["seq"] % 2 else RESP_DECERR
        return RESP_OKAY

    env.error_rule = rule
    await env.run_to_end()
    check(len(hit) >= scaled(10, 5), "too few data errors injected")
    for word in env.words:
        expect_error = word.seq in hit
        check(word.bus_error == expect_error, f"seq {word.seq} bus error {word.bus_error}")
        if expect_error:
            check(record_status(word) == FAILED, "bus error word not FAILED")
    dut._log.info(f"{len(hit)} words with data errors")


@cocotb.test()
async def test_record_slverr(dut):
    """SLVERR on a record write halts the output with PROD_IDX, DMA_ERR_SEQ and the interrupt."""
    env = await started(dut)
    env.add_words(200)
    bad_seq = 77

    def rule(burst):
        if burst["kind"] == "record" and burst["seq"] == bad_seq:
            return RESP_SLVERR
        return RESP_OKAY

    env.error_rule = rule
    await env.run(until=lambda: int(dut.dma_halted.value) == 1, limit=200000)
    halt_cycle = env.cycle
    await env.run(cycles=1000)
    check(int(dut.prod_idx.value) == bad_seq, f"PROD_IDX {int(dut.prod_idx.value)}, expected {bad_seq}")
    check(int(dut.dma_err_seq.value) == bad_seq, f"DMA_ERR_SEQ {int(dut.dma_err_seq.value)}")
    check(env.counts["irq_dma_error"] == 1, f"irq_dma_error pulsed {env.counts['irq_dma_error']} times")
    check(env.counts["irq_record"] == bad_seq, "records counted past the failed one")
    # Bursts already handed to the bus may finish; nothing new after that
    check(env.aw_after_halt <= 8, f"{env.aw_after_halt} AW handshakes after the halt")
    before = env.aw_after_halt
    await env.run(cycles=2000)
    check(env.aw_after_halt == before, "AW issued while halted")
    check(int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0, "bus busy while halted")
    check(int(dut.prod_idx.value) == bad_seq, "PROD_IDX moved while halted")
    dut._log.info(f"halted at cycle {halt_cycle}, {before} AW handshakes drained after it")


@cocotb.test()
async def test_record_slverr_restart(dut):
    """A restart after a failed record writes that record again first, then carries on."""
    env = await started(dut)
    # 100 words in CI, 200 in make regress
    env.add_words(scaled(200, 100))
    bad_seq = 41
    failures = []

    def rule(burst):
        if burst["kind"] == "record" and burst["seq"] == bad_seq and not failures:
            failures.append(env.cycle)
            return RESP_SLVERR
        return RESP_OKAY

    env.error_rule = rule
    await env.run(until=lambda: int(dut.dma_halted.value) == 1, limit=200000)
    await env.run(cycles=300)
    check(int(dut.prod_idx.value) == bad_seq, "PROD_IDX not at the failed record")
    env.restart_records(bad_seq)
    env.flush_restart.set(1)
    await env.step()
    env.flush_restart.set(0)
    await env.run_to_end()
    check(int(dut.dma_halted.value) == 0, "still halted after the restart")


@cocotb.test()
async def test_dr1_soft_after_held_hard(dut):
    """A word whose hard data waits on the closed window and whose soft data follows ends with the
    soft data under its record."""
    env = await started(dut)
    env.consumer_enabled = False
    # Fill the ring's window with finished records that software has not read
    for _ in range(ROB_DEPTH):
        env.add_word(hard_word(env, env.rng.randint(1, 253)))
    await env.run(until=lambda: int(dut.prod_idx.value) == ROB_DEPTH, limit=100000)
    # Seq 64 to 67: hard data held by the window; 65 and 67 then escalate
    targets = []
    for i in range(4):
        word = soft_word(env, 200 - 37 * i) if i % 2 else hard_word(env, 100 + i)
        env.add_word(word)
        targets.append(word)
    env.soft_delay = (300, 400)
    await env.run(until=lambda: all(len(w.writes) == (2 if w.soft_data else 1) for w in targets),
                  limit=100000)
    await env.run(cycles=100)
    check(all(w.bursts_issued == 0 for w in targets), "data written outside the window")
    check(int(dut.prod_idx.value) == ROB_DEPTH, "records written for words with held data")
    env.consumer_enabled = True
    await env.run_to_end()
    for word in targets:
        check(word.bursts_issued == len(word.writes), "data writes missing")
    for word in targets[1::2]:
        slot = env.read_memory(0x0000_0012_3400_0000 + 256 * (word.seq % 64), word.k)
        check(slot == word.soft_data, f"slot of seq {word.seq} does not hold the soft data")


@cocotb.test()
async def test_parity_error(dut):
    """A flipped bit in the data queue poisons the word: FAILED with the poisoned flag."""
    env = await started(dut)
    env.consumer_enabled = False
    for _ in range(ROB_DEPTH):
        env.add_word(hard_word(env, env.rng.randint(1, 253)))
    await env.run(until=lambda: int(dut.prod_idx.value) == ROB_DEPTH, limit=100000)
    target = env.add_word(hard_word(env, 150))
    await env.run(until=lambda: len(target.writes) == 1, limit=10000)
    await env.run(cycles=10)
    # The only word queued at source 0 is the target; flip a data bit of every beat
    memory = dut.u_dma.g_src[0].u_pack.u_queue_ram.mem
    for address in range(64):
        memory[address].value = int(memory[address].value) ^ (1 << 9)
    target.poisoned = True
    # The burst still goes out, with the flipped bit
    target.writes[0] = bytes(b ^ (2 if i % 16 == 1 else 0) for i, b in enumerate(target.writes[0]))
    env.consumer_enabled = True
    env.add_words(30)
    await env.run_to_end()
    check(env.counts["parity_error"] == 10, f"{env.counts['parity_error']} parity errors for 10 beats")
    check(record_status(target) == FAILED, "poisoned word not FAILED")


@cocotb.test()
async def test_pack_zeroed_lanes(dut):
    """A word of 12 bytes after one of 32 from the same source: the stored last beat of the second
    word has zeros in lanes 12 to 15, and the packer reports no parity error."""
    env = await started(dut)
    env.hard_delay = (0, 0)
    pack = dut.u_dma.g_src[0].u_pack
    memory = pack.u_queue_ram.mem

    # Nonzero bytes 28 to 31 of the first word, which sit in the lanes that
    # the second word's last beat must clear
    first = hard_word(env, 32)
    first.hard_data = bytes(env.rng.randint(1, 255) for _ in range(32))
    second = hard_word(env, 12)
    env.add_word(first)
    env.add_word(second)

    parity_cycles = []

    def watch_parity():
        value = pack.pack_dma_parity_error.value
        if not value.is_resolvable or int(value):
            parity_cycles.append((env.cycle, str(value)))
        return False

    # The records and data are checked as they go out, and the counts at the end
    await env.run(until=lambda: watch_parity() or env.all_done(), limit=20000)
    await env.run(cycles=20, until=watch_parity)
    env.final_checks()

    check(first.write_cycles[0] < second.write_cycles[0], "the 12-byte word reached source 0 first")
    check(int(pack.write_slot_q.value) == 2, "source 0 did not fill exactly slots 0 and 1")
    check(not parity_cycles, f"packer parity error in cycles {parity_cycles[:4]}")

    # Slot 1, beat 0, parity in bit 128
    entry = memory[16].value
    check(entry.is_resolvable, f"stored last beat of the 12-byte word is not known: {entry}")
    stored = int(entry)
    data = stored & ((1 << 128) - 1)
    for lane in range(16):
        got = (data >> (8 * lane)) & 0xFF
        want = second.hard_data[lane] if lane < 12 else 0
        check(got == want, f"stored last beat lane {lane}: {got:#04x}, expected {want:#04x}")
    check(stored >> 128 == bin(data).count("1") % 2, "stored parity bit does not match the beat")
    check(env.counts["parity_error"] == 0, f"{env.counts['parity_error']} parity errors at the output")


@cocotb.test()
async def test_alloc_full(dut):
    """64 words in flight fill the reorder buffer; the 65th waits for the first record's OKAY."""
    env = await started(dut)
    env.result_delay = (2000, 2000)
    env.alloc_rate = 1.0
    env.add_words(80, soft_rate=0.0, aborted_rate=0.0)
    await env.run(cycles=600)
    check(len(env.by_seq) == ROB_DEPTH, f"{len(env.by_seq)} words allocated, expected {ROB_DEPTH}")
    check(int(dut.rob_entry_alloc_ready.value) == 0, "allocation ready with 64 words in flight")
    env.result_delay = (1, 30)
    await env.run_to_end()


@cocotb.test()
async def test_latency_and_outstanding(dut):
    """Cycles from a word's last byte to its AW handshake on an idle bus, and the burst limit."""
    env = await started(dut)
    env.aw_ready_rate = env.w_ready_rate = 1.0
    env.alloc_rate = 1.0
    env.src_rate = [1.0, 1.0, 1.0, 1.0]
    for _ in range(20):
        env.add_word(hard_word(env, 16))
    await env.run_to_end()
    low = min(env.latencies)
    dut._log.info(f"last byte to AW handshake: {low} to {max(env.latencies)} cycles")
    check(low == 5, f"best latency {low} cycles, expected 5")
    # Slow responses keep bursts outstanding
    env.b_delay = (60, 80)
    env.add_words(60, soft_rate=0.0, aborted_rate=0.0)
    await env.run_to_end()
    dut._log.info(f"at most {env.max_outstanding} bursts outstanding")
    # test_outstanding_bursts_limit of test_rob_rate checks that the limit is reached
    check(env.max_outstanding <= 32, f"at most {env.max_outstanding} bursts outstanding, limit 32")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset under traffic quiets the bus at once, and the block then starts again from seq 0."""
    env = await started(dut)
    env.add_words(100)
    await env.run(cycles=2500)
    check(len(env.by_seq) > 20 and not env.all_done(), "no traffic in flight at the reset")
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        check(int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0
              and int(dut.m_axi_bready.value) == 0, "AXI valid or bready high in reset")
        check(int(dut.rob_entry_alloc_ready.value) == 1 and int(dut.rob_entry_seq.value) == 0,
              "reorder buffer not cleared in reset")
        check(int(dut.prod_idx.value) == 0 and int(dut.dma_halted.value) == 0, "output not cleared in reset")
    # The interconnect is reset with the block, so the subordinate starts afresh too
    env = new_env(dut, salt=1)
    await env.reset(start_clock=False)
    # 60 words after the reset in CI, 150 in make regress
    env.add_words(scaled(150, 60))
    await env.run_to_end()


async def flush(env, length):
    """A flush as the sequencer drives it: the mark in its first cycle and the level throughout."""
    env.flushing = True
    env.mark_pending = True
    await env.run(cycles=length)
    env.flushing = False


@cocotb.test()
async def test_flush_under_traffic(dut):
    """Flushes under traffic: words without a result at the mark and words allocated during the
    flush complete ABORTED, final words keep their outcome, a bus error still makes a word FAILED."""
    env = await started(dut)
    # 300 words in CI, 600 in make regress
    env.add_words(scaled(600, 300))

    def rule(burst):
        if burst["kind"] == "data" and env.rng.random() < 0.03:
            return RESP_SLVERR
        return RESP_OKAY

    env.error_rule = rule
    for _ in range(4):
        await env.run(cycles=env.rng.randint(200, 800), until=lambda: not env.to_allocate)
        await flush(env, env.rng.randint(1, 300))
    await env.run_to_end()
    flushed = sum(1 for w in env.words if w.flush_aborted)
    aborted = sum(1 for w in env.words if record_status(w) == ABORTED)
    bus_over_flush = sum(1 for w in env.words if w.flush_aborted and w.bus_error)
    dut._log.info(f"{flushed} words marked by flushes, {aborted} ABORTED records, {bus_over_flush} "
                  f"marked words FAILED by a bus error")
    check(flushed > 50, "too few words marked by the flushes")
    check(env.counts["word_aborted"] == aborted, "word_aborted count")


@cocotb.test()
async def test_erasure_fields(dut):
    """ERASED and ERASE_LIMIT follow each word's result, and are 0 on ABORTED records and on
    words that a flush aborted before a bus error made them FAILED, whatever the result said."""
    env = await started(dut)
    # 300 words in CI, 600 in make regress
    env.add_words(scaled(600, 300))

    def rule(burst):
        if burst["kind"] == "data" and env.rng.random() < 0.05:
            return RESP_SLVERR
        return RESP_OKAY

    env.error_rule = rule
    for _ in range(4):
        await env.run(cycles=env.rng.randint(200, 800), until=lambda: not env.to_allocate)
        await flush(env, env.rng.randint(1, 300))
    await env.run_to_end()
    words = [w for w in env.words if w.seq is not None]
    carried = sum(1 for w in words if record_status(w) != ABORTED and w.result.erasures
                  and not w.flush_aborted and w.result.status != ABORTED)
    limited = sum(1 for w in words if w.result.erase_limit and record_status(w) == FAILED
                  and not w.flush_aborted)
    dropped = sum(1 for w in words if record_status(w) == ABORTED and w.result.erasures)
    failed_after_flush = sum(1 for w in words if w.flush_aborted and w.bus_error)
    dut._log.info(f"{carried} records with ERASED, {limited} with ERASE_LIMIT, {dropped} ABORTED "
                  f"records whose result had erasures, {failed_after_flush} flushed words FAILED by a "
                  f"bus error")
    # the counts scale with the words: half of them in CI
    check(carried > scaled(50, 25) and limited > scaled(10, 5), "too few records with erasure fields")
    check(dropped > scaled(5, 2), "too few ABORTED records whose result carried erasures")
    check(failed_after_flush > 0, "no flushed word made FAILED by a bus error")


@cocotb.test()
async def test_flush_halted_output(dut):
    """A flush of a halted output: the restart writes the failed record again first, and the words
    still without a result complete ABORTED."""
    env = await started(dut)
    # 150 words in CI, 300 in make regress
    env.add_words(scaled(300, 150))
    bad_seq = 57
    failures = []

    def rule(burst):
        if burst["kind"] == "record" and burst["seq"] == bad_seq and not failures:
            failures.append(env.cycle)
            return RESP_SLVERR
        return RESP_OKAY

    env.error_rule = rule
    await env.run(until=lambda: int(dut.dma_halted.value) == 1, limit=200000)
    await env.run(cycles=200)
    check(int(dut.prod_idx.value) == bad_seq, "PROD_IDX not at the failed record")
    env.restart_records(bad_seq)
    env.flush_restart.set(1)
    env.flushing = True
    env.mark_pending = True
    await env.step()
    env.flush_restart.set(0)
    await env.run(cycles=400)
    env.flushing = False
    await env.run_to_end()
    check(int(dut.dma_halted.value) == 0, "still halted after the flush")
    aborted = sum(1 for w in env.words if record_status(w) == ABORTED)
    check(aborted > 0, "the flush aborted nothing")
    check(env.by_seq[bad_seq].record_written, "the failed record was not written again")


# ----------------------------------------------------------------------
# Extrinsic output


def ext_summary(env):
    words = [w for w in env.words if w.seq is not None]
    ext_words = sum(1 for w in words if w.ext_en)
    chunks = sum(w.ext_bursts_issued for w in words)
    valid = sum(1 for w in words if w.ext_en and record_status(w) == OK)
    wait = max(env.data_wait) if env.data_wait else 0
    return (f"{ext_words} extrinsic words, {chunks} chunks, {valid} records with EXT_VALID, "
            f"longest data wait {wait} extrinsic beats")


@cocotb.test()
async def test_ext_random(dut):
    """Mostly extrinsic words with random n, both engines, random bus: every chunk's address, length,
    strobes and symbols, production order per class, records after every response, EXT_VALID."""
    env = await started(dut)
    env.ext_rate = 0.8
    # 120 words in CI, 300 in make regress
    env.add_words(scaled(300, 120), soft_rate=0.35)
    await env.run_to_end()
    dut._log.info(ext_summary(env))
    twice = sum(1 for w in env.words if len(w.ext_writes) == 2)
    check(twice > 30, f"only {twice} words with a second extrinsic write")
    check(any(w.ext_en and w.n % 2 for w in env.words), "no word with odd n")


@cocotb.test()
async def test_ext_address_carry(dut):
    """An extrinsic base just under a 4 GiB line, so slot addresses carry into the upper word."""
    saved = rob_env.EXT_BASE
    rob_env.EXT_BASE = 0x0000_0056_FFFF_F000
    try:
        env = await started(dut)
        env.ext_rate = 1.0
        # 90 words in CI, 150 in make regress
        env.add_words(scaled(150, 90), soft_rate=0.1)
        await env.run_to_end()
        check(env.next_seq > 64, "the ring did not wrap")
    finally:
        rob_env.EXT_BASE = saved


@cocotb.test()
async def test_ext_class_order(dut):
    """With the AW channel stalled, a record, data and extrinsic chunks wait together, and they
    leave in that order: the record, then data in production order, then the chunks."""
    env = await started(dut)
    env.aw_ready_rate = env.w_ready_rate = 1.0
    env.alloc_rate = 1.0
    env.src_rate = [1.0, 1.0, 1.0, 1.0]
    env.ext_src_rate = [1.0, 1.0, 1.0, 1.0]
    env.hard_delay = (0, 0)
    first = env.add_word(hard_word(env, 16))
    first.hold_result = True
    await env.run(until=lambda: first.bursts_answered == 1, limit=2000)
    env.aw_stall_until = env.cycle + 100000
    stall = len(env.aw_log)
    ext_word = env.add_word(hard_word(env, 40, n=64))
    data_word = env.add_word(hard_word(env, 32))
    await env.run(until=lambda: len(data_word.writes) == 1 and len(env.chunk_order) == 4, limit=2000)
    env.send_result(first)
    await env.run(cycles=40)
    env.aw_stall_until = env.cycle
    await env.run(until=lambda: len(env.aw_log) >= stall + 7, limit=2000)
    got = [(b["kind"], b["seq"], b.get("chunk")) for b in env.aw_log[stall:stall + 7]]
    # The AW register slice holds two bursts, the first two chunks, issued before anything else waited
    want = [("ext", ext_word.seq, 0), ("ext", ext_word.seq, 1), ("record", first.seq, None),
            ("data", ext_word.seq, None), ("data", data_word.seq, None), ("ext", ext_word.seq, 2),
            ("ext", ext_word.seq, 3)]
    dut._log.info(f"AW order after the stall: {got}")
    check(got == want, f"AW order {got}, expected {want}")
    await env.run_to_end()


@cocotb.test()
async def test_ext_slverr(dut):
    """SLVERR and DECERR on extrinsic bursts: those words FAILED with bus error and EXT_VALID 0."""
    env = await started(dut)
    env.ext_rate = 0.7
    # 150 words in CI, 300 in make regress
    env.add_words(scaled(300, 150))
    hit = set()

    def rule(burst):
        if burst["kind"] == "ext" and burst["seq"] % 17 == 3 and burst["chunk"] == burst["seq"] % 3:
            hit.add(burst["seq"])
            return RESP_SLVERR if burst["seq"] % 2 else RESP_DECERR
        return RESP_OKAY

    env.error_rule = rule
    await env.run_to_end()
    check(len(hit) >= 5, f"only {len(hit)} extrinsic errors injected")
    for word in env.words:
        check(word.bus_error == (word.seq in hit), f"seq {word.seq} bus error {word.bus_error}")
        if word.seq in hit:
            check(record_status(word) == FAILED, "bus error word not FAILED")
    dut._log.info(f"{len(hit)} words with extrinsic errors; {ext_summary(env)}")


@cocotb.test()
async def test_ext_record_slverr_restart(dut):
    """SLVERR on a record that follows extrinsic bursts halts the output, and the flush restart
    writes it again first, then carries on."""
    env = await started(dut)
    env.ext_rate = 1.0
    # 70 words in CI, 150 in make regress
    env.add_words(scaled(150, 70))
    bad_seq = 33
    failures = []

    def rule(burst):
        if burst["kind"] == "record" and burst["seq"] == bad_seq and not failures:
            failures.append(env.cycle)
            return RESP_SLVERR
        return RESP_OKAY

    env.error_rule = rule
    await env.run(until=lambda: int(dut.dma_halted.value) == 1, limit=200000)
    bad = env.by_seq[bad_seq]
    check(bad.ext_bursts_answered > 0 or not bad.ext_writes, "failed record had no extrinsic before it")
    await env.run(cycles=500)
    check(int(dut.prod_idx.value) == bad_seq, "PROD_IDX not at the failed record")
    check(env.counts["irq_dma_error"] == 1, "irq_dma_error count")
    env.restart_records(bad_seq)
    env.flush_restart.set(1)
    await env.step()
    env.flush_restart.set(0)
    await env.run_to_end()
    check(int(dut.dma_halted.value) == 0, "still halted after the restart")
    check(bad.record_written, "the failed record was not written again")


@cocotb.test()
async def test_ext_window(dut):
    """Extrinsic writes wait for the consumer window like data, and a soft rewrite of a held slot
    lands after the hard one."""
    env = await started(dut)
    env.consumer_enabled = False
    for _ in range(ROB_DEPTH):
        env.add_word(hard_word(env, env.rng.randint(1, 253)))
    await env.run(until=lambda: int(dut.prod_idx.value) == ROB_DEPTH, limit=100000)
    targets = []
    for i in range(4):
        # Few enough chunks that source 0's queue holds them all while the window is closed
        word = soft_word(env, 20 + i, n=33 + 2 * i) if i % 2 else hard_word(env, 10 + i, n=20 + i)
        env.add_word(word)
        targets.append(word)
    env.soft_delay = (100, 200)
    await env.run(until=lambda: all(len(w.ext_writes) == (2 if w.soft_data else 1) and w.parts_left == 0
                                    for w in targets), limit=100000)
    await env.run(cycles=200)
    check(all(w.ext_bursts_issued == 0 and w.bursts_issued == 0 for w in targets),
          "extrinsic or data written outside the window")
    env.consumer_enabled = True
    await env.run_to_end()
    for word in targets:
        symbols = word.ext_writes[-1]
        slot = env.read_memory(rob_env.EXT_BASE + EXT_SLOT_BYTES * (word.seq % 64), 8 * len(symbols))
        check(slot == b"".join(v.to_bytes(8, "little") for v in symbols),
              f"extrinsic slot of seq {word.seq} does not hold the last write")


@cocotb.test()
async def test_ext_backpressure(dut):
    """wready mostly low and responses 100 to 300 cycles late, with extrinsic words from all sources."""
    env = await started(dut)
    env.ext_rate = 0.8
    env.w_ready_rate = 0.3
    env.b_delay = (100, 300)
    # 100 words in CI, 200 in make regress
    env.add_words(scaled(200, 100), soft_rate=0.3)
    await env.run_to_end(limit=800000)
    dut._log.info(f"{ext_summary(env)}, at most {env.max_outstanding} bursts outstanding")
    # test_outstanding_bursts_limit of test_rob_rate checks that the limit is reached
    check(env.max_outstanding <= 32, f"at most {env.max_outstanding} bursts outstanding, limit 32")


@cocotb.test()
async def test_ext_parity_error(dut):
    """A flipped bit in an extrinsic queue poisons the word: FAILED, poisoned, EXT_VALID 0."""
    env = await started(dut)
    env.consumer_enabled = False
    for _ in range(ROB_DEPTH):
        env.add_word(hard_word(env, env.rng.randint(1, 253)))
    await env.run(until=lambda: int(dut.prod_idx.value) == ROB_DEPTH, limit=100000)
    target = env.add_word(hard_word(env, 30, n=37))
    await env.run(until=lambda: target.parts_left == 0 and len(target.ext_writes) == 1, limit=10000)
    await env.run(cycles=10)
    # Only the target's chunks sit in source 0's queue; flip bit 9 of every entry, so byte 1 of
    # every even symbol goes out with bit 1 flipped
    memory = dut.u_dma.u_ext_queue.g_src[0].u_pack.u_queue_ram.mem
    for address in range(128):
        memory[address].value = int(memory[address].value) ^ (1 << 9)
    target.poisoned = True
    target.ext_writes[0] = [v ^ (1 << 9) if j % 2 == 0 else v for j, v in enumerate(target.ext_writes[0])]
    env.consumer_enabled = True
    env.ext_rate = 0.0
    env.add_words(30)
    await env.run_to_end()
    check(env.counts["parity_error"] == 19, f"{env.counts['parity_error']} parity errors for 19 beats")
    check(record_status(target) == FAILED, "poisoned word not FAILED")


@cocotb.test()
async def test_ext_line_rate(dut):
    """RS(255,223) at line rate with extrinsic on every word: source 0 sends one symbol and 223/255
    of a data byte per cycle, and one word in 16 is released again by an engine at the same rate,
    with responses 20 cycles late. Source 0 must never be stalled."""
    env = await started(dut, ring_log2=9)
    env.aw_ready_rate = env.w_ready_rate = env.b_valid_rate = 1.0
    env.b_delay = (20, 20)
    env.alloc_rate = 1.0
    env.consumer_rate = 1.0
    env.hard_delay = (0, 0)
    env.soft_delay = (50, 150)
    env.src_rate = [223 / 255, 223 / 255, 1.0, 1.0]
    env.ext_src_rate = [1.0, 1.0, 1.0, 1.0]
    count = 160
    for number in range(count):
        if number % 16 == 5:
            word = soft_word(env, 223, n=255)
        else:
            word = hard_word(env, 223, n=255)
        env.add_word(word)
    # Steady state: from the first symbol taken until source 0 has sent its last word
    await env.run(until=lambda: env.ext_taken[0] > 0, limit=1000)
    start = env.cycle
    taken = env.ext_taken[0]
    await env.run(until=lambda: env.ext_taken[0] == count * 255, limit=200000)
    cycles = env.cycle - start
    symbols = env.ext_taken[0] - taken
    await env.run_to_end()
    rate = symbols / cycles
    dut._log.info(f"line rate: source 0 took {symbols} extrinsic symbols in {cycles} cycles ({100 * rate:.2f}%), "
                  f"stalls: extrinsic {env.ext_stalls}, data {env.src_stalls}; "
                  f"at most {env.max_outstanding} bursts outstanding; {ext_summary(env)}")
    check(env.ext_stalls[0] == 0 and env.src_stalls[0] == 0,
          f"source 0 stalled: extrinsic {env.ext_stalls[0]}, data {env.src_stalls[0]} cycles")
    check(rate >= 0.98, f"source 0 took a symbol in {100 * rate:.2f}% of cycles")


@cocotb.test()
async def test_ext_three_soft_at_once(dut):
    """RS(255,223) at line rate with extrinsic on every word, and in every 32 words three that both
    engines and the fallback (sources 1 to 3) release again in the same cycle, each at a symbol per
    cycle, with responses 20 cycles late. Every byte and symbol is checked against the bench's
    model and no source is ever stalled."""
    env = await started(dut, ring_log2=9)
    env.aw_ready_rate = env.w_ready_rate = env.b_valid_rate = 1.0
    env.b_delay = (20, 20)
    env.alloc_rate = 1.0
    env.consumer_rate = 1.0
    env.hard_delay = (0, 0)
    env.soft_delay = (20, 60)
    env.src_rate = [223 / 255, 1.0, 1.0, 1.0]
    env.ext_src_rate = [1.0, 1.0, 1.0, 1.0]
    # 96 words in CI, 192 in make regress
    count = scaled(192, 96)
    groups = []
    number = 0
    while number < count:
        if number % 32 == 8:
            group = []
            for source in (1, 2, 3):
                word = soft_word(env, 223, n=255)
                word.soft_source = source
                word.release_group = group
                group.append(word)
                env.add_word(word)
            groups.append(group)
            number += 3
        else:
            env.add_word(hard_word(env, 223, n=255))
            number += 1
    peak = [0] * rob_env.NUM_SRC
    queues = [dut.u_dma.u_ext_queue.g_src[s].u_pack.queued_q for s in range(rob_env.NUM_SRC)]
    # Cycles in which all three soft sources had a symbol taken
    together = 0
    while not env.all_done():
        check(env.cycle < 200000, "no progress after 200000 cycles")
        before = env.ext_taken[1:]
        await env.step()
        for s in range(rob_env.NUM_SRC):
            peak[s] = max(peak[s], int(queues[s].value))
        if all(after > taken for after, taken in zip(env.ext_taken[1:], before)):
            together += 1
    await env.run_to_end()
    dut._log.info(f"three soft sources at once: {len(groups)} releases, {together} cycles with all three "
                  f"offering; stalls: extrinsic {env.ext_stalls}, data {env.src_stalls}; peak chunks "
                  f"queued per source {peak}; at most {env.max_outstanding} bursts outstanding; "
                  f"{ext_summary(env)}")
    for group in groups:
        check(all(len(w.ext_writes) == 2 and w.ext_bursts_issued == 32 for w in group),
              f"a word of the group at seq {group[0].seq} did not write both extrinsic slots")
    check(together >= 200 * len(groups), f"the soft sources offered together in only {together} cycles")
    check(peak[0] > 16, f"source 0 queued at most {peak[0]} chunks, no more than a soft source holds")
    check(all(stalls == 0 for stalls in env.ext_stalls), f"extrinsic sources stalled: {env.ext_stalls}")
    check(all(stalls == 0 for stalls in env.src_stalls), f"data sources stalled: {env.src_stalls}")


@cocotb.test()
async def test_ext_passes_held_data(dut):
    """In a ring of 128 with the consumer stopped at 0, the engine's extrinsic of seq 120 goes out
    while the data of seq 128 on waits for the window."""
    env = await started(dut, ring_log2=7)
    env.consumer_enabled = False
    for _ in range(100):
        env.add_word(hard_word(env, env.rng.randint(1, 253)))
    await env.run(until=lambda: int(dut.prod_idx.value) == 100, limit=100000)
    for _ in range(20):
        env.add_word(hard_word(env, env.rng.randint(1, 64)))
    env.soft_delay = (1500, 1500)
    target = env.add_word(soft_word(env, 30, n=60))
    held = [env.add_word(hard_word(env, env.rng.randint(1, 64))) for _ in range(10)]
    await env.run(until=lambda: len(target.ext_writes) == 2 and target.parts_left == 0, limit=20000)
    await env.run(cycles=300)
    check(all(w.bursts_issued == 0 for w in held[7:]), "data written outside the window")
    check(target.ext_bursts_issued == 8,
          f"seq {target.seq} issued {target.ext_bursts_issued} of 8 extrinsic chunks while data waited")
    env.consumer_enabled = True
    await env.run_to_end()
