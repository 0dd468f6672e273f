"""Issue rate and outstanding bursts of the output DMA with short words."""

import random

import cocotb

from rob_env import NUM_SRC, OK, PATH_HARD, Env, Result, add_extrinsic, check, make_word
from sizes import scaled

OUTSTANDING_LIMIT = 32
EXT_OUTSTANDING_LIMIT = 30
# Words left out of the rate figures while the pipeline fills
WARM_UP = 16
PACE_FRACTION = 0.98
KINDS = ("data", "ext", "record")


class PacedEnv(Env):
    """Word entry that offers the next word a fixed number of cycles after it took the previous
    one, and only inside the DMA's entry window, against a subordinate that is always ready and
    answers each burst a fixed number of cycles after its last W beat."""

    def __init__(self, dut, period, response_delay=1):
        super().__init__(dut, seed=random.getrandbits(32))
        self.period = period
        self.alloc_rate = 0.0
        self.aw_ready_rate = self.w_ready_rate = self.b_valid_rate = 1.0
        self.b_delay = (response_delay, response_delay)
        self.consumer_rate = 1.0
        self.hard_delay = (0, 0)
        self.result_delay = (0, 0)
        self.src_rate = [1.0] * NUM_SRC
        self.entry_window_en.set(1)

        self.next_offer = 0
        self.offering = False
        # (cycle, taken, window open) for every cycle a word was offered
        self.offers = []
        self.aw_drop = None
        self.aw_dropped = 0
        self.kind_outstanding = dict.fromkeys(KINDS, 0)
        self.kind_peak = dict.fromkeys(KINDS, 0)

    def drive(self):
        super().drive()
        self.offering = bool(self.to_allocate) and self.cycle >= self.next_offer
        if self.offering:
            self.offer_allocation(self.to_allocate[0])
        if self.aw_drop is not None and self.aw_drop(self.cycle):
            self.aw_ready.set(0)
            self.aw_dropped += 1
        if self.b_driving is not None:
            self.b_driving[2].setdefault("b_valid_cycle", self.cycle)

    def sample(self):
        window = int(self.dut.dma_entry_window_open.value)
        waiting = len(self.to_allocate)
        super().sample()
        if self.offering:
            taken = len(self.to_allocate) < waiting
            self.offers.append((self.cycle, taken, window))
            if taken:
                self.next_offer = self.cycle + self.period

    def start_word(self, word):
        word.alloc_cycle = self.cycle
        super().start_word(word)

    def accept_aw(self):
        super().accept_aw()
        kind = self.aw_log[-1]["kind"]
        self.kind_outstanding[kind] += 1
        self.kind_peak[kind] = max(self.kind_peak[kind], self.kind_outstanding[kind])

    def complete_burst(self, burst):
        burst["complete_cycle"] = self.cycle
        super().complete_burst(burst)

    def answer_burst(self, burst):
        super().answer_burst(burst)
        self.kind_outstanding[burst["kind"]] -= 1

    def record_cycles(self):
        return {burst["seq"]: burst["cycle"] for burst in self.aw_log if burst["kind"] == "record"}


def short_word(env, k=1):
    """A hard-path word that completes OK, its data from source 0."""
    word = make_word(env.rng, 0, soft_rate=0.0, aborted_rate=0.0, k=k)
    word.result = Result(OK, PATH_HARD, corrected=env.rng.randint(0, 1))
    return word


async def started(dut, period, response_delay=1, start_clock=False):
    env = PacedEnv(dut, period, response_delay)
    await env.reset(start_clock=start_clock)
    return env


async def lone_latency(env, count=3):
    """Cycles from allocation to the record's AW handshake of a word that has the block to itself."""
    worst = 0
    for _ in range(count):
        word = env.add_word(short_word(env))
        await env.run(until=lambda: word.consumed, limit=5000)
        await env.run(cycles=10)
        worst = max(worst, env.record_cycles()[word.seq] - word.alloc_cycle)
    return worst


def response_timing(env, delay):
    """How many bursts saw bvalid each number of cycles after their last W beat, or after their AW
    handshake when that came later, and how many had the W beat first. A response is never earlier
    than the delay asked for, and it comes later only behind another response that bready holds."""
    gaps = {}
    early = 0
    for burst in env.aw_log:
        if "b_valid_cycle" not in burst:
            continue
        last_beat = burst["beat_cycles"][-1]
        check(burst["complete_cycle"] == max(burst["cycle"], last_beat),
              "the subordinate completed a burst before its AW and last W handshakes")
        gap = burst["b_valid_cycle"] - burst["complete_cycle"]
        gaps[gap] = gaps.get(gap, 0) + 1
        early += last_beat < burst["cycle"]
    check(min(gaps) == max(delay, 1), f"bvalid came {min(gaps)} cycles after a last W beat, expected {delay}")
    return gaps, early


def pace(env, words):
    """Word entry and issue figures after the warm-up words."""
    start = words[WARM_UP - 1].alloc_cycle + 1
    offers = [offer for offer in env.offers if offer[0] >= start]
    taken = sum(1 for _, accepted, _ in offers if accepted)
    closed = sum(1 for _, accepted, window in offers if not accepted and not window)
    full = len(offers) - taken - closed
    records = env.record_cycles()
    latency = [records[word.seq] - word.alloc_cycle for word in words]
    issued = sorted(records[word.seq] for word in words[WARM_UP:])
    spacing = [later - earlier for earlier, later in zip(issued, issued[1:])]
    measured = words[WARM_UP:]
    lifetimes = [burst["answered"] - burst["cycle"] for burst in env.aw_log if "answered" in burst]
    return {
        "offered": len(offers),
        "taken": taken,
        "fraction": taken / len(offers),
        "window_closed": closed,
        "rob_full": full,
        "word_period": (measured[-1].alloc_cycle - words[WARM_UP - 1].alloc_cycle) / len(measured),
        "latency_max": max(latency),
        "latency_first": latency[0],
        "latency_last": latency[-1],
        "record_spacing": (min(spacing), sum(spacing) / len(spacing), max(spacing)),
        "peak_outstanding": env.max_outstanding,
        "lifetime": (min(lifetimes), sum(lifetimes) / len(lifetimes), max(lifetimes)),
    }


def describe(figures):
    low, mean, high = figures["record_spacing"]
    shortest, average, longest = figures["lifetime"]
    return (f"{figures['taken']} of {figures['offered']} offered cycles taken ({100 * figures['fraction']:.2f}%), "
            f"refused {figures['window_closed']} with the window closed and {figures['rob_full']} with the "
            f"reorder buffer full; {figures['word_period']:.3f} cycles a word; record spacing {low} to {high}, "
            f"mean {mean:.3f}; allocation to record AW {figures['latency_first']} for the first word, "
            f"{figures['latency_last']} for the last, {figures['latency_max']} at most; at most "
            f"{figures['peak_outstanding']} bursts outstanding, AW to B {shortest} to {longest} cycles, "
            f"mean {average:.2f}")


async def paced_run(env, count):
    """The lone-word latency, then count words offered one every period cycles."""
    lone = await lone_latency(env)
    words = [env.add_word(short_word(env)) for _ in range(count)]
    await env.run_to_end()
    return lone, words, pace(env, words)


@cocotb.test()
async def test_issue_rate_short_words(dut):
    """RS(3,1) traffic: a 1-byte word and a hard OK result every 3 cycles, then every 2, with
    AWREADY and WREADY high and each response in the cycle after its last W beat. Word entry is
    never refused after the warm-up, and every record is issued within the lone word's latency
    plus two word periods of its allocation."""
    # 300 words a run in CI, 1,000 in make regress
    count = scaled(1000, 300)
    failures = []
    for period in (3, 2):
        env = await started(dut, period, start_clock=period == 3)
        lone, words, figures = await paced_run(env, count)
        gaps, early = response_timing(env, 1)
        bound = lone + 2 * period
        dut._log.info(f"a word every {period} cycles: lone word {lone} cycles to its record, bound {bound}; "
                      f"{describe(figures)}; bursts by cycles from the last W beat to bvalid {gaps}, "
                      f"{early} with W before AW")
        refused = figures["offered"] - figures["taken"]
        if refused:
            failures.append(f"every {period} cycles: word entry refused in {refused} cycles after the warm-up "
                            f"({figures['window_closed']} window closed, {figures['rob_full']} reorder buffer full)")
        if figures["latency_max"] > bound:
            failures.append(f"every {period} cycles: a record issued {figures['latency_max']} cycles after "
                            f"its allocation, bound {bound}")
    check(not failures, "; ".join(failures))


@cocotb.test()
async def test_issue_catch_up(dut):
    """A word every 3 cycles with AWREADY low in every seventh cycle. A record and a data burst can
    each go in every cycle, so the DMA makes up each lost cycle: word entry is never refused after
    the warm-up and every record is issued within the lone word's latency plus three word
    periods."""
    period = 3
    # 300 words in CI, 1,000 in make regress
    count = scaled(1000, 300)
    env = await started(dut, period, start_clock=True)
    lone = await lone_latency(env)

    # Seven is prime to the word period, so the lost cycle falls on every phase of a word in turn
    env.aw_drop = lambda cycle: cycle % 7 == 0
    words = [env.add_word(short_word(env)) for _ in range(count)]
    await env.run_to_end()
    figures = pace(env, words)
    bound = lone + 3 * period
    dut._log.info(f"AWREADY low in {env.aw_dropped} cycles: lone word {lone} cycles to its record, "
                  f"bound {bound}; {describe(figures)}")
    refused = figures["offered"] - figures["taken"]
    check(refused == 0 and figures["latency_max"] <= bound,
          f"word entry refused in {refused} cycles after the warm-up, and a record issued "
          f"{figures['latency_max']} cycles after its allocation against a bound of {bound}")


@cocotb.test()
async def test_outstanding_bursts_limit(dut):
    """With every response held for hundreds of cycles and more data queued than can be issued, the
    outstanding bursts (AW handshakes less B handshakes) reach exactly 32 and no burst is issued
    beyond them. With extrinsic chunks held the same way, they take at most 30, and a data burst
    that comes later is still issued."""
    env = await started(dut, period=1, start_clock=True)
    hold = 600
    failures = []

    # Data only
    env.b_stall_until = env.cycle + hold
    words = [env.add_word(short_word(env, k=env.rng.randint(1, 16))) for _ in range(40)]
    await env.run(cycles=hold - 100)
    held = env.outstanding
    issued = len(env.aw_log)
    await env.run(cycles=80)
    check(env.cycle < env.b_stall_until, "the responses were let go too early")
    late = len(env.aw_log) - issued
    queued = sum(1 for word in words if word.writes and word.bursts_issued < len(word.writes))
    await env.run_to_end()
    data_peak = env.max_outstanding
    dut._log.info(f"responses held: {held} bursts outstanding, {late} more issued in the next 80 cycles "
                  f"with {queued} data words waiting; at most {data_peak} outstanding over the run")
    check(queued > 0, "no data word was left waiting while the responses were held")
    if data_peak != OUTSTANDING_LIMIT or held != OUTSTANDING_LIMIT or late:
        failures.append(f"data: {held} bursts outstanding while held, {late} issued late, at most "
                        f"{data_peak} over the run, expected exactly {OUTSTANDING_LIMIT}")

    # Extrinsic chunks, then a data word behind them
    env.max_outstanding = 0
    env.kind_peak = dict.fromkeys(KINDS, 0)
    env.b_stall_until = env.cycle + hold
    chunked = env.add_word(short_word(env, k=16))
    add_extrinsic(env.rng, chunked, 255)
    await env.run(until=lambda: chunked.parts_left == 0 and len(chunked.ext_writes) == 1, limit=2000)
    await env.run(cycles=40)
    ext_held = env.kind_outstanding["ext"]
    later = env.add_word(short_word(env, k=16))
    await env.run(until=lambda: env.cycle >= env.b_stall_until - 20, limit=2 * hold)
    later_issued = later.bursts_issued
    await env.run_to_end()
    dut._log.info(f"extrinsic held: {ext_held} chunks outstanding of the word's 16, at most {env.kind_peak['ext']} "
                  f"extrinsic and {env.max_outstanding} in all; the later data burst "
                  f"{'was' if later_issued else 'was not'} issued while held")
    if env.kind_peak["ext"] > EXT_OUTSTANDING_LIMIT or env.max_outstanding > OUTSTANDING_LIMIT:
        failures.append(f"extrinsic: at most {env.kind_peak['ext']} chunks and {env.max_outstanding} "
                        f"bursts outstanding, limits {EXT_OUTSTANDING_LIMIT} and {OUTSTANDING_LIMIT}")
    if not later_issued:
        failures.append("a data burst behind held extrinsic chunks was not issued")
    check(not failures, "; ".join(failures))


@cocotb.test()
async def test_response_delay_sweep(dut):
    """A word every 3 cycles with every response 1 to 20 cycles after its last W beat. A response
    cannot come in the cycle of the last W beat, so a delay of 0 is the delay of 1 here. At each
    delay, after the warm-up, word entry takes the word in at least 98% of the cycles it is
    offered, and records leave at no less than 98% of the word rate."""
    period = 3
    # 200 words a delay in CI, 500 in make regress
    count = scaled(500, 200)
    failures = []
    for delay in range(1, 21):
        env = await started(dut, period, response_delay=delay, start_clock=delay == 1)
        lone, words, figures = await paced_run(env, count)
        gaps, _ = response_timing(env, delay)
        dut._log.info(f"response {delay} cycles after the last W beat: lone word {lone} cycles to its "
                      f"record; {describe(figures)}; bursts by cycles from the last W beat to bvalid {gaps}")
        spacing = figures["record_spacing"][1]
        if figures["fraction"] < PACE_FRACTION or spacing > period / PACE_FRACTION:
            failures.append(f"{delay} cycles ({100 * figures['fraction']:.2f}% taken, record spacing "
                            f"{spacing:.3f})")
    check(not failures, f"pace lost with the response at {', '.join(failures)}; the limits are "
          f"{100 * PACE_FRACTION:.0f}% of offered cycles taken and a mean record spacing of "
          f"{period / PACE_FRACTION:.3f} cycles")
