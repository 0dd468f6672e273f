"""Random profiles, frames, consumer, commits and bus faults for the long random top-level runs."""

import random
from bisect import bisect_right

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from model import channel
from model.profiles import STATE_COMPILING, ProfileFields, is_primitive
from model.top_model import STATISTICS, TP_STATISTICS, frame_beats, soft_tuser

import tb
from codes import encode
from model.hard import STATUS_ABORTED, STATUS_FAILED, STATUS_OK
from tb import (AXI_OKAY, AXI_SLVERR, CONS_IDX, CTRL, CTRL_ENC_EN, CTRL_IN_EN, DMA_ERR_SEQ, PROD_IDX, PROFILE_COMMIT,
                SCREEN_THR, STATUS, STATUS_DMA_HALTED, STATUS_INPUT_IDLE, pcode, pstate, psoft, random_message)

AXI_DECERR = 3
PRIMITIVE_POLYS = [poly for poly in range(256) if is_primitive(poly)]


# Profiles

def random_profile(rng, kind=None):
    """Valid fields of one of four shapes: short, full length, k = 1 or any."""
    kind = kind or rng.choices(("short", "full", "k_one", "any"), weights=(70, 6, 12, 12))[0]
    nk = 2 * rng.randint(1, 16)
    if kind == "full":
        n = 255
        depth = rng.randint(1, 2)
    elif kind == "k_one":
        n = nk + 1
        depth = rng.randint(1, 8)
    elif kind == "short":
        n = rng.randint(max(24, nk + 1), 64)
        depth = rng.randint(1, 8)
    else:
        n = rng.randint(nk + 1, 160)
        depth = rng.randint(1, 4)
    fields = ProfileFields(poly=rng.choice(PRIMITIVE_POLYS), fcr=rng.randrange(256), n=n, k=n - nk, depth=depth,
                           budget=rng.randrange(1 << 11), max_list=rng.randint(0, 4), stop_rule=rng.randrange(2),
                           overload=rng.randrange(2))
    return with_fallback(fields)


def with_fallback(fields):
    """TP_ETA 1 to 4 on half the profiles with MAX_LIST 0 or the bypass policy and a quarter of the others.

    The choice is drawn from the fields themselves, so the callers' random
    streams, and the stimulus of every seed, stay as they were. TP_ETA stays
    at or below k + 2, so a later ERASE_MAX (at most n - k - 2) keeps rule 9.
    """
    chooser = random.Random(fields.pcode << 32 | fields.psoft)
    share = 0.5 if fields.max_list == 0 or fields.overload else 0.25
    if chooser.random() >= share:
        return fields
    return fields.with_(tp_eta=chooser.randint(1, min(4, fields.k + 2)))


def broken_profile(rng, fields):
    """Fields that break one compile rule, chosen at random."""
    rule = rng.randint(1, 7)
    if rule == 1:
        return fields.with_(n=rng.randint(0, 1), k=0)
    if rule == 2:
        return fields.with_(k=fields.k - 1 if fields.k > 1 else fields.k + 1)
    if rule == 3:
        return fields.with_(n=min(255, fields.k + 34), k=fields.k)
    if rule == 4:
        nk = fields.n - fields.k
        return fields.with_(n=nk, k=0)
    if rule == 5:
        return fields.with_(depth=rng.choice((0, 9, 15)))
    if rule == 6:
        return fields.with_(poly=rng.choice([p for p in range(256) if not is_primitive(p)]))
    return fields.with_(max_list=rng.randint(5, 7))


# Words and frames

def codeword_llrs(rng, fields, generator):
    """LLRs of one random codeword: planted errors from 0 to beyond t, or AWGN."""
    codeword = encode(fields, random_message(rng, fields.k))
    t = (fields.n - fields.k) // 2
    mode = rng.choices(("none", "within", "beyond", "awgn", "saturated"), weights=(15, 50, 18, 12, 5))[0]
    strong = rng.randint(8, 31)
    llrs = channel.clean_llrs(codeword, strong)
    if mode == "awgn":
        sigma = rng.uniform(0.35, 0.7)
        return channel.awgn_llrs(codeword, sigma, generator)
    if mode == "saturated":
        # 0xFF received with every LLR at -32, the one reliability of 32 a 6-bit input can give
        for position in generator.choice(fields.n, rng.randint(1, t), replace=False):
            if codeword[position] != 0xFF:
                llrs[position] = -32
        return llrs
    if mode == "none":
        errors = 0
    elif mode == "within":
        errors = rng.randint(1, t)
    else:
        errors = min(fields.n, rng.randint(t + 1, 2 * t + 3))
    positions = generator.choice(fields.n, errors, replace=False) if errors else []

    # weak errors mostly, strong ones for the screen
    magnitude = rng.choice((None, 1, 2, 4, rng.randint(1, 31)))
    llrs = channel.plant_errors(llrs, codeword, positions, generator, magnitude=magnitude)

    # a few zero and weak bits on correct positions
    for _ in range(rng.choice((0, 0, 1, 3))):
        position = rng.randrange(fields.n)
        bit = rng.randrange(8)
        if llrs[position][bit] >= 0:
            llrs[position][bit] = rng.choice((0, 1, 2))
    return llrs


def noisy_copy_llrs(rng, fields, codeword, generator):
    """One copy of a codeword: clean, weak planted errors up to beyond t, or AWGN."""
    t = (fields.n - fields.k) // 2
    mode = rng.choices(("none", "within", "beyond", "awgn"), weights=(20, 45, 15, 20))[0]
    if mode == "awgn":
        return channel.awgn_llrs(codeword, rng.uniform(0.45, 0.75), generator)
    llrs = channel.clean_llrs(codeword, rng.randint(6, 31))
    errors = {"none": 0, "within": rng.randint(1, t), "beyond": min(fields.n, rng.randint(t + 1, 2 * t + 3))}[mode]
    positions = generator.choice(fields.n, errors, replace=False) if errors else []
    return channel.plant_errors(llrs, codeword, positions, generator, magnitude=rng.choice((None, 1, 2, 4)))


def copy_sequence(rng, index, fields, tag, other=None):
    """Frames of one tag sent as 2 to 4 copies, with now and then a duplicate, a copy 1 ahead of copy 0,
    a short copy, copy 3 closing the slot without LAST_COPY, a late copy after the release, or a copy
    under the profile ``other`` (index, fields), which does not match the slot's."""
    generator = np.random.default_rng(rng.randrange(1 << 30))
    codewords = [encode(fields, random_message(rng, fields.k)) for _ in range(fields.depth)]

    def copy(number, last_copy):
        llrs = [noisy_copy_llrs(rng, fields, codeword, generator) for codeword in codewords]
        beats = frame_beats(llrs, tag=tag, profile=index, copy=number, last_copy=last_copy)
        if rng.random() < 0.1:
            beats = end_with_last(beats[:rng.randint(1, len(beats) - 1)])
        return scramble_user(rng, beats)

    count = rng.randint(2, 4)
    numbers = list(range(count))
    if count < 4 and rng.random() < 0.2:
        numbers[-1] = 3
    beats = []
    if rng.random() < 0.1:
        beats += copy(1, 0)
    for position, number in enumerate(numbers):
        last = position == len(numbers) - 1
        if position and other is not None and rng.random() < 0.1:
            beats += retag(random_frame(rng, other[0], other[1], tag), number, rng.randrange(2))
        beats += copy(number, int(last and not (number == 3 and rng.random() < 0.5)))
        if not last and rng.random() < 0.15:
            beats += copy(rng.choice(numbers[:position + 1]), rng.randrange(2))
    extra = rng.random()
    if extra < 0.15:
        beats += copy(rng.randint(1, 3), rng.randrange(2))
    elif extra < 0.25:
        beats += copy(0, 0)
    return beats


def random_frame(rng, index, fields, tag):
    generator = np.random.default_rng(rng.randrange(1 << 30))
    llrs = [codeword_llrs(rng, fields, generator) for _ in range(fields.depth)]
    return scramble_user(rng, frame_beats(llrs, tag=tag, profile=index))


def scramble_user(rng, beats):
    """Random tuser fields on the beats after SOF, which the block must ignore."""
    if rng.random() < 0.5:
        return beats
    return [(data, user if user >> 23 & 1 else rng.getrandbits(23), last) for data, user, last in beats]


def stray_beats(rng, count, tlast=True):
    """Beats without SOF, for the gaps between frames."""
    beats = [(rng.getrandbits(48), rng.getrandbits(23), False) for _ in range(count)]
    if tlast:
        beats[-1] = (beats[-1][0], beats[-1][1], True)
    return beats


def strip_last(beats):
    return [(data, user, False) for data, user, _ in beats]


def end_with_last(beats):
    beats = list(beats)
    beats[-1] = (beats[-1][0], beats[-1][1], True)
    return beats


def retag(beats, copy, last_copy):
    first = beats[0][1]
    user = soft_tuser(first & 0xFFFF, copy, last_copy, first >> 19 & 0xF, True)
    return [(data, user if i == 0 else user & ~(1 << 23), last) for i, (data, _, last) in enumerate(beats)]


# Register traffic

class CommitTracker:
    """Applies a profile commit to the model from the first beat accepted after the commit's APB write.

    A SOF beat taken in the same cycle as the write still snapshots the old profile,
    so the commit is placed after ReadOnly of that cycle.
    """

    def __init__(self, bench):
        self.bench = bench
        self.pending = []
        bench.monitor.on_soft_beat.insert(0, self._before_beat)

    def _before_beat(self, beat, cycle):
        for entry in list(self.pending):
            if entry["cycle"] is not None and cycle > entry["cycle"]:
                self._apply(entry)

    def _apply(self, entry):
        if entry in self.pending:
            self.pending.remove(entry)
            entry["result"] = self.bench.model.commit(entry["index"])

    def reset(self):
        self.pending = []

    async def recommit(self, index, fields):
        """Write the fields and commit, returning once the compile has ended and PSTATE matched the model."""
        bench = self.bench
        await bench.write(pcode(index), fields.pcode)
        await bench.write(psoft(index), fields.psoft)
        if fields.perase != bench.perase_written.get(index, 0):
            await bench.write(tb.perase(index), fields.perase)
            bench.perase_written[index] = fields.perase
        if fields.ptp != bench.ptp_written.get(index, 0):
            await bench.write(tb.ptp(index), fields.ptp)
            bench.ptp_written[index] = fields.ptp
        bench.model.table.write(index, fields)
        entry = {"index": index, "cycle": None, "result": None}
        self.pending.append(entry)
        await bench.write(PROFILE_COMMIT, index)
        await ReadOnly()
        entry["cycle"] = bench.cycle
        await RisingEdge(bench.dut.clk)

        start = bench.cycle
        while True:
            value = await bench.read(pstate(index))
            if value & 3 != STATE_COMPILING:
                break
            bench.check(bench.cycle - start < 400, f"profile {index} compiling for {bench.cycle - start} cycles")
            if bench.cycle - start >= 400:
                break
        self._apply(entry)
        state, reason = entry["result"]
        bench.check(value & 3 == state and value >> 4 & 0xF == reason,
                    f"profile {index}: PSTATE {value:#x} after recommit, model state {state} reason {reason}")
        return state


class Consumer:
    """Software reading the ring: CONS_IDX moves forward at random times by random amounts."""

    # (shortest wait, longest wait, largest step or None for every answered record)
    MODES = {
        "fast": (4, 24, None),
        "lazy": (60, 400, None),
        "trickle": (20, 120, 8),
    }

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.mode = "fast"
        self.history = [(0, 0)]
        self.history_cycles = [0]
        self.stop_requested = False
        self.task = None

    def start(self):
        self.stop_requested = False
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.stop_requested = True
        if self.task is not None and not self.task.done():
            await self.task
        self.task = None

    def cons_at(self, cycle):
        # history is in cycle order, so the last write at or before the cycle is found by bisection
        index = bisect_right(self.history_cycles, cycle)
        return self.history[index - 1][1] if index else 0

    def answered(self):
        """Records that advanced PROD_IDX: those answered OKAY before the first error response."""
        count = 0
        for burst in self.bench.record_bursts:
            if burst.b_cycle < 0 or burst.response != AXI_OKAY:
                break
            count += 1
        return count

    async def _run(self):
        bench = self.bench
        while not self.stop_requested:
            low, high, largest = self.MODES[self.mode]
            for _ in range(self.rng.randint(low, high)):
                await RisingEdge(bench.dut.clk)
                if self.stop_requested:
                    return
            step = self.answered() - bench.cons_idx
            if step <= 0:
                continue
            if largest is not None or self.rng.random() < 0.3:
                step = self.rng.randint(1, min(step, largest or step))
            await self.write(bench.cons_idx + step)

    async def write(self, value):
        await self.bench.write(CONS_IDX, value & 0xFFFFFFFF)
        self.history.append((self.bench.cycle, value & 0xFFFFFFFF))
        self.history_cycles.append(self.bench.cycle)

    def reset(self):
        self.history = [(0, 0)]
        self.history_cycles = [0]


def check_issue_window(bench, consumer):
    """Every burst lies in the CONS_IDX window at its first AW or W handshake, not only at AW."""

    def on_burst(burst):
        size = 1 << bench.ring_log2
        issued = min([burst.aw_cycle] + burst.w_cycles[:1])
        seq = getattr(burst, "seq", None)
        if seq is None:
            seq = len(bench.records) - 1
        cons = consumer.cons_at(issued)
        bench.check(((seq - cons) & 0xFFFFFFFF) < size,
                    f"burst at {burst.address:#x} for word {seq} issued at cycle {issued} with CONS_IDX {cons}")

    bench.monitor.on_burst.append(on_burst)


class BusFaults:
    """Error responses on data writes by sequence number, and one record error."""

    def __init__(self, bench, rng, data_rate=0.0):
        self.bench = bench
        self.rng = rng
        self.data_rate = data_rate
        self.record_error_seq = None
        self.data_errors = []
        self.record_error_seen = None
        bench.monitor.response_for = self._response_for

    def _response_for(self, burst):
        bench = self.bench
        size = 1 << bench.ring_log2
        if tb.RING_BASE <= burst.address < tb.RING_BASE + 16 * size:
            seq = len(bench.records)
            if seq == self.record_error_seq:
                self.record_error_seen = seq
                return self.rng.choice((AXI_SLVERR, AXI_DECERR))
            return AXI_OKAY
        seq = bench.slot_word(burst.address, size)
        if self.data_rate and seq is not None and self.rng.random() < self.data_rate:
            response = self.rng.choice((AXI_SLVERR, AXI_DECERR))
            word = bench.model.words[seq]
            if word.escalated and not bench.writes.get(seq):
                # the hard write of an escalating word: the soft path may or may not be reached
                word.bus_error_first = True
            bench.model.mark_bus_error(word)
            self.data_errors.append((seq, response))
            return response
        return AXI_OKAY


def answer_until_error(bench, faults):
    """Records issued when the record error response arrives may be answered, but they do not advance
    PROD_IDX, are not counted and raise no interrupt: the model sees responses up to the failed record only."""

    def response(burst):
        record = getattr(burst, "record", None)
        if record is None or faults.record_error_seen is None or record.seq <= faults.record_error_seen:
            bench._response(burst)
    bench.monitor.on_response = [response]


# Phases

async def quiesce(bench, bound=6000):
    """Wait until the input has drained and every word's record has been answered."""
    await bench.drain(bound=bound)
    for _ in range(8):
        await RisingEdge(bench.dut.clk)


async def set_screen(bench, value):
    await bench.write(SCREEN_THR, value)
    bench.model.screen_threshold = value & 0xFF


async def set_input(bench, enabled, encoder=None):
    if encoder is not None:
        bench.encoder_enabled = encoder
    encoder_bit = CTRL_ENC_EN if getattr(bench, "encoder_enabled", False) else 0
    await bench.write(CTRL, (CTRL_IN_EN if enabled else 0) | encoder_bit)


def screened_words(model):
    """Words on which the screen fired since the last STAT_CLEAR."""
    words = model.words[getattr(model, "words_screened_base", 0):]
    return sum(1 for word in words if word.result is not None and word.result.screened)


async def check_screened_counter(bench):
    """WORDS_SCREENED counts every word on which the screen fired."""
    value = await bench.read(STATISTICS["WORDS_SCREENED"])
    expected = screened_words(bench.model)
    bench.check(value == expected, f"WORDS_SCREENED reads {value}, expected {expected}")
    escalated = await bench.read(STATISTICS["WORDS_ESCALATED"])
    expected = bench.model.stats["WORDS_ESCALATED"]
    bench.check(escalated == expected, f"WORDS_ESCALATED reads {escalated}, expected {expected}")



async def report_stall(bench):
    """Log the soft input and the block state when a run stops moving."""
    dut = bench.dut
    user = int(dut.s_axis_soft_tuser.value)
    status = await bench.read(0x008)
    control = await bench.read(CTRL)
    profile = user >> 19 & 0xF
    state = await bench.read(pstate(profile))
    model = bench.model
    dut._log.error("stall at cycle %d: soft tvalid %d tready %d tlast %d tuser %#x (SOF %d, profile %d, PSTATE %#x), "
                   "STATUS %#x, CTRL %#x, queued frames %d, model open frame %s, dropping %s",
                   bench.cycle, int(dut.s_axis_soft_tvalid.value), int(dut.s_axis_soft_tready.value),
                   int(dut.s_axis_soft_tlast.value), user, user >> 23 & 1, profile, state, status, control,
                   bench.soft.queue.qsize(), None if model.open is None else
                   (model.open.profile.index, len(model.open.beats), model.open.profile.frame_beats), model.dropping)
    for frame in model.frames[-4:]:
        bench.dut._log.error("  recent frame: profile %d (n %d, depth %d), tag %d, copy %d/%d, %d beats",
                             frame.profile.index, frame.profile.n, frame.profile.depth, frame.tag, frame.copy,
                             frame.last_copy, len(frame.beats))


class Bases:
    """Slot and ring bases for one test, restored afterwards since the bench reads them as module constants."""

    def __init__(self, slot_base, ring_base):
        self.bases = (slot_base, ring_base)
        self.saved = (tb.SLOT_BASE, tb.RING_BASE)

    def __enter__(self):
        tb.SLOT_BASE, tb.RING_BASE = self.bases
        return self

    def __exit__(self, *exc):
        tb.SLOT_BASE, tb.RING_BASE = self.saved
        return False


def crossing_bases(rng):
    """Bases just under a 4 GiB line, so slot and ring addresses carry into the high word."""
    high_slot, high_ring = rng.randrange(1, 1 << 16), rng.randrange(1, 1 << 16)
    slot_low = (1 << 32) - 256 * rng.randint(1, 40)
    ring_low = (1 << 32) - 16 * rng.randint(1, 40)
    return high_slot << 32 | slot_low, high_ring << 32 | ring_low


# Encoder messages

def random_message_bytes(rng, model, index, fields):
    """A message of the right length mostly, else short or long, and the codeword the model expects."""
    k = fields.k if fields is not None else rng.randint(1, 64)
    length = rng.choices((k, rng.randint(1, k), k + rng.randint(1, 6)), weights=(8, 1, 1))[0]
    data = [rng.randrange(256) for _ in range(length)]
    return data, model.encoder_message(index, data)


class AwValidWatch:
    """Cycles in which awvalid or wvalid is high, so a burst's issue can be dated before its handshakes."""

    def __init__(self, bench):
        self.bench = bench
        self.aw_valid = set()
        self.w_valid = set()
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_awvalid.value):
                self.aw_valid.add(self.bench.cycle)
            if int(dut.m_axi_wvalid.value):
                self.w_valid.add(self.bench.cycle)

    def issued(self, burst):
        """First cycle with awvalid or wvalid high for this burst, not counting an earlier burst's handshakes."""
        bursts = self.bench.monitor.bursts
        aw_handshakes = {other.aw_cycle for other in bursts}
        w_handshakes = {cycle for other in bursts for cycle in other.w_cycles}
        cycle = burst.aw_cycle
        while cycle - 1 in self.aw_valid and cycle - 1 not in aw_handshakes:
            cycle -= 1
        if burst.w_cycles:
            first = burst.w_cycles[0]
            while first - 1 in self.w_valid and first - 1 not in w_handshakes:
                first -= 1
            cycle = min(cycle, first)
        return cycle


async def settle_output(bench, bound=6000):
    """Input off, then wait as the specification asks before a base or ring change: STATUS.INPUT_IDLE set
    and PROD_IDX equal to WORDS_ENTERED for at least 32 cycles. WORDS_ENTERED must then match the model.

    STAT_CLEAR clears WORDS_ENTERED but not PROD_IDX, so the words entered before the last clear are added.
    """
    cleared = getattr(bench.model, "words_screened_base", 0)
    await set_input(bench, False)
    start = bench.cycle
    while not await bench.read(STATUS) & STATUS_INPUT_IDLE:
        bench.check(bench.cycle - start < bound, "STATUS.INPUT_IDLE not set with the input disabled")
        if bench.cycle - start >= bound:
            return
    equal_since = None
    # escalated words still in the soft engines may take every pass up to WATCHDOG
    bound += bench.drain_allowance()
    while True:
        produced = await bench.read(PROD_IDX)
        entered = await bench.read(STATISTICS["WORDS_ENTERED"])
        if produced == (entered + cleared) & 0xFFFFFFFF:
            equal_since = bench.cycle if equal_since is None else equal_since
            if bench.cycle - equal_since >= 32:
                break
        else:
            equal_since = None
        if bench.cycle - start >= bound:
            bench.check(False, f"PROD_IDX {produced} and WORDS_ENTERED {entered} (+{cleared} before STAT_CLEAR) "
                               "not equal for 32 cycles")
            return
    expected = bench.model.stats["WORDS_ENTERED"] & 0xFFFFFFFF
    bench.check(entered == expected, f"WORDS_ENTERED reads {entered} with the output drained, expected {expected}")


async def check_halted_output(bench, halt, aw_valid, accepted_words):
    """Checks after a record error response halted the output at record ``halt``.

    The records before ``halt`` were answered OKAY and advanced PROD_IDX. Words of released frames
    may still wait in the frame buffer without sequence numbers, so WORDS_ENTERED is bounded:
    record ``halt`` has one, and no more words can enter than were accepted.
    """
    failed = bench.record_bursts[halt]
    bench.check(failed.response != AXI_OKAY and failed.b_cycle >= 0, f"record {halt} not answered with an error")
    failed_response = failed.b_cycle

    # nothing issued after the error response; awvalid or wvalid first high just after the
    # response's edge was set before the response was seen
    for burst in bench.monitor.bursts:
        if max(burst.aw_cycle, *burst.w_cycles[:1]) <= failed_response:
            continue
        issued = aw_valid.issued(burst)
        what = f"record {burst.record.seq}" if getattr(burst, "record", None) else f"data write at {burst.address:#x}"
        bench.check(issued <= failed_response,
                    f"{what} issued at cycle {issued}, after record {halt} failed at {failed_response}")

    produced = await bench.read(PROD_IDX)
    bench.check(produced == halt, f"PROD_IDX {produced}, expected {halt}")
    error_seq = await bench.read(DMA_ERR_SEQ)
    bench.check(error_seq == halt, f"DMA_ERR_SEQ {error_seq}, expected {halt}")
    status = await bench.read(STATUS)
    bench.check(status & STATUS_DMA_HALTED, f"STATUS {status:#x} without DMA_HALTED")

    # every record before PROD_IDX answered OKAY with the model's content, and still in the ring
    # where software has not consumed it
    size = 1 << bench.ring_log2
    ring = {}
    for burst in bench.record_bursts:
        ring[burst.address] = burst.beats[0][0]
    for seq in range(min(produced, halt)):
        burst = bench.record_bursts[seq]
        expected = bench.model.words[seq].record
        bench.check(burst.response == AXI_OKAY and burst.record == expected,
                    f"record {seq}: response {burst.response}, {burst.record}, expected {expected}")
    for seq in range(max(bench.cons_idx, produced - size, 0), produced):
        address = tb.RING_BASE + 16 * (seq % size)
        expected = bench.model.words[seq].record.pack()
        bench.check(ring.get(address) == expected,
                    f"ring entry {seq % size} holds {ring.get(address)}, expected record {seq} {expected:#x}")

    # WORDS_ENTERED between the failed record's word and every accepted codeword
    entered = await bench.read(STATISTICS["WORDS_ENTERED"])
    written = max(bench.writes) + 1 if bench.writes else 0
    lowest = max(produced + 1, len(bench.records), written)
    bench.check(lowest <= entered <= accepted_words,
                f"WORDS_ENTERED reads {entered}, expected {lowest} to {accepted_words} "
                f"(PROD_IDX {produced}, {len(bench.records)} records issued, data written up to word {written - 1})")

    # outcome counters: only the records that advanced PROD_IDX
    for name, status_value in (("WORDS_OK", STATUS_OK), ("WORDS_FAILED", STATUS_FAILED),
                               ("WORDS_ABORTED", STATUS_ABORTED)):
        expected = sum(1 for word in bench.model.words[:produced] if word.record.status == status_value)
        value = await bench.read(STATISTICS[name])
        bench.check(value == expected, f"{name} reads {value}, expected {expected} from the records before PROD_IDX")
    await check_fallback_counters_halted(bench, entered)
    return entered


async def check_fallback_counters_halted(bench, entered):
    """TP counters under a halt: at least the counts of the words with an issued record, at most those of
    every word with a sequence number, the words without a record counted for any outcome they may still
    take. The model then takes the values read, so that a later exact check of every counter holds for them.
    """
    base = getattr(bench.model, "words_screened_base", 0)
    settled = bench.model.words[base:len(bench.records)]
    open_words = bench.model.words[len(bench.records):entered]
    for name in TP_STATISTICS:
        lowest = sum(word.tp_counts.get(name, 0) for word in settled)
        highest = lowest + sum(1 for word in open_words if bench.model.tp_routes(word))
        value = await bench.read(STATISTICS[name])
        bench.check(lowest <= value <= highest, f"{name} reads {value} under the halt, expected {lowest} to {highest}")
        bench.model.stats[name] = value


async def check_screened_bounds(bench, entered):
    """WORDS_SCREENED under a halt: every word with an issued record has been decoded, and no word
    without a sequence number has been."""
    value = await bench.read(STATISTICS["WORDS_SCREENED"])
    base = getattr(bench.model, "words_screened_base", 0)

    def screened(words):
        return sum(1 for word in words if word.result is not None and word.result.screened)

    lowest = screened(bench.model.words[base:len(bench.records)])
    highest = screened(bench.model.words[base:entered])
    bench.check(lowest <= value <= highest, f"WORDS_SCREENED reads {value}, expected {lowest} to {highest}")

    # WORDS_ESCALATED: every word with an issued record that the model hands to an engine was handed;
    # words without a record may have been, or not yet
    def handed(words):
        return sum(1 for word in words if word.handed)

    escalated = await bench.read(STATISTICS["WORDS_ESCALATED"])
    lowest = handed(bench.model.words[base:len(bench.records)])
    highest = sum(1 for word in bench.model.words[base:entered] if word.handed or word.escalated)
    bench.check(lowest <= escalated <= highest, f"WORDS_ESCALATED reads {escalated}, expected {lowest} to {highest}")
