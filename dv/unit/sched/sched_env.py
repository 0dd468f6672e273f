"""Environment for the escalation scheduler: request driver, behavioural soft engines and fallback, and the reference.

The reference is written from the interface rules, not from the RTL: it keeps
its own engine queue and fallback queue, decides stall, bypass or fallback
entry from those queues' occupancy, the profile's OVERLOAD, MAX_LIST and
TP_ETA and the entry priority, predicts every watchdog abort from the
engines' pass plans, answers every engine ask, and builds the expected result
of each word.
"""

import random
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10
ENGINES = 2
QUEUE_DEPTH = 8
TP_QUEUE_DEPTH = 4
ROB_DEPTH = 64
RET_SLOTS = 22
# The engine is idle within this many cycles of an abort pulse
ENGINE_ABORT_CYCLES = 16
# Completion sources: two engines, the fallback and the bypass register
SOURCES = ENGINES + 2
# Cycles from a done handshake or a bypass accept to the result, uncontested
COMPLETION_CYCLES = 2
COMPLETION_BOUND = COMPLETION_CYCLES + SOURCES - 1

OK, FAILED, ABORTED = 0, 1, 2
PATH_HARD, PATH_SOFT, PATH_BYPASS, PATH_NONE = 0, 1, 2, 3
FLAG_SCREENED = 1 << 0
FLAG_RETRIED = 1 << 1
FLAG_POISONED = 1 << 2
FLAG_TIMEOUT = 1 << 3
FLAG_LENGTH_ERROR = 1 << 4
FLAG_COMBINED = 1 << 6
ROUTE_NONE, ROUTE_BYPASS, ROUTE_LIST0, ROUTE_ENGINE = 0, 1, 2, 3
# A fallback request: the escalation request, then eta, route, list size, passes
TP_TAIL_W = 3 + 2 + 3 + 4


# Packed struct layouts of cbt_pkg, first field at the top
PROF_USER = [("tp_eta", 3), ("poly", 8), ("fcr", 8), ("n", 8), ("k", 8), ("depth", 4), ("budget", 11),
             ("max_list", 3), ("stop_rule", 1), ("overload", 1), ("ext_en", 1), ("beta", 7),
             ("erase_en", 1), ("erase_max", 6)]
PROF_SNAP = [("user", PROF_USER), ("index", 4), ("red", 56), ("alpha_fcr", 8),
             ("alpha_1mfcr", 8), ("alpha_top", 8), ("nk", 6), ("t", 5), ("roots", 256)]
WORD_HDR = [("prof", PROF_SNAP), ("tag", 16), ("cw_index", 3), ("copies", 2),
            ("length_error", 1), ("incomplete", 1), ("poisoned", 1)]
WORD_CTX = [("hdr", WORD_HDR), ("seq", 32), ("rob_idx", 6), ("ret_slot", 5), ("hard_slot", 3)]
ESC_REQ = [("ctx", WORD_CTX), ("syndromes", 256), ("reason", 2), ("flags", 7), ("corrected", 8),
           ("erasures", 8)]
WORD_RESULT = [("tp_route", 2), ("tp_found", 5), ("rob_idx", 6), ("ret_slot", 5), ("status", 2), ("path", 2), ("flags", 7),
               ("corrected", 8), ("list_size", 3), ("passes", 4), ("erasures", 8), ("erase_limit", 1)]


def layout(fields, prefix=""):
    """Field name to (lsb, width), and the total width."""
    places, width = {}, 0
    for name, kind in reversed(fields):
        if isinstance(kind, list):
            inner, inner_width = layout(kind, prefix + name + ".")
            places.update({key: (lsb + width, w) for key, (lsb, w) in inner.items()})
            width += inner_width
        else:
            places[prefix + name] = (width, kind)
            width += kind
    return places, width


REQ_FIELDS, REQ_W = layout(ESC_REQ)
RESULT_FIELDS, RESULT_W = layout(WORD_RESULT)


def get_field(value, places, name):
    lsb, width = places[name]
    return (value >> lsb) & ((1 << width) - 1)


def set_field(value, places, name, field_value):
    lsb, width = places[name]
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | ((field_value << lsb) & mask)


def pack_result(**values):
    word = 0
    for name, value in values.items():
        word = set_field(word, RESULT_FIELDS, name, value)
    return word


def unpack_result(word):
    return {name: get_field(word, RESULT_FIELDS, name) for name, _ in WORD_RESULT}


class CheckError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise CheckError(message)


@dataclass
class Plan:
    """How a behavioural engine runs one word."""
    pre: int = 3            # cycles from the start to the first pass (front end, sort)
    passes: list = field(default_factory=lambda: [10])  # cycles of each pass
    status: int = OK
    corrected: int = 1
    list_size: int = 1
    extra_flags: int = 0
    abort_cycles: int = 1   # idle this many cycles after the abort pulse
    rest: int = 0           # idle this many cycles after the done beat
    ask: bool = False       # no candidate: ask the scheduler before the done beat
    after_ask: int = 0      # cycles from a refused ask to the done beat


@dataclass
class Request:
    number: int
    profile: int
    overload: int
    flags: int
    plan: Plan
    tp_eta: int = 0
    max_list: int = 1
    bits: int = 0
    erasures: int = 0
    rob_idx: int = None
    ret_slot: int = None
    sent_cycle: int = None
    not_before: int = 0      # the driver holds the stream until this cycle
    # Filled in by the reference
    route: str = None        # "queue", "bypass" or "fallback"
    engine: int = None
    left_engine: bool = False  # handed over to the fallback from an engine
    abort_open: bool = False   # watchdog abort whose end is not decided yet
    tp_route: int = ROUTE_NONE
    word_req: int = 0          # the engine's view of the request
    expected: dict = None
    final_cycle: int = None  # cycle from which the result may appear
    result_cycle: int = None
    released: bool = False
    result_fields: dict = None
    timed_out: bool = False
    flushed: bool = False


class Engine:
    """Behavioural soft engine: a start, passes with pass-start pulses, a held done beat, and abort."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.word = None
        self.ready_from = 0
        self.pass_cycles = []
        self.done_cycle = None
        self.done_result = 0
        self.abort_seen = None
        self.expected_abort = None
        self.passes_before_abort = 0
        self.start_cycle = None
        # extra random not-ready cycles while idle
        self.idle_stall_rate = 0.0
        self.stalled = False
        self.last_aborted = None
        self.asking = False
        self.asked = False
        self.word_req = 0

    @property
    def start_ready(self):
        return int(self.word is None and self.env.cycle >= self.ready_from and not self.stalled)

    def drive_values(self, cycle):
        if self.word is None or self.abort_seen is not None:
            return 0, 0
        pulse = int(cycle in self.pass_cycles)
        due = self.done_cycle is not None and cycle >= self.done_cycle
        if due and self.word.plan.ask and not self.asked:
            self.asking = True
        done = int(due and not self.asking)
        return pulse, done

    def ask_result(self):
        plan = self.word.plan
        return pack_result(rob_idx=self.word.rob_idx, ret_slot=self.word.ret_slot, status=FAILED,
                           path=PATH_SOFT, flags=self.word.flags | plan.extra_flags,
                           list_size=plan.list_size, passes=len(plan.passes), erasures=self.word.erasures)

    def answer(self, cycle, taken):
        """The scheduler answered the ask at the end of this cycle."""
        self.asking = False
        self.asked = True
        if taken:
            self.word.left_engine = True
            self.done(cycle)
        else:
            self.done_cycle = cycle + 1 + self.word.plan.after_ask

    def release_values(self, cycle):
        """A word of data bytes in the cycles just before the done beat, as the engine writes it."""
        count = self.env.release_bytes
        if self.word is None or self.abort_seen is not None or not count or self.done_cycle is None:
            return 0, 0
        if self.word.plan.ask and not self.asked:
            return 0, 0
        first = self.done_cycle - count
        if first <= cycle < self.done_cycle and first > self.start_cycle:
            return 1, int(cycle == self.done_cycle - 1)
        return 0, 0

    def start(self, request, cycle, watchdog):
        """The start handshake happened at the end of this cycle."""
        plan = request.plan
        self.word = request
        self.start_cycle = cycle
        self.abort_seen = None
        self.asking = False
        self.asked = False
        self.word_req = request.word_req
        first = cycle + 1 + plan.pre
        self.pass_cycles = []
        at = first
        for length in plan.passes:
            self.pass_cycles.append(at)
            at += length
        self.done_cycle = at
        self.done_result = pack_result(
            rob_idx=request.rob_idx, ret_slot=request.ret_slot, status=plan.status, path=PATH_SOFT,
            flags=request.flags | plan.extra_flags, corrected=plan.corrected if plan.status == OK else 0,
            list_size=plan.list_size, passes=len(plan.passes), erasures=request.erasures)
        # Reference: the first pass longer than WATCHDOG cycles is aborted one
        # cycle after it is known to be longer, unless the released word's
        # first data byte came by then, which disarms the watchdog
        count = self.env.release_bytes
        first_byte = self.done_cycle - count if count and self.done_cycle - count > cycle else None
        if plan.ask:
            first_byte = None
        self.expected_abort = None
        self.passes_before_abort = 0
        for number, (begin, length) in enumerate(zip(self.pass_cycles, plan.passes)):
            if length > watchdog:
                if first_byte is None or begin + watchdog < first_byte:
                    self.expected_abort = begin + watchdog + 1
                    self.passes_before_abort = number + 1
                break

    def done(self, cycle):
        plan = self.word.plan
        self.word = None
        self.done_cycle = None
        self.ready_from = cycle + 1 + plan.rest

    def abort(self, cycle):
        self.abort_seen = cycle
        self.ready_from = cycle + self.word.plan.abort_cycles
        self.last_aborted = self.word

    def tick(self, cycle):
        """End of an abort: the engine is idle again."""
        if self.abort_seen is not None and cycle + 1 >= self.ready_from:
            self.word = None
            self.abort_seen = None


@dataclass
class TpEntry:
    """A word in the reference fallback queue and the request the scheduler must show for it."""
    word: Request
    bits: int
    route: int
    flags: int
    list_size: int
    passes: int


class Fallback:
    """Behavioural test-pattern fallback: takes words when ready, returns each result once, in any order."""

    def __init__(self, env):
        self.env = env
        self.ready_rate = 0.5
        self.capacity = 3
        self.latency = (5, 60)
        self.words = []        # [entry, finish cycle]
        self.presenting = None  # (entry, result bits)
        self.ready = 0

    def drive(self, cycle):
        rng = self.env.rng
        self.ready = int(len(self.words) < self.capacity and rng.random() < self.ready_rate)
        if self.presenting is None:
            due = [w for w in self.words if w[1] <= cycle or self.env.flushing]
            if due:
                item = rng.choice(due)
                self.words.remove(item)
                self.presenting = (item[0], self.result(item[0]))
        if self.presenting is None:
            return self.ready, 0, rng.getrandbits(RESULT_W)
        return self.ready, 1, self.presenting[1]

    def result(self, entry):
        rng = self.env.rng
        word = entry.word
        if self.env.flushing:
            return pack_result(tp_route=entry.route, rob_idx=word.rob_idx, ret_slot=word.ret_slot,
                               status=ABORTED, path=PATH_SOFT, flags=entry.flags,
                               list_size=entry.list_size, passes=entry.passes, erasures=word.erasures)
        status = rng.choice([OK, FAILED])
        return pack_result(tp_route=entry.route, tp_found=rng.randint(0, 16), rob_idx=word.rob_idx,
                           ret_slot=word.ret_slot, status=status, path=PATH_SOFT,
                           flags=entry.flags | (FLAG_SCREENED if rng.random() < 0.2 else 0),
                           corrected=rng.randint(1, 16) if status == OK else 0,
                           list_size=entry.list_size, passes=entry.passes, erasures=word.erasures)

    def start(self, entry, cycle):
        low, high = self.latency
        self.words.append([entry, cycle + self.env.rng.randint(low, high)])

    def done(self, cycle):
        entry, bits = self.presenting
        self.presenting = None
        entry.word.expected = unpack_result(bits)
        entry.word.final_cycle = cycle


class Env:
    def __init__(self, dut, seed, watchdog=40):
        self.dut = dut
        self.rng = random.Random(seed)
        self.watchdog = watchdog
        self.cycle = 0
        self.engines = [Engine(self, e) for e in range(ENGINES)]
        self.requests = []
        self.to_send = []
        self.driving = None
        self.send_rate = 1.0
        self.free_rob = list(range(ROB_DEPTH))
        self.free_slots = list(range(RET_SLOTS))
        self.queue = []                # reference queue, oldest first
        self.tp_queue = []             # reference fallback queue, oldest first
        self.fallback = Fallback(self)
        # fallback statistics and the pulses expected in the next cycle
        self.tp_entries = {"bypass": 0, "list0": 0, "ask": 0, "watchdog": 0}
        self.turned_away = 0
        self.asks_refused = 0
        self.tp_taken_pulses = 0
        self.turned_away_pulses = 0
        self.expect_taken = False
        self.expect_turned = False
        self.priority_waits = 0
        self.tp_stall_cycles = 0
        self.awaiting = {}             # rob_idx -> request without a result yet
        self.unreleased = []           # requests with a result and no release yet
        self.profiles_overload = [self.rng.randint(0, 1) for _ in range(16)]
        # statistics
        self.dispatches = []           # (cycle, engine, request number)
        self.escalated_pulses = 0
        self.timeout_pulses = 0
        self.bypasses = 0
        self.timeouts = 0
        self.stall_full_cycles = 0
        self.done_backpressure = 0
        self.max_occupancy = 0
        self.out_of_order = 0
        self.max_latency = {"done": 0, "bypass": 0, "timeout": 0}
        self.abort_idle_seen = []
        self.prev_dispatch = False
        self.reset_done_cycle = None
        # flush: level driven to the scheduler, and what it ended
        self.flushing = False
        self.flushing_seen = False
        self.flushed_words = 0
        self.flush_aborts = 0
        # data output of the running words: cycles of bytes before the done beat
        self.release_bytes = 0

    # ------------------------------------------------------------------
    # Requests

    def make_request(self, overload=None, plan=None, profile=None, flags=None, tp_eta=0, max_list=None):
        rng = self.rng
        if profile is None:
            profile = rng.randrange(16)
        if overload is None:
            overload = self.profiles_overload[profile]
        if flags is None:
            flags = 0
            for bit in (FLAG_SCREENED, FLAG_RETRIED, FLAG_LENGTH_ERROR, FLAG_COMBINED):
                if rng.random() < 0.25:
                    flags |= bit
        if plan is None:
            plan = self.random_plan()
        if max_list is None:
            max_list = rng.randint(1, 7)
        request = Request(len(self.requests), profile, overload, flags, plan, tp_eta=tp_eta,
                          max_list=max_list)
        self.requests.append(request)
        self.to_send.append(request)
        return request

    def random_plan(self, timeout_rate=0.1):
        rng = self.rng
        count = rng.choice([0, 1, 1, 2, 2, 3, 4])
        passes = []
        for _ in range(count):
            if rng.random() < timeout_rate:
                passes.append(self.watchdog + rng.choice([1, 1, 2, 5]))
            elif rng.random() < 0.15:
                passes.append(self.watchdog)
            else:
                passes.append(rng.randint(1, self.watchdog))
        status = OK if rng.random() < 0.6 else FAILED
        return Plan(pre=rng.choice([0, 1, 3, 10, 2 * self.watchdog]), passes=passes, status=status,
                    corrected=rng.randint(1, 16), list_size=rng.randint(1, 4),
                    extra_flags=FLAG_RETRIED if rng.random() < 0.1 else 0,
                    abort_cycles=rng.choice([1, 2, 5, ENGINE_ABORT_CYCLES]), rest=rng.choice([0, 0, 1, 3]))

    def request_bits(self, request):
        bits = self.rng.getrandbits(REQ_W)
        bits = set_field(bits, REQ_FIELDS, "ctx.rob_idx", request.rob_idx)
        bits = set_field(bits, REQ_FIELDS, "ctx.ret_slot", request.ret_slot)
        bits = set_field(bits, REQ_FIELDS, "flags", request.flags)
        bits = set_field(bits, REQ_FIELDS, "ctx.hdr.prof.index", request.profile)
        bits = set_field(bits, REQ_FIELDS, "ctx.hdr.prof.user.overload", request.overload)
        bits = set_field(bits, REQ_FIELDS, "ctx.hdr.prof.user.tp_eta", request.tp_eta)
        bits = set_field(bits, REQ_FIELDS, "ctx.hdr.prof.user.max_list", request.max_list)
        request.erasures = get_field(bits, REQ_FIELDS, "erasures")
        # the engine shows the request with the retried flag once it restarted the word
        request.word_req = bits
        if request.plan.extra_flags & FLAG_RETRIED:
            request.word_req = set_field(bits, REQ_FIELDS, "flags", request.flags | FLAG_RETRIED)
        return bits

    # ------------------------------------------------------------------
    # Reset and main loop

    async def reset(self):
        dut = self.dut
        # reset low before the first rising edge, so no check sees the
        # random start state
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        dut.watchdog.value = self.watchdog
        dut.esc_valid.value = 0
        dut.esc_req.value = 0
        dut.start_ready.value = 0
        dut.pass_start.value = 0
        dut.dma_fire.value = 0
        dut.dma_last.value = 0
        dut.flush_abort.value = 0
        dut.done_valid.value = 0
        dut.done_result.value = 0
        dut.ask_valid.value = 0
        dut.ask_result.value = 0
        dut.word_req.value = 0
        dut.tp_start_ready.value = 0
        dut.tp_done_valid.value = 0
        dut.tp_done_result.value = 0
        await Timer(3 * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk)
        check(int(dut.esc_ready.value) == 0, "esc_ready high in reset")
        check(int(dut.start_valid.value) == 0, "start_valid high in reset")
        check(int(dut.rob_valid.value) == 0, "rob_valid high in reset")
        check(int(dut.ret_free_valid.value) == 0, "ret_free_valid high in reset")
        dut.rst_n.value = 1
        self.reset_done_cycle = self.cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await Timer(1, unit="ns")
        self.sample()

    async def run(self, cycles=None, until=None, limit=200000):
        start = self.cycle
        while True:
            if cycles is not None and self.cycle - start >= cycles:
                return
            if until is not None and until():
                return
            check(self.cycle - start < limit, f"no progress after {limit} cycles")
            await self.step()

    def all_done(self):
        return (not self.to_send and self.driving is None and not self.awaiting and not self.unreleased
                and not self.tp_queue and not self.fallback.words and self.fallback.presenting is None)

    async def run_to_end(self, limit=200000):
        await self.run(until=self.all_done, limit=limit)
        await self.run(cycles=30)
        self.final_checks()

    # ------------------------------------------------------------------
    # Drive phase, just after the falling edge

    def drive(self):
        dut = self.dut
        rng = self.rng
        if self.driving is None and self.to_send and self.free_rob and self.free_slots \
                and self.cycle >= self.to_send[0].not_before and rng.random() < self.send_rate:
            request = self.to_send.pop(0)
            request.rob_idx = self.free_rob.pop(rng.randrange(len(self.free_rob)))
            request.ret_slot = self.free_slots.pop(rng.randrange(len(self.free_slots)))
            request.bits = self.request_bits(request)
            request.sent_cycle = self.cycle
            self.driving = request
        if self.driving is not None:
            dut.esc_valid.value = 1
            dut.esc_req.value = self.driving.bits
        else:
            dut.esc_valid.value = 0
            dut.esc_req.value = rng.getrandbits(REQ_W)

        ready = pulse = done = 0
        fire = last = 0
        result = 0
        asks = ask_results = word_reqs = 0
        for engine in self.engines:
            engine.tick(self.cycle - 1)
            # random not-ready cycles while idle, but not at the end of an abort
            settled = engine.last_aborted is None or engine.last_aborted.result_cycle is not None
            engine.stalled = engine.word is None and settled and rng.random() < engine.idle_stall_rate
            e = engine.index
            ready |= engine.start_ready << e
            p, d = engine.drive_values(self.cycle)
            f, l = engine.release_values(self.cycle)
            fire |= f << e
            last |= l << e
            pulse |= p << e
            done |= d << e
            value = engine.done_result if d else rng.getrandbits(RESULT_W)
            result |= value << (RESULT_W * e)
            asks |= int(engine.asking) << e
            value = engine.ask_result() if engine.asking else rng.getrandbits(RESULT_W)
            ask_results |= value << (RESULT_W * e)
            word_reqs |= engine.word_req << (REQ_W * e)
        dut.start_ready.value = ready
        dut.pass_start.value = pulse
        dut.dma_fire.value = fire
        dut.dma_last.value = last
        self.flushing_seen = self.flushing
        dut.flush_abort.value = int(self.flushing)
        dut.done_valid.value = done
        dut.done_result.value = result
        dut.ask_valid.value = asks
        dut.ask_result.value = ask_results
        dut.word_req.value = word_reqs
        tp_ready, tp_done, tp_result = self.fallback.drive(self.cycle)
        dut.tp_start_ready.value = tp_ready
        dut.tp_done_valid.value = tp_done
        dut.tp_done_result.value = tp_result

    # ------------------------------------------------------------------
    # Sample phase: the values that the next rising edge takes

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        esc_valid = int(dut.esc_valid.value)
        esc_ready = int(dut.esc_ready.value)
        start_valid = int(dut.start_valid.value)
        start_ready = int(dut.start_ready.value)
        start_req = int(dut.start_req.value)
        aborts = int(dut.engine_abort.value)
        done_valid = int(dut.done_valid.value)
        done_ready = int(dut.done_ready.value)
        rob_valid = int(dut.rob_valid.value)
        rob_result = int(dut.rob_result.value)
        free_valid = int(dut.ret_free_valid.value)
        free_slot = int(dut.ret_free_slot.value)
        escalated = int(dut.word_escalated.value)
        timeout = int(dut.word_timeout.value)
        ask_done = int(dut.ask_done.value)
        ask_taken = int(dut.ask_taken.value)
        tp_start_valid = int(dut.tp_start_valid.value)
        tp_start_ready = int(dut.tp_start_ready.value)
        tp_start_req = int(dut.tp_start_req.value)
        tp_done_valid = int(dut.tp_done_valid.value)
        tp_done_ready = int(dut.tp_done_ready.value)
        tp_taken = int(dut.tp_taken.value)
        tp_turned_away = int(dut.tp_turned_away.value)
        occupancy = len(self.queue)
        tp_occupancy = len(self.tp_queue)
        self.max_occupancy = max(self.max_occupancy, occupancy)

        # Fallback statistics pulses of the previous cycle's entry decision
        check(tp_taken == int(self.expect_taken), f"cycle {cycle}: tp_taken {tp_taken}, "
              f"expected {int(self.expect_taken)}")
        check(tp_turned_away == int(self.expect_turned), f"cycle {cycle}: tp_turned_away "
              f"{tp_turned_away}, expected {int(self.expect_turned)}")
        self.tp_taken_pulses += tp_taken
        self.turned_away_pulses += tp_turned_away
        self.expect_taken = self.expect_turned = False

        # Statistics pulse of the previous cycle's dispatch
        check(escalated == int(self.prev_dispatch), f"cycle {cycle}: word_escalated {escalated}, "
              f"dispatch in the previous cycle {self.prev_dispatch}")
        self.escalated_pulses += escalated

        # Results and releases first: they were decided before this cycle
        if rob_valid:
            self.take_result(cycle, unpack_result(rob_result), timeout)
        else:
            check(timeout == 0, f"cycle {cycle}: word_timeout without a result")
        if free_valid:
            self.take_release(cycle, free_slot)

        # Fallback results
        if tp_done_valid and tp_done_ready:
            self.fallback.done(cycle)

        # Engines the reference sees free, before this cycle's events
        available = [e for e in range(ENGINES) if (start_ready >> e) & 1 and self.engine_free(e)]

        # Engine aborts, as the reference predicts them
        for engine in self.engines:
            e = engine.index
            if (aborts >> e) & 1 and engine.expected_abort != cycle and self.flushing_seen:
                # A flush abort, never inside the engine's data output
                word = engine.word
                check(word is not None and engine.abort_seen is None,
                      f"cycle {cycle}: flush abort to engine {e} without a running word")
                count = self.release_bytes
                if count and engine.done_cycle is not None:
                    first = engine.done_cycle - count
                    inside = first > engine.start_cycle and first <= cycle - 1 < engine.done_cycle - 1
                    check(not inside, f"cycle {cycle}: flush abort inside a data word of engine {e}")
                passes = sum(1 for p in engine.pass_cycles if p < cycle)
                engine.abort(cycle)
                word.flushed = True
                self.flush_aborts += 1
                word.expected = dict(rob_idx=word.rob_idx, ret_slot=word.ret_slot, status=ABORTED,
                                     path=PATH_SOFT, flags=word.flags, corrected=0, list_size=0,
                                     passes=passes, erasures=0, erase_limit=0)
                word.final_cycle = engine.ready_from
            elif (aborts >> e) & 1:
                word = engine.word
                check(word is not None and engine.abort_seen is None,
                      f"cycle {cycle}: abort to engine {e} without a running word")
                check(engine.expected_abort == cycle,
                      f"cycle {cycle}: abort to engine {e} for word {word.number}, "
                      f"expected at {engine.expected_abort}")
                engine.abort(cycle)
                word.timed_out = True
                word.abort_open = True
                self.timeouts += 1
                word.expected = dict(rob_idx=word.rob_idx, ret_slot=word.ret_slot, status=FAILED,
                                     path=PATH_SOFT, flags=word.flags | FLAG_TIMEOUT, corrected=0,
                                     list_size=0, passes=engine.passes_before_abort,
                                     erasures=word.erasures, erase_limit=0)
                # the word may end once the engine is idle again
                word.final_cycle = engine.ready_from
                self.abort_idle_seen.append(word.plan.abort_cycles)
            elif engine.word is not None and engine.abort_seen is None and engine.expected_abort is not None:
                check(cycle < engine.expected_abort,
                      f"cycle {cycle}: no abort to engine {e} for word {engine.word.number}, "
                      f"expected at {engine.expected_abort}")

        # Done handshakes; an aborted engine's done beat is never taken
        for engine in self.engines:
            e = engine.index
            valid = (done_valid >> e) & 1
            ready = (done_ready >> e) & 1
            if engine.abort_seen is not None:
                check(not ready, f"cycle {cycle}: done_ready to aborted engine {e}")
                continue
            if valid and not ready:
                self.done_backpressure += 1
            if valid and ready:
                word = engine.word
                check(word is not None, f"cycle {cycle}: done taken from idle engine {e}")
                fields = unpack_result(engine.done_result)
                fields["flags"] |= word.flags
                word.expected = fields
                word.final_cycle = cycle
                engine.done(cycle)

        # Dispatch against the reference queue, before this cycle's accept
        fired = start_valid & start_ready
        check(fired & (fired - 1) == 0, f"cycle {cycle}: two dispatches at once ({fired:b})")
        if self.flushing_seen:
            check(fired == 0, f"cycle {cycle}: dispatch during a flush")
        elif self.queue and available:
            check(fired != 0, f"cycle {cycle}: queue holds {len(self.queue)} words and engines "
                  f"{available} are free, but nothing is dispatched")
        self.prev_dispatch = fired != 0
        if fired:
            e = fired.bit_length() - 1
            check(self.queue, f"cycle {cycle}: dispatch to engine {e} from an empty queue")
            lower = [a for a in available if a < e]
            check(not lower, f"cycle {cycle}: dispatch to engine {e} while engines {lower} are free")
            engine = self.engines[e]
            check(engine.word is None, f"cycle {cycle}: dispatch to busy engine {e}")
            request = self.queue.pop(0)
            given = (start_req >> (REQ_W * e)) & ((1 << REQ_W) - 1)
            check(given == request.bits, f"cycle {cycle}: engine {e} got a request other than "
                  f"word {request.number} at the queue head (rob_idx "
                  f"{get_field(given, REQ_FIELDS, 'ctx.rob_idx')} vs {request.rob_idx})")
            request.engine = e
            engine.start(request, cycle, self.watchdog)
            self.dispatches.append((cycle, e, request.number))

        # The fallback takes its queue in order, never during a flush
        if self.flushing_seen:
            check(tp_start_valid == 0, f"cycle {cycle}: fallback start during a flush")
        else:
            check(tp_start_valid == int(bool(self.tp_queue)), f"cycle {cycle}: fallback start_valid "
                  f"{tp_start_valid} with {len(self.tp_queue)} words in the fallback queue")
        if tp_start_valid and tp_start_ready:
            entry = self.tp_queue.pop(0)
            check(tp_start_req == self.tp_bits(entry), f"cycle {cycle}: fallback got a request other "
                  f"than word {entry.word.number} at the head of the fallback queue")
            self.fallback.start(entry, cycle)

        # A flush ends every queued word ABORTED, without dispatch
        if self.flushing_seen:
            for request in self.queue:
                self.end_flushed(request, cycle)
            self.queue = []
            for entry in self.tp_queue:
                self.end_flushed(entry.word, cycle, entry)
            self.tp_queue = []

        # Fallback entry: one word per cycle, a watchdog hand-over first, then
        # an engine's ask, then the correction stream, lower engines first
        wants = []
        for engine in self.engines:
            e = engine.index
            word = engine.last_aborted
            if word is not None and word.abort_open and engine.word is None and (start_ready >> e) & 1:
                if self.flushing_seen or not word.tp_eta:
                    word.abort_open = False
                else:
                    wants.append(("watchdog", engine))
        expected_done = expected_taken = 0
        for engine in self.engines:
            if engine.asking:
                if self.flushing_seen or not engine.word.tp_eta:
                    expected_done |= 1 << engine.index
                else:
                    wants.append(("ask", engine))
        stream_want = False
        if esc_valid and not self.flushing_seen:
            request = self.driving
            stream_want = request.max_list == 0 or (occupancy == QUEUE_DEPTH and request.overload
                                                    and request.tp_eta)
            if stream_want:
                wants.append(("stream", None))
        winner = wants[0] if wants else None
        room = tp_occupancy < TP_QUEUE_DEPTH
        self.priority_waits += max(0, len(wants) - 1)
        if winner is not None and winner[0] == "watchdog":
            engine = winner[1]
            word = engine.last_aborted
            word.abort_open = False
            word.final_cycle = cycle
            if room:
                word.timed_out = False
                self.timeouts -= 1
                word.expected = None
                word.left_engine = True
                engine.last_aborted = None
                flags = get_field(word.word_req, REQ_FIELDS, "flags") & ~FLAG_TIMEOUT
                self.push_tp(TpEntry(word, word.word_req, ROUTE_ENGINE, flags, 0, engine.passes_before_abort),
                             "watchdog")
            else:
                self.expect_turned = True
                self.turned_away += 1
        if winner is not None and winner[0] == "ask":
            engine = winner[1]
            expected_done |= 1 << engine.index
            if room:
                expected_taken |= 1 << engine.index
        check(ask_done == expected_done and ask_taken == expected_taken,
              f"cycle {cycle}: ask answers done {ask_done:b} taken {ask_taken:b}, expected "
              f"{expected_done:b} {expected_taken:b}")
        for engine in self.engines:
            if (ask_done >> engine.index) & 1:
                word = engine.word
                taken = bool((ask_taken >> engine.index) & 1)
                if taken:
                    flags = (get_field(word.word_req, REQ_FIELDS, "flags") | word.flags
                             | word.plan.extra_flags) & ~FLAG_TIMEOUT
                    self.push_tp(TpEntry(word, word.word_req, ROUTE_ENGINE, flags, word.plan.list_size,
                                         len(word.plan.passes)), "ask")
                else:
                    self.asks_refused += 1
                    if engine.word.tp_eta and not self.flushing_seen:
                        self.expect_turned = True
                        self.turned_away += 1
                engine.answer(cycle, taken)

        # The request port, with the occupancy at the start of this cycle
        if esc_valid and self.flushing_seen:
            # the drain shares the bypass register, so the port may stall
            if esc_ready:
                request = self.driving
                self.driving = None
                self.awaiting[request.rob_idx] = request
                request.route = "queue"
                self.end_flushed(request, cycle)
        elif esc_valid and stream_want:
            request = self.driving
            if winner[0] != "stream":
                check(not esc_ready, f"cycle {cycle}: stream request taken while a hand-over has priority")
            elif room:
                if cycle > self.reset_done_cycle + 1:
                    check(esc_ready, f"cycle {cycle}: fallback route refused with room in the fallback queue")
            elif request.max_list == 0 and not request.overload:
                check(not esc_ready, f"cycle {cycle}: stall profile taken with a full fallback queue")
                self.tp_stall_cycles += 1
            if esc_ready:
                self.driving = None
                self.awaiting[request.rob_idx] = request
                if room:
                    request.route = "fallback"
                    route = ROUTE_LIST0 if request.max_list == 0 else ROUTE_BYPASS
                    self.push_tp(TpEntry(request, request.bits, route, request.flags, 0, 0),
                                 "list0" if route == ROUTE_LIST0 else "bypass")
                else:
                    self.bypass(request, cycle)
                    if request.tp_eta:
                        self.expect_turned = True
                        self.turned_away += 1
        elif esc_valid:
            request = self.driving
            if occupancy == QUEUE_DEPTH:
                if request.overload:
                    pass
                else:
                    check(not esc_ready, f"cycle {cycle}: stall profile accepted into a full queue")
                    self.stall_full_cycles += 1
            elif cycle > self.reset_done_cycle + 1:
                check(esc_ready, f"cycle {cycle}: request refused with {occupancy} words queued")
            if esc_ready:
                self.driving = None
                self.awaiting[request.rob_idx] = request
                if occupancy == QUEUE_DEPTH:
                    self.bypass(request, cycle)
                else:
                    request.route = "queue"
                    self.queue.append(request)

    def end_flushed(self, request, cycle, entry=None):
        request.flushed = True
        self.flushed_words += 1
        request.expected = dict(rob_idx=request.rob_idx, ret_slot=request.ret_slot, status=ABORTED,
                                path=PATH_HARD, flags=request.flags, corrected=0, list_size=0, passes=0,
                                erasures=0, erase_limit=0)
        if entry is not None:
            request.expected.update(tp_route=entry.route, flags=entry.flags)
        request.final_cycle = cycle

    def bypass(self, request, cycle):
        request.route = "bypass"
        request.expected = dict(rob_idx=request.rob_idx, ret_slot=request.ret_slot, status=FAILED,
                                path=PATH_BYPASS, flags=request.flags, corrected=0, list_size=0,
                                passes=0, erasures=request.erasures, erase_limit=0)
        request.final_cycle = cycle
        self.bypasses += 1

    def push_tp(self, entry, kind):
        check(len(self.tp_queue) < TP_QUEUE_DEPTH, "reference fallback queue overflow")
        entry.word.tp_route = entry.route
        self.tp_queue.append(entry)
        self.tp_entries[kind] += 1
        self.expect_taken = True

    def tp_bits(self, entry):
        esc = set_field(entry.bits, REQ_FIELDS, "flags", entry.flags)
        eta = get_field(esc, REQ_FIELDS, "ctx.hdr.prof.user.tp_eta")
        return (((((esc << 3 | eta) << 2 | entry.route) << 3) | entry.list_size) << 4) | entry.passes

    def engine_free(self, index):
        """The reference's view: the engine's last word has had its done taken or its timeout result out."""
        return not any(r.engine == index and not r.left_engine and (r.expected is None or r.timed_out)
                       for r in self.awaiting.values())

    def take_result(self, cycle, fields, timeout):
        rob_idx = fields["rob_idx"]
        word = self.awaiting.pop(rob_idx, None)
        check(word is not None, f"cycle {cycle}: result for rob_idx {rob_idx}, which has no word waiting")
        check(word.expected is not None, f"cycle {cycle}: result for word {word.number} before it ended")
        expected = {"tp_route": 0, "tp_found": 0, **word.expected}
        check(fields == expected, f"cycle {cycle}: word {word.number} ({word.route}) result {fields}, "
              f"expected {expected}")
        check(timeout == int(word.timed_out), f"cycle {cycle}: word_timeout {timeout} for word {word.number}")
        self.timeout_pulses += timeout
        latency = cycle - word.final_cycle
        kind = "timeout" if word.timed_out else ("bypass" if word.route == "bypass" else "done")
        if word.flushed:
            kind = "flush"
        self.max_latency[kind] = max(self.max_latency.get(kind, 0), latency)
        bound = COMPLETION_BOUND + (COMPLETION_CYCLES if kind == "timeout" else 0)
        if kind == "flush":
            # queued words leave one at a time through the shared bypass register
            bound = (QUEUE_DEPTH + TP_QUEUE_DEPTH + 2) * SOURCES + COMPLETION_CYCLES
        check(latency <= bound, f"cycle {cycle}: word {word.number} ({kind}) result after {latency} cycles")
        # overtaking: a word dispatched later finishes first
        if word.route == "queue":
            earlier = [r for r in self.awaiting.values() if r.route == "queue" and r.engine is not None
                       and r.number < word.number]
            if earlier:
                self.out_of_order += 1
        word.result_cycle = cycle
        word.result_fields = fields
        self.unreleased.append(word)
        self.free_rob.append(rob_idx)

    def take_release(self, cycle, slot):
        matches = [w for w in self.unreleased if w.ret_slot == slot]
        check(len(matches) == 1, f"cycle {cycle}: release of slot {slot} matches {len(matches)} ended words")
        word = matches[0]
        check(cycle - word.result_cycle <= 4, f"cycle {cycle}: slot of word {word.number} released late")
        self.unreleased.remove(word)
        word.released = True
        self.free_slots.append(slot)

    def final_checks(self):
        check(not self.to_send and self.driving is None, "requests left unsent")
        for word in self.requests:
            check(word.result_cycle is not None, f"word {word.number} has no result")
            check(word.released, f"word {word.number} has no release")
        check(not self.queue, "reference queue not empty")
        check(self.escalated_pulses == len(self.dispatches),
              f"{self.escalated_pulses} word_escalated pulses for {len(self.dispatches)} dispatches")
        check(self.timeout_pulses == self.timeouts,
              f"{self.timeout_pulses} word_timeout pulses for {self.timeouts} timeouts")
        check(not self.tp_queue, "reference fallback queue not empty")
        never_dispatched = sum(1 for r in self.requests if r.engine is None)
        check(len(self.dispatches) + never_dispatched == len(self.requests), "a word was dispatched twice")
        check(self.tp_taken_pulses == sum(self.tp_entries.values()),
              f"{self.tp_taken_pulses} tp_taken pulses for {self.tp_entries} fallback entries")
        check(self.turned_away_pulses == self.turned_away,
              f"{self.turned_away_pulses} tp_turned_away pulses for {self.turned_away} words turned away")
        for word in self.requests:
            check(word.result_fields["tp_route"] == word.tp_route,
                  f"word {word.number} has route {word.result_fields['tp_route']}, expected {word.tp_route}")

    def summary(self):
        return (f"{len(self.requests)} words, {len(self.dispatches)} dispatched, {self.bypasses} bypassed, "
                f"{self.timeouts} timed out, {self.out_of_order} out of order, max queue {self.max_occupancy}, "
                f"{self.stall_full_cycles} stall cycles, {self.done_backpressure} done backpressure cycles, "
                f"max latency {self.max_latency}, fallback entries {self.tp_entries}, "
                f"{self.turned_away} turned away, {self.asks_refused} asks refused, "
                f"{self.priority_waits} entry waits, {self.tp_stall_cycles} fallback stall cycles, "
                f"{self.cycle} cycles")
