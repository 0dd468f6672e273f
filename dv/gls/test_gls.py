"""Gate-level tests of the synthesized netlist, started from unknown state."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

# The top-level bench and the erasure and extrinsic stimulus live beside the RTL suites
DV_DIR = Path(__file__).resolve().parent.parent
for name in ("top", "top_erase", "top_ext", "top_tp"):
    sys.path.insert(0, str(DV_DIR / name))

from model import channel  # noqa: E402
from model import hard as hard_decoder  # noqa: E402
from model.hard import PATH_HARD, PATH_SOFT, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.profiles import CompiledProfile, ProfileFields  # noqa: E402
from model.records import FLAG_SCREENED  # noqa: E402
from model.test_pattern import OUTCOME_SCREENED, ROUTE_LIST_ZERO, tp_decode  # noqa: E402
from model.top_model import frame_beats  # noqa: E402

import ext_stimulus  # noqa: E402
from codes import codec, encode  # noqa: E402
from erase_stimulus import FramePlan, reach  # noqa: E402
from tb import CLOCK_PS, ID, random_message, standard_setup, start_bench  # noqa: E402
from tp_bench import SlotCheck  # noqa: E402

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


# One RS(40,32) frame of depth 2 on a list-size-0 profile with TP_ETA 4 and the extrinsic output
# on: a word that the fallback releases OK and one whose winner its screen refuses
FALLBACK = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2, max_list=0, overload=0, ext_en=1, beta=21,
                         tp_eta=4)
FALLBACK_SCREEN = 16
STRONG = 20


def fallback_outcomes(fields, llrs):
    """(hard path result, fallback result) of one word from the models."""
    profile = CompiledProfile(fields)
    hard = hard_decoder.decode(profile, [int(v) for v in hard_decoder.hard_decisions(llrs)],
                               [int(v) for v in hard_decoder.reliabilities(llrs)], FALLBACK_SCREEN)
    return hard, tp_decode(profile, llrs, fields.tp_eta, FALLBACK_SCREEN)


def between_word(fields, rng):
    """LLRs of a word more than t symbols from every codeword, with patterns within t of two of them.

    c and c' = c + w differ in the n - k + 1 positions of w, a codeword of least weight that erasure
    decoding builds from one set bit. The hard word holds c' at t of those positions and c at the
    others, with the set bit made weak, and one weak wrong bit outside w, so it is t + 1 symbols from
    c and t + 2 from c'. The pattern that rights the weak bit reaches c, and the one that also
    inverts the set bit reaches c'.
    """
    n, k = fields.n, fields.k
    t = (n - k) // 2
    first = np.asarray(encode(fields, [int(v) for v in rng.integers(0, 256, k)]), dtype=np.int64)
    positions = [int(p) for p in rng.choice(n, n - k + 2, replace=False)]
    support, outside = positions[:-1], positions[-1]
    bit = int(rng.integers(0, 8))
    seed = bytearray(n)
    seed[support[0]] = 1 << bit
    _, weight, _ = codec(n, k, fields.poly, fields.fcr).decode(seed, erase_pos=support[1:])
    second = first ^ np.asarray(list(weight), dtype=np.int64)

    hard = first.copy()
    hard[support[1:1 + t]] = second[support[1:1 + t]]
    llrs = channel.clean_llrs(hard, STRONG)
    llrs[support[0]][bit] = np.sign(llrs[support[0]][bit]) * int(rng.integers(1, 3))
    weak_bit = int(rng.integers(0, 8))
    llrs[outside][weak_bit] = -np.sign(llrs[outside][weak_bit]) * int(rng.integers(1, 3))
    return llrs


def screened_word(fields, rng, errors=2):
    """LLRs of a codeword with ``errors`` symbol errors at full strength, which the hard path corrects and
    screens."""
    codeword = encode(fields, [int(v) for v in rng.integers(0, 256, fields.k)])
    positions = rng.choice(fields.n, errors, replace=False)
    return channel.plant_errors(channel.clean_llrs(codeword, STRONG), codeword, positions, rng, magnitude=STRONG)


def fallback_pick(fields, make, wanted, tries=200):
    for _ in range(tries):
        llrs = make()
        if wanted(*fallback_outcomes(fields, llrs)):
            return llrs
    return None


@cocotb.test()
async def test_rs40_32_depth2_fallback(dut):
    bench = await start_bench(dut)
    cocotb.start_soon(log_write_beats(dut))

    fields = FALLBACK
    await standard_setup(bench, {2: fields}, screen=FALLBACK_SCREEN)
    slots = SlotCheck(bench, lambda word: word.profile.fields.tp_eta)
    generator = np.random.default_rng(bench.rng.randrange(1 << 30))

    # Two patterns decode to different codewords, so the released extrinsic has a competitor
    released = fallback_pick(fields, lambda: between_word(fields, generator),
                             lambda hard, tp: hard.status == STATUS_FAILED and not hard.screened
                             and tp.status == STATUS_OK and not tp.screened and tp.found == 2)
    # Pattern 0 repeats the hard path's screened correction
    refused = fallback_pick(fields, lambda: screened_word(fields, generator),
                            lambda hard, tp: hard.screened and tp.outcome == OUTCOME_SCREENED)
    bench.check(released is not None and refused is not None,
                "stimulus: no word in 200 tries for the released or the refused case")
    if released is None or refused is None:
        await bench.finish()
        return
    bench.send_beats(frame_beats([released, refused], tag=0x44, profile=2))
    await bench.drain(bound=20000)

    words = bench.model.words
    bench.check(len(words) == 2 and all(word.outcome == "test-pattern" for word in words),
                f"model: outcomes {[word.outcome for word in words]}, expected two test-pattern words")
    if len(words) == 2:
        record = words[0].record
        bench.check((record.status, record.path, record.tp_route, record.tp_found, record.flags & FLAG_SCREENED,
                     record.ext_valid) == (STATUS_OK, PATH_SOFT, ROUTE_LIST_ZERO, 2, 0, 1),
                    f"model: released word is {record}, expected OK, path soft, TP_ROUTE 2, TP_FOUND 2 and "
                    "EXT_VALID")
        record = words[1].record
        bench.check((record.status, record.path, record.tp_route, record.flags & FLAG_SCREENED, record.ext_valid)
                    == (STATUS_FAILED, PATH_SOFT, ROUTE_LIST_ZERO, FLAG_SCREENED, 0),
                    f"model: refused word is {record}, expected FAILED, screened, path soft and TP_ROUTE 2")
    stats = {name: bench.model.stats[name] for name in ("TP_TAKEN", "TP_OK", "TP_SCREENED", "TP_FAILED")}
    bench.check(stats == {"TP_TAKEN": 2, "TP_OK": 1, "TP_SCREENED": 1, "TP_FAILED": 0}, f"model: counters {stats}")

    # The released word's extrinsic slot is written by the hard path, then by the fallback
    ext_records = sum(1 for record in bench.records if record.ext_valid)
    groups = [bench.ext_write_groups(seq) for seq in range(len(words))]
    writes = [len(group) if group else group for group in groups]
    dut._log.info("%d records with EXT_VALID, %d extrinsic slots checked, %d against tp_decode, extrinsic writes "
                  "per word %s, TP_FOUND %s, data writes per word %s", ext_records, bench.ext_checked,
                  len(slots.checked), writes, [record.tp_found for record in bench.records],
                  [len(bench.writes.get(seq, [])) for seq in range(len(words))])
    bench.check(ext_records == 1 and bench.ext_checked == 1 and len(slots.checked) == 1 and writes == [2, 1],
                f"{ext_records} records with EXT_VALID, {bench.ext_checked} slots checked, {len(slots.checked)} "
                f"against tp_decode and extrinsic writes {writes}, expected 1, 1, 1 and [2, 1]")
    await bench.finish()
