"""Gate-level tests of the synthesized netlist, started from unknown state."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

# The top-level bench and the erasure and extrinsic stimulus live beside the RTL suites
DV_DIR = Path(__file__).resolve().parent.parent
for name in ("top", "top_erase", "top_ext"):
    sys.path.insert(0, str(DV_DIR / name))

from model import channel  # noqa: E402
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.profiles import ProfileFields  # noqa: E402
from model.top_model import frame_beats  # noqa: E402

import ext_stimulus  # noqa: E402
from codes import encode  # noqa: E402
from erase_stimulus import FramePlan, reach  # noqa: E402
from tb import CLOCK_PS, ID, random_message, standard_setup, start_bench  # noqa: E402

ID_VALUE = 0x43520100
RESET_SYNC_STAGES = 2
# Cycles after the internal reset ends by which every control output must be known
SETTLE_CYCLES = 3
WATCH_CYCLES = 32

CONTROL_OUTPUTS = ("s_axis_soft_tready", "s_axis_enc_tready", "m_axis_enc_tvalid", "m_axi_awvalid",
                   "m_axi_wvalid", "m_axi_bready", "pready", "pslverr", "irq")
INPUTS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
          "m_axis_enc_tready", "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bresp", "m_axi_bid",
          "s_axis_soft_tvalid", "s_axis_soft_tdata", "s_axis_soft_tuser", "s_axis_soft_tlast",
          "s_axis_enc_tvalid", "s_axis_enc_tdata", "s_axis_enc_tuser", "s_axis_enc_tlast")


DATA_OUTPUTS = ("prdata", "m_axi_awaddr", "m_axi_wdata", "m_axis_enc_tdata")


def unknown_bits(signal):
    return sum(bit not in "01" for bit in str(signal.value))


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if unknown_bits(getattr(dut, name))]


def unknown_lanes(value):
    """Byte lanes of a bus value that hold a bit other than 0 or 1, lane 0 being the low byte."""
    text = str(value)[::-1]
    return [lane for lane in range(len(text) // 8) if any(bit not in "01" for bit in text[8 * lane:8 * lane + 8])]


async def log_write_beats(dut):
    """Log every W beat in the cycle before the edge that takes it, with its strobes and unknown lanes.

    A beat is logged even when the bench stops on it at that edge.
    """
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if str(dut.m_axi_wvalid.value) != "1" or str(dut.m_axi_wready.value) != "1":
            continue
        lanes = unknown_lanes(dut.m_axi_wdata.value)
        dut._log.info("W beat: wstrb %s, wlast %s, X in lanes %s", dut.m_axi_wstrb.value, dut.m_axi_wlast.value,
                      lanes or "none")
        if lanes:
            dut._log.warning("wdata %s", dut.m_axi_wdata.value)


def raised_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if str(getattr(dut, name).value) != "0"]


async def watch_outputs(dut, cycles, log):
    """Unknown and raised control outputs at each of the first cycles after rst_n rises."""
    for cycle in range(1, cycles + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        log.append((cycle, unknown_outputs(dut), raised_outputs(dut)))


# Reset from unknown state
@cocotb.test()
async def test_reset_from_unknown_state(dut):
    dut.rst_n.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2 + 1).start())
    problems = []
    for cycle in range(8):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if raised_outputs(dut):
            problems.append(f"reset cycle {cycle}: {', '.join(raised_outputs(dut))} not 0")

    # Data registers without reset must still be unknown here, or the run did
    # not start from X and the checks below would prove nothing
    unknown_data = {name: unknown_bits(getattr(dut, name)) for name in DATA_OUTPUTS}
    dut._log.info("unknown data output bits in reset: %s", unknown_data)
    assert any(unknown_data.values()), "no data output bit is unknown in reset, so the state did not start from X"

    # rst_n rises just after an edge and the ID read is set up in the same cycle
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    log = []
    watcher = cocotb.start_soon(watch_outputs(dut, WATCH_CYCLES, log))
    dut.psel.value = 1
    dut.paddr.value = ID
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    rdata, error, waits = None, None, 0
    while waits < 16:
        await RisingEdge(dut.clk)
        await ReadOnly()
        ready = str(dut.pready.value)
        if ready == "1":
            rdata, error = str(dut.prdata.value), str(dut.pslverr.value)
            break
        assert ready == "0", f"pready is {ready} during the first read"
        waits += 1
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await watcher

    if rdata is None:
        problems.append("the ID read got no pready in 16 cycles")
    elif rdata != f"{ID_VALUE:032b}" or error != "0":
        problems.append(f"the ID read gave prdata {rdata}, pslverr {error}")
    first_known = next((cycle for cycle, unknown, _ in log if not unknown), None)
    dut._log.info("ID read with %d wait states, control outputs known from cycle %s after release",
                  waits, first_known)
    limit = RESET_SYNC_STAGES + SETTLE_CYCLES
    for cycle, unknown, raised in log:
        if cycle < RESET_SYNC_STAGES and raised:
            problems.append(f"cycle {cycle} after release, internal reset active: {', '.join(raised)} not 0")
        if cycle >= limit and unknown:
            problems.append(f"cycle {cycle} after release: {', '.join(unknown)} unknown")
    assert not problems, "; ".join(problems[:8])


# One RS(40,32) frame of depth 2
@cocotb.test()
async def test_rs40_32_depth2_decoded(dut):
    bench = await start_bench(dut)

    fields = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2)
    await standard_setup(bench, {3: fields})
    rng = bench.rng
    generator = np.random.default_rng(rng.randrange(1 << 30))
    messages, llrs = [], []
    for errors in (3, 0):
        message = random_message(rng, fields.k)
        codeword = encode(fields, message)
        positions = generator.choice(fields.n, errors, replace=False) if errors else []
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, positions, generator,
                                         magnitude=2))
        messages.append((message, errors))
    bench.send_beats(frame_beats(llrs, tag=0x40, profile=3))
    await bench.drain()

    bench.check(len(bench.model.words) == 2, f"{len(bench.model.words)} words entered, expected 2")
    for word, (message, errors) in zip(bench.model.words, messages):
        bench.check(word.record.status == STATUS_OK and word.slot == message and word.record.corrected == errors,
                    f"model: word {word.seq} with {errors} errors is {word.record}")
    await bench.finish()


# The same frame with the extrinsic output on
@cocotb.test()
async def test_rs40_32_depth2_extrinsic(dut):
    bench = await start_bench(dut)

    fields = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2, ext_en=1, beta=64)
    await standard_setup(bench, {3: fields})
    rng = bench.rng
    generator = np.random.default_rng(rng.randrange(1 << 30))
    messages, llrs = [], []
    for errors in (3, 0):
        message = random_message(rng, fields.k)
        codeword = encode(fields, message)
        positions = generator.choice(fields.n, errors, replace=False) if errors else []
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, 20), codeword, positions, generator,
                                         magnitude=2))
        messages.append((message, errors))
    bench.send_beats(frame_beats(llrs, tag=0x41, profile=3))
    await bench.drain()

    bench.check(len(bench.model.words) == 2, f"{len(bench.model.words)} words entered, expected 2")
    for word, (message, errors) in zip(bench.model.words, messages):
        bench.check(word.record.status == STATUS_OK and word.slot == message and word.record.corrected == errors,
                    f"model: word {word.seq} with {errors} errors is {word.record}")

    # Both records carry EXT_VALID, so both slots must have been compared byte for byte
    ext_records = sum(1 for record in bench.records if record.ext_valid)
    dut._log.info("%d records with EXT_VALID, %d extrinsic slots checked, %d extrinsic bursts",
                  ext_records, bench.ext_checked, len(bench.ext_bursts))
    bench.check(ext_records == 2 and bench.ext_checked == 2,
                f"{ext_records} records with EXT_VALID and {bench.ext_checked} slots checked, expected 2 of each")
    await bench.finish()


# One RS(24,16) frame of depth 2 on an erasure profile, with a lock loss
@cocotb.test()
async def test_rs24_16_depth2_erasures(dut):
    bench = await start_bench(dut)

    fields = ProfileFields(poly=0x1D, fcr=1, n=24, k=16, depth=2, budget=640, max_list=1, erase_en=1, erase_max=4)
    await standard_setup(bench, {5: fields})
    generator = np.random.default_rng(bench.rng.randrange(1 << 30))
    top = fields.erase_max
    plan = FramePlan(fields, generator)

    # The burst starts on a beat of codeword 0 and covers 2 ERASE_MAX + 1 beats, so codeword 0
    # gets ERASE_MAX + 1 erasures and codeword 1 gets ERASE_MAX
    plan.erase_burst(2 * int(generator.integers(0, fields.n - top)), 2 * top + 1)
    plan.plant(0, 1)
    plan.plant(1, reach(fields, top))
    bench.send_beats(plan.beats(tag=0x42, index=5))
    await bench.drain()

    # What the model made of the plan
    words = bench.model.words
    bench.check(len(words) == 2, f"{len(words)} words entered, expected 2")
    if len(words) == 2:
        over, within = words
        record = over.record
        bench.check((record.status, record.path, record.erased, record.erase_limit) == (STATUS_FAILED, PATH_HARD,
                                                                                      top + 1, 1)
                    and not over.escalated, f"model: word {over.seq} over ERASE_MAX is {record}")
        record = within.record
        bench.check((record.status, record.path, record.erased, record.erase_limit) == (STATUS_OK, PATH_HARD, top, 0)
                    and within.slot == plan.codewords[1][:fields.k],
                    f"model: word {within.seq} at ERASE_MAX with {len(plan.errors[1])} errors is {record}")
    stats = bench.model.stats
    dut._log.info("erased symbols %d, words erased %d, words over ERASE_MAX %d", stats["ERASED_SYMBOLS"],
                  stats["WORDS_ERASED"], stats["WORDS_ERASE_LIMIT"])
    bench.check((stats["ERASED_SYMBOLS"], stats["WORDS_ERASED"], stats["WORDS_ERASE_LIMIT"]) == (2 * top + 1, 2, 1),
                "model: erasure counters do not match the plan")
    await bench.finish()


# One RS(24,12) word that the hard path fails and an engine releases, extrinsic output on
@cocotb.test()
async def test_rs24_12_soft_extrinsic(dut):
    bench = await start_bench(dut)
    cocotb.start_soon(log_write_beats(dut))

    fields = ProfileFields(poly=0x4D, fcr=1, n=24, k=12, depth=1, budget=640, max_list=1, stop_rule=0,
                           ext_en=1, beta=20)
    await standard_setup(bench, {6: fields})
    generator = np.random.default_rng(bench.rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2

    # The model picks a faded word past the hard decoder's reach that list size 1 rescues
    def faded(rng):
        return ext_stimulus.faded(fields, rng, int(rng.integers(t + 1, 2 * t + 1)), top=int(rng.integers(3, 12)))

    found, _ = ext_stimulus.search(fields, generator, faded,
                                   lambda o: o.escalates and not o.screened and o.status == "OK" and o.list_size == 1,
                                   count=1, tries=300)
    bench.check(len(found) == 1, "stimulus: no word in 300 tries is rescued at list size 1")
    ext_stimulus.send_words(bench, 6, fields, found, 0x43)
    await bench.drain()

    words = bench.model.words
    bench.check(len(words) == 1 and words[0].record.status == STATUS_OK and words[0].record.path == PATH_SOFT,
                f"model: {[w.record for w in words]}, expected one word released OK by an engine")

    # The hard path writes the slot once and the engine again, and the engine's write must be the one left
    ext_records = sum(1 for record in bench.records if record.ext_valid)
    groups = bench.ext_write_groups(0) if words else None
    dut._log.info("%d records with EXT_VALID, %d extrinsic slots checked, %s extrinsic writes",
                  ext_records, bench.ext_checked, len(groups) if groups else groups)
    bench.check(ext_records == 1 and bench.ext_checked == 1 and groups is not None and len(groups) == 2,
                f"{ext_records} records with EXT_VALID, {bench.ext_checked} slots checked and extrinsic writes "
                f"{groups and len(groups)}, expected one record, one slot and two writes")
    await bench.finish()
