"""Stimulus, monitors and the reference model for the ingest unit testbench."""

import os
import random
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

# Widths from cbt_pkg
PROFILES = 16
LLR_IN_W = 6
BITS_PER_SYM = 8
FRAME_SYMS = 2048

PROF_INVALID = 0
PROF_VALID = 1
PROF_COMPILING = 2

# prof_snap_t fields, most significant first
USER_FIELDS = [("tp_eta", 3), ("poly", 8), ("fcr", 8), ("n", 8), ("k", 8), ("depth", 4), ("budget", 11),
               ("max_list", 3), ("stop_rule", 1), ("overload", 1), ("ext_en", 1), ("beta", 7),
               ("erase_en", 1), ("erase_max", 6)]
USER_W = sum(width for _, width in USER_FIELDS)
SNAP_FIELDS = [("user", USER_W), ("index", 4), ("red", 56), ("alpha_fcr", 8), ("alpha_1mfcr", 8),
               ("alpha_top", 8), ("nk", 6), ("t", 5), ("roots", 256)]
SNAP_W = sum(width for _, width in SNAP_FIELDS)
SNAP_ERASE_EN_BIT = SNAP_W - USER_W + 6
# tag, cw_index, copies, length_error, incomplete, poisoned
HDR_LOW_W = 16 + 3 + 2 + 3
HDR_TAG_LSB = 8
HDR_CW_LSB = 5
HDR_COPIES_LSB = 3
HDR_LENGTH_ERROR_LSB = 2
HDR_INCOMPLETE_LSB = 1


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def make_snap(rng, index, n, k, depth, erase_en=None):
    """A compiled profile with the given code and random content elsewhere."""
    user = {name: rng.getrandbits(width) for name, width in USER_FIELDS}
    user.update(n=n, k=k, depth=depth)
    if erase_en is not None:
        user.update(erase_en=erase_en)
    values = {name: rng.getrandbits(width) for name, width in SNAP_FIELDS}
    values.update(user=pack(USER_FIELDS, user), index=index)
    return pack(SNAP_FIELDS, values)


@dataclass
class Profile:
    n: int
    k: int
    depth: int
    snap: int
    state: int = PROF_VALID

    @property
    def erase_en(self):
        return (self.snap >> SNAP_ERASE_EN_BIT) & 1


@dataclass
class Beat:
    llrs: list
    tag: int = 0
    copy: int = 0
    last_copy: int = 1
    profile: int = 0
    sof: int = 0
    tlast: int = 0
    erase: int = 0

    def tdata(self):
        return sum((llr & 0x3F) << (LLR_IN_W * b) for b, llr in enumerate(self.llrs))

    def tuser(self):
        return (self.tag | (self.copy << 16) | (self.last_copy << 18) | (self.profile << 19)
                | (self.sof << 23) | (self.erase << 24))

    def stored(self, profile):
        """LLRs as the frame buffer holds them under the frame's profile snapshot."""
        return [0] * BITS_PER_SYM if self.erase and profile.erase_en else self.llrs


@dataclass
class Word:
    hdr: int
    llrs: list = field(default_factory=list)
    poison: list = field(default_factory=list)


def random_llrs(rng):
    return [rng.randint(-32, 31) for _ in range(BITS_PER_SYM)]


def frame_beats(rng, profile, length, tag=0, copy=0, last_copy=1, profile_index=0, tlast=True):
    """length beats of one frame, SOF on the first, tlast on the last when asked."""
    beats = [Beat(random_llrs(rng), tag, copy, last_copy, profile_index) for _ in range(length)]
    beats[0].sof = 1
    if tlast:
        beats[-1].tlast = 1
    return beats


# Event outputs in the testbench's tb_events, frame_accepted in bit 0
EVENT_WIDTHS = [("frame_accepted", 1), ("frame_invalid_profile", 1), ("frame_short", 1),
                ("frame_long", 1), ("beat_dropped", 1), ("drop_event", 1), ("parity_error", 1),
                ("copy_late", 1), ("copy_duplicate", 1), ("copy_profile_mismatch", 1),
                ("slot_evicted", 1), ("slot_timeout", 1), ("comb_drop_event", 1),
                ("comb_parity_errors", 2)]
EVENTS = [(name, sum(width for _, width in EVENT_WIDTHS[:index]), width)
          for index, (name, width) in enumerate(EVENT_WIDTHS)]

FLUSH = "flush"
SLOTS = 4
RELEASED_TAGS = 16


def header(snap, tag, cw_index, length_error, incomplete, copies=0):
    """copies is the header's field, the number of copies added minus 1."""
    return ((snap << HDR_LOW_W) | (tag << HDR_TAG_LSB) | (cw_index << HDR_CW_LSB)
            | (copies << HDR_COPIES_LSB) | (length_error << HDR_LENGTH_ERROR_LSB)
            | (incomplete << HDR_INCOMPLETE_LSB))


def saturate(value):
    return max(-128, min(127, value))


@dataclass
class Slot:
    tag: int
    profile: Profile
    index: int
    seen: set
    length_error: int
    incomplete: list
    sums: list


class Combiner:
    """The combining rules of the specification over frames in read-out order.

    timeouts maps a frame's position in read-out order to the tags whose slots
    time out just before that frame is judged (the frame count for after the
    last frame), and flush releases every slot left at the end in the order
    they were opened.
    """

    def __init__(self, timeouts=None, flush=False):
        self.timeouts = timeouts or {}
        self.flush = flush
        self.slots = []
        self.released = deque(maxlen=RELEASED_TAGS)
        self.words = []
        self.stats = Counter()

    def release(self, slot, cause):
        self.slots.remove(slot)
        self.released.append(slot.tag)
        self.stats[cause] += 1
        self.emit(slot.profile, slot.tag, len(slot.seen) - 1, slot.length_error, slot.incomplete,
                  slot.sums)

    def emit(self, profile, tag, copies, length_error, incomplete, sums):
        for c in range(profile.depth):
            word = Word(header(profile.snap, tag, c, length_error, incomplete[c], copies))
            word.llrs = [list(symbol) for symbol in sums[c]]
            word.poison = [0] * profile.n
            self.words.append(word)

    def time_out(self, position):
        for tag in self.timeouts.get(position, []):
            slot = next(s for s in self.slots if s.tag == tag)
            self.release(slot, "timeout")

    def frame(self, position, profile, index, beats, tag, copy, last_copy, length_error):
        self.time_out(position)
        depth, n = profile.depth, profile.n
        count = len(beats)
        incomplete = [int(not count > depth * (n - 1) + c) for c in range(depth)]
        sums = [[list(beats[i * depth + c]) if i * depth + c < count else [0] * BITS_PER_SYM
                 for i in range(n)] for c in range(depth)]
        slot = next((s for s in self.slots if s.tag == tag), None)
        if slot is not None:
            if copy in slot.seen:
                self.stats["duplicate"] += 1
            elif slot.index != index or slot.profile.snap != profile.snap:
                self.stats["mismatch"] += 1
            else:
                slot.seen.add(copy)
                slot.length_error |= length_error
                slot.incomplete = [a & b for a, b in zip(slot.incomplete, incomplete)]
                for c in range(slot.profile.depth):
                    for i in range(slot.profile.n):
                        slot.sums[c][i] = [saturate(a + b) for a, b in zip(slot.sums[c][i],
                                                                          sums[c][i])]
                if last_copy or copy == 3:
                    self.release(slot, "added_last")
        elif copy != 0:
            self.stats["late"] += 1
        elif last_copy:
            self.emit(profile, tag, 0, length_error, incomplete, sums)
        elif tag in self.released:
            self.stats["late"] += 1
        else:
            if len(self.slots) == SLOTS:
                self.release(self.slots[0], "evicted")
            self.slots.append(Slot(tag, profile, index, {0}, length_error, incomplete, sums))

    def finish(self, position):
        self.time_out(position)
        if self.flush:
            while self.slots:
                self.release(self.slots[0], "flushed")


def reference(accepted, combiner=None):
    """Words and event counts for the beats in the order they were accepted.

    accepted holds (beat, profile) pairs, the profile being the table entry as
    driven in the cycle the beat was taken (only looked at on SOF beats).
    """
    frames = []
    stats = Counter()
    state = "idle"
    frame = None
    combiner = combiner or Combiner()

    def close(kind):
        profile, beats, tag, copy, last_copy, index = frame
        stats[kind] += 1
        frames.append((tag, len(beats), kind))
        combiner.frame(len(frames) - 1, profile, index, beats, tag, copy, last_copy,
                       int(kind != "normal"))

    for beat, profile in accepted:
        if beat == FLUSH:
            # a flush closes the open frame as a tlast would, uncounted
            if state == "open":
                close("flush")
            if state in ("open", "discard"):
                state = "idle"
            continue
        if beat.sof:
            if state == "open":
                close("short")
            if profile.state == PROF_VALID:
                stats["accepted"] += 1
                frame = (profile, [beat.stored(profile)], beat.tag, beat.copy,
                         beat.last_copy, beat.profile)
                state = "open"
                if beat.tlast:
                    close("short")
                    state = "idle"
            else:
                stats["invalid"] += 1
                state = "idle" if beat.tlast else "discard"
        elif state == "open":
            frame[1].append(beat.stored(frame[0]))
            full = len(frame[1]) == frame[0].depth * frame[0].n
            if beat.tlast:
                close("normal" if full else "short")
                state = "idle"
            elif full:
                close("long")
                state = "overrun"
        elif state == "discard":
            if beat.tlast:
                state = "idle"
        else:
            stats["dropped"] += 1
            if state == "overrun" and beat.tlast:
                state = "idle"
    combiner.finish(len(frames))
    for name in ("late", "duplicate", "mismatch", "evicted", "timeout"):
        stats[name] = combiner.stats[name]
    return combiner.words, stats, frames


class Env:
    """Drives the stream and the controls at the falling edge and samples
    every handshake and event after the design has settled."""

    def __init__(self, dut, seed):
        self.dut = dut
        # Each test has its own stream, and the runner's --seed changes them all
        self.rng = random.Random(seed + 1000 * int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.queue = deque()
        self.current = None
        self.valid_prob = 1.0
        self.ready_prob = 1.0
        self.in_en = 1
        self.flush_hold = 0
        self.flush_hold_driven = 0
        self.flushes = 0
        self.comb_timeout = 0
        self.flush_drain = 0
        self.timeouts = {}
        self.flush = False
        self.table = [Profile(255, 223, 8, 0, PROF_INVALID) for _ in range(PROFILES)]
        self.table_dirty = True
        self.accepted = []
        self.accept_cycles = []
        self.words = []
        self.open_word = None
        self.symbol_cycles = []
        self.first_cycles = []
        self.events = Counter()
        self.cycle = 0
        self.stall_cycles = []
        self.ready_cycles = []
        self.ram_reads = []
        self.watch_ram = None
        self.retries = []

    # Set-up

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        dut.s_axis_soft_tvalid.value = 0
        dut.s_axis_soft_tdata.value = 0
        dut.s_axis_soft_tuser.value = 0
        dut.s_axis_soft_tlast.value = 0
        dut.in_en.value = 0
        dut.flush_hold.value = 0
        dut.comb_timeout.value = 0
        dut.flush_drain.value = 0
        dut.comb_entry_ready.value = 0
        self.drive_table()
        await Timer(35, unit="ns")
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        self.controls = {}
        self.loop = cocotb.start_soon(self._loop())

    def set_profile(self, index, profile):
        self.table[index] = profile
        self.table_dirty = True

    def add_profile(self, index, n, k, depth, state=PROF_VALID, erase_en=None):
        profile = Profile(n, k, depth, make_snap(self.rng, index, n, k, depth, erase_en), state)
        self.set_profile(index, profile)
        return profile

    def drive_table(self):
        snaps = sum(p.snap << (SNAP_W * i) for i, p in enumerate(self.table))
        states = sum(p.state << (2 * i) for i, p in enumerate(self.table))
        self.dut.prof_table.value = snaps
        self.dut.prof_state.value = states
        self.table_dirty = False

    def send(self, beats):
        self.queue.extend(beats)

    # Clock loop

    async def _loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.table_dirty:
                self.drive_table()
            if self.flush_hold and not self.flush_hold_driven:
                self.accepted.append((FLUSH, None))
                self.flushes += 1
            self.flush_hold_driven = self.flush_hold
            # Controls are written only when they change
            for name, value in (("in_en", self.in_en), ("flush_hold", self.flush_hold),
                                ("comb_timeout", self.comb_timeout),
                                ("flush_drain", self.flush_drain)):
                if self.controls.get(name) != value:
                    getattr(dut, name).value = value
                    self.controls[name] = value
            if self.current is None and self.queue and self.rng.random() < self.valid_prob:
                self.current = self.queue.popleft()
            if self.current is not None:
                dut.s_axis_soft_tvalid.value = 1
                dut.s_axis_soft_tdata.value = self.current.tdata()
                dut.s_axis_soft_tuser.value = self.current.tuser()
                dut.s_axis_soft_tlast.value = self.current.tlast
            else:
                dut.s_axis_soft_tvalid.value = 0
            dut.comb_entry_ready.value = int(self.rng.random() < self.ready_prob)

            await ReadOnly()
            self._sample()

    def _sample(self):
        dut = self.dut
        if self.current is not None:
            if int(dut.s_axis_soft_tready.value):
                profile = self.table[self.current.profile]
                self.accepted.append((self.current, profile))
                self.accept_cycles.append(self.cycle)
                self.ready_cycles.append(self.cycle)
                self.current = None
            else:
                self.stall_cycles.append(self.cycle)
        if int(dut.comb_entry_valid.value) and int(dut.comb_entry_ready.value):
            self._capture_symbol()
        events = int(dut.tb_events.value)
        if events:
            for name, lsb, width in EVENTS:
                self.events[name] += (events >> lsb) & ((1 << width) - 1)
        if self.watch_ram is not None:
            ram = self.watch_ram
            if int(ram.read_enable.value):
                self.ram_reads.append((self.cycle, int(ram.address.value)))
            buffer = dut.u_deinterleave
            if int(buffer.retry_s2.value):
                self.retries.append((self.cycle, int(buffer.valid_s1_q.value)))

    def _capture_symbol(self):
        dut = self.dut
        self.symbol_cycles.append(self.cycle)
        if int(dut.comb_entry_first.value):
            assert self.open_word is None, "first symbol inside an open word"
            self.open_word = Word(int(dut.comb_entry_hdr.value))
            self.first_cycles.append(self.cycle)
        assert self.open_word is not None, "symbol outside a word"
        value = int(dut.comb_entry_llr.value)
        llrs = []
        for b in range(BITS_PER_SYM):
            byte = (value >> (8 * b)) & 0xFF
            llrs.append(byte - 256 if byte & 0x80 else byte)
        self.open_word.llrs.append(llrs)
        self.open_word.poison.append(int(dut.comb_entry_poison.value))
        if int(dut.comb_entry_last.value):
            self.words.append(self.open_word)
            self.open_word = None

    # Waiting and checking

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def copies_dropped(self):
        return sum(self.events[name] for name in ("copy_late", "copy_duplicate",
                                                  "copy_profile_mismatch"))

    async def drain(self, expected_words, expected_dropped, limit=200000, settle=64):
        """Wait until the stream is sent and the expected words and drops are out."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if (not self.queue and self.current is None and len(self.words) >= expected_words
                    and self.copies_dropped() >= expected_dropped):
                break
        else:
            raise AssertionError(f"time-out: {len(self.words)} of {expected_words} words after "
                                 f"{limit} cycles, {len(self.queue)} beats unsent")
        await self.wait_cycles(settle)

    def check(self, words, stats, poison=None, parity_errors=0, comb_parity_errors=0):
        """Compare every word and event count with the reference."""
        poison = poison or {}
        log = self.dut._log
        assert len(self.words) == len(words), f"{len(self.words)} words out, {len(words)} expected"
        for index, (got, want) in enumerate(zip(self.words, words)):
            if got.hdr != want.hdr:
                low_mask = (1 << HDR_LOW_W) - 1
                raise AssertionError(
                    f"word {index}: header low {got.hdr & low_mask:#08x} want "
                    f"{want.hdr & low_mask:#08x}, profile equal "
                    f"{(got.hdr >> HDR_LOW_W) == (want.hdr >> HDR_LOW_W)}")
            assert len(got.llrs) == len(want.llrs), (
                f"word {index}: {len(got.llrs)} symbols, want {len(want.llrs)}")
            for i, (g, w) in enumerate(zip(got.llrs, want.llrs)):
                if (index, i) in poison:
                    w = poison[(index, i)][1]
                assert g == w, f"word {index} symbol {i}: {g} want {w}"
            want_poison = [int((index, i) in poison and poison[(index, i)][0])
                           for i in range(len(want.llrs))]
            assert got.poison == want_poison, f"word {index}: poison {got.poison} want {want_poison}"
        expected_events = {
            "frame_accepted": stats["accepted"],
            "frame_invalid_profile": stats["invalid"],
            "frame_short": stats["short"],
            "frame_long": stats["long"],
            "beat_dropped": stats["dropped"],
            "drop_event": stats["invalid"],
            "parity_error": parity_errors,
            "copy_late": stats["late"],
            "copy_duplicate": stats["duplicate"],
            "copy_profile_mismatch": stats["mismatch"],
            "slot_evicted": stats["evicted"],
            "slot_timeout": stats["timeout"],
            "comb_drop_event": stats["late"] + stats["duplicate"] + stats["mismatch"],
            "comb_parity_errors": comb_parity_errors,
        }
        for name, count in expected_events.items():
            assert self.events[name] == count, f"{name}: {self.events[name]} pulses, want {count}"
        log.info(f"{len(words)} words and {sum(expected_events.values())} events match")

    def combiner(self):
        return Combiner(self.timeouts, self.flush)

    async def finish(self, poison=None, parity_errors=0, comb_parity_errors=0, limit=200000):
        words, stats, _ = reference(self.accepted_preview(), self.combiner())
        dropped = stats["late"] + stats["duplicate"] + stats["mismatch"]
        await self.drain(len(words), dropped, limit=limit)
        words, stats, _ = reference(self.accepted, self.combiner())
        self.check(words, stats, poison, parity_errors, comb_parity_errors)
        return words

    def accepted_preview(self):
        """Reference input if every queued beat were taken with the current table."""
        pending = ([self.current] if self.current else []) + list(self.queue)
        return self.accepted + [(beat, self.table[beat.profile]) for beat in pending]
