"""Write channel stalls, slow write responses and SLVERR on extrinsic bursts."""

import cocotb

from ext_faults_bench import ExtTrace, WaitCounter, send_words
from flush_bench import FlushDriver, wait_cycles
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.profiles import ProfileFields
from model.records import FLAG_BUS_ERROR
from sizes import scaled
from tb import DMA_ERR_SEQ, PROD_IDX, STATUS, STATUS_DMA_HALTED, standard_setup, start_bench
from test_top_flush import check_flush_outcomes
from test_top_parity import rescued_words
from traffic import random_frame

HARD = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4, ext_en=1, beta=20)
SOFT = ProfileFields(poly=0x1D, fcr=1, n=40, k=32, depth=4, budget=640, max_list=2, stop_rule=0, overload=0,
                     ext_en=1, beta=64)
ODD = ProfileFields(poly=0x2B, fcr=1, n=47, k=35, depth=2, ext_en=1, beta=127)
SHORT = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=4, ext_en=1, beta=0)
PLAIN = ProfileFields(poly=0x4D, fcr=3, n=40, k=32, depth=4)
PROFILES = {3: HARD, 5: SOFT, 6: ODD, 7: SHORT, 1: PLAIN}
STREAM = [3, 5, 6, 7, 1, 5, 3, 6, 7, 5]


def send_stream(bench, tag):
    # the first 5 frames in CI, one of each profile
    for number, index in enumerate(STREAM[:scaled(len(STREAM), 5)]):
        fields = PROFILES[index]
        errors = fields.n - fields.k if index == 5 else None
        bench.send_beats(random_frame(bench, index, fields, tag=tag + number, max_errors=errors))


def most_outstanding(bursts):
    """Largest number of bursts issued and not yet answered at one time."""
    events = sorted([(b.aw_cycle, 1) for b in bursts] + [(b.b_cycle, -1) for b in bursts if b.b_cycle >= 0])
    level = peak = 0
    for _, step in events:
        level += step
        peak = max(peak, level)
    return peak


@cocotb.test()
async def test_ext_wready_backpressure(dut):
    bench = await start_bench(dut, soft_pause=0.05)
    trace = ExtTrace(bench)
    monitor = bench.monitor
    monitor.w_stall.probability = 0.4
    start = bench.cycle
    for hold in range(8):
        monitor.w_stall.hold(start + 400 + 1500 * hold, 300)
    waits = WaitCounter(bench)
    await standard_setup(bench, PROFILES)
    send_stream(bench, tag=0x500)
    await bench.drain(bound=20000)
    waits.task.cancel()
    beats = sum(b.length for b in monitor.bursts)
    dut._log.info("EXT_WREADY %d W beats in %d bursts, %d of them extrinsic, %d cycles of W held by wready, "
                  "over %d cycles", beats, len(monitor.bursts), trace.bursts, waits.cycles, bench.cycle - start)
    bench.check(waits.cycles > beats // 4, f"wready held only {waits.cycles} offered beats")
    trace.finish()
    await bench.finish()


@cocotb.test()
async def test_ext_long_write_response(dut):
    bench = await start_bench(dut, b_latency=400)
    trace = ExtTrace(bench)
    bench.monitor.aw_stall.probability = 0.1
    await standard_setup(bench, PROFILES)
    send_stream(bench, tag=0x600)
    await bench.drain(bound=20000)
    peak = most_outstanding(bench.monitor.bursts)
    dut._log.info("EXT_BRESP %d bursts with responses 400 cycles late, at most %d outstanding",
                  len(bench.monitor.bursts), peak)
    bench.check(peak >= 2, f"at most {peak} burst outstanding, the late responses never overlapped")
    trace.finish()
    await bench.finish()


@cocotb.test()
async def test_ext_slverr_ext_burst(dut):
    bench = await start_bench(dut, stall=0.05)
    trace = ExtTrace(bench)
    await standard_setup(bench, {3: HARD, 5: SOFT})
    # words 0 to 3 and 8 to 11 hard, 4 to 7 rescued by an engine
    cases = {
        1: (0, 0),      # first chunk of a hard word
        2: (2, 0),      # last, short chunk of a hard word
        5: (1, 1),      # the engine's second chunk
        6: (0, 0),      # the hard path's first chunk of a word that escalates
        9: (1, 0),
    }
    for seq, (chunk, run) in cases.items():
        trace.fail_chunk(seq, chunk=chunk, run=run)
        bench.fixups[seq] = bench.model.mark_bus_error
    # the hard write of word 6 may fail before the word reaches an engine, and its path is then hard
    bench.fixups[6] = lambda word: (bench.model.mark_bus_error(word), setattr(word, "bus_error_first", True))

    bench.send_beats(random_frame(bench, 3, HARD, tag=0x700))
    send_words(bench, 5, SOFT, rescued_words(SOFT, bench.rng, SOFT.depth), tag=0x701)
    bench.send_beats(random_frame(bench, 3, HARD, tag=0x702))
    await bench.drain(bound=20000)

    for seq in cases:
        record = bench.records[seq] if seq < len(bench.records) else None
        bench.check(record is not None and record.status == STATUS_FAILED and record.flags & FLAG_BUS_ERROR
                    and not record.ext_valid, f"record {seq}: {record}, expected FAILED with the bus error flag")
    bench.check(bench.records[5].path == PATH_SOFT, f"record 5 left the soft path: {bench.records[5]}")
    bench.check(bench.records[6].path in (PATH_HARD, PATH_SOFT), f"record 6: {bench.records[6]}")
    others = [r for r in bench.records if r.seq not in cases]
    bench.check(all(r.status == STATUS_OK and r.ext_valid for r in others),
                "a word without a planted error is not OK with EXT_VALID")
    trace.finish()
    await bench.finish()


@cocotb.test()
async def test_ext_slverr_then_record_slverr(dut):
    """An extrinsic SLVERR, then a record SLVERR that halts the output until a flush restarts it."""
    bench = await start_bench(dut)
    trace = ExtTrace(bench)
    await standard_setup(bench, {3: HARD})
    driver = FlushDriver(bench)
    trace.fail_chunk(2, chunk=1)
    bench.fixups[2] = bench.model.mark_bus_error
    bench.inject_slverr("record", 5)
    for tag in range(3):
        bench.send_beats(random_frame(bench, 3, HARD, tag=0x800 + tag))
    await bench.wait_for(lambda: driver.halt.failed is not None, "the failing record")
    await wait_cycles(bench, 500)

    status = await bench.read(STATUS)
    bench.check(status & STATUS_DMA_HALTED, f"STATUS {status:#x} without DMA_HALTED")
    error_seq = await bench.read(DMA_ERR_SEQ)
    bench.check(error_seq == 5, f"DMA_ERR_SEQ {error_seq}, expected 5")
    produced = await bench.read(PROD_IDX)
    bench.check(produced == 5, f"PROD_IDX {produced} while halted, expected 5")
    record = bench.records[2]
    bench.check(record.status == STATUS_FAILED and record.flags & FLAG_BUS_ERROR and not record.ext_valid,
                f"record 2: {record}, expected FAILED with the bus error flag")

    await driver.write()
    bench.check(driver.restarted == 5, f"the output restarted at record {driver.restarted}, expected 5")
    end = await driver.wait_end(bound=5000)
    dut._log.info("EXT_HALT end seen %s cycles after the flush write",
                  None if end is None else end - driver.write_cycle)
    status = await bench.read(STATUS)
    bench.check(not status & STATUS_DMA_HALTED, f"STATUS {status:#x} still halted after the flush")

    for tag in range(2):
        bench.send_beats(random_frame(bench, 3, HARD, tag=0x810 + tag))
    await bench.drain()
    check_flush_outcomes(bench)
    trace.finish()
    await driver.check_counters()
