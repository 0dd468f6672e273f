"""Escalation scheduler against the reference in sched_env."""

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from sched_env import (ENGINE_ABORT_CYCLES, FAILED, FLAG_RETRIED, QUEUE_DEPTH, REQ_FIELDS, REQ_W,
                       RESULT_W, ROUTE_ENGINE, TP_QUEUE_DEPTH, TP_TAIL_W, Env, Plan, check, get_field,
                       set_field)


async def started(dut, watchdog=40, salt=0):
    env = Env(dut, seed=random.getrandbits(32) ^ salt, watchdog=watchdog)
    await env.reset()
    return env


@cocotb.test()
async def test_layout(dut):
    """The test's bit layout of the request matches the package."""
    env = await started(dut)
    check(int(dut.layout_req_bits.value) == REQ_W, f"esc_req_t is {int(dut.layout_req_bits.value)} bits")
    check(int(dut.layout_result_bits.value) == RESULT_W, "word_result_t width")
    check(int(dut.layout_tp_req_bits.value) == REQ_W + TP_TAIL_W, "tp_req_t width")
    rng = env.rng
    for _ in range(20):
        bits = rng.getrandbits(REQ_W)
        for name in ("ctx.rob_idx", "ctx.ret_slot", "flags", "ctx.hdr.prof.user.overload", "ctx.hdr.prof.index",
                     "erasures"):
            bits = set_field(bits, REQ_FIELDS, name, rng.getrandbits(REQ_FIELDS[name][1]))
        await FallingEdge(dut.clk)
        dut.esc_valid.value = 0
        dut.esc_req.value = bits
        await Timer(1, unit="ns")
        for port, name in (("layout_rob_idx", "ctx.rob_idx"), ("layout_ret_slot", "ctx.ret_slot"),
                           ("layout_flags", "flags"), ("layout_overload", "ctx.hdr.prof.user.overload"),
                           ("layout_profile", "ctx.hdr.prof.index"), ("layout_erasures", "erasures")):
            seen = int(getattr(dut, port).value)
            check(seen == get_field(bits, REQ_FIELDS, name), f"{name}: tb decodes {seen}")


@cocotb.test()
async def test_random_mixed(dut):
    """Random requests of 16 profiles with random OVERLOAD bits, random passes, some timeouts."""
    env = await started(dut, watchdog=40)
    env.send_rate = 0.5
    for _ in range(500):
        env.make_request()
    await env.run_to_end()
    dut._log.info(env.summary())
    check(env.timeouts > 5, "too few timeouts")
    check(env.out_of_order > 20, "too few words finishing out of order")


@cocotb.test()
async def test_full_queue_stall(dut):
    """Stall profiles only: slow engines fill the queue, the stream is held, nothing is bypassed."""
    env = await started(dut, watchdog=200)
    for _ in range(120):
        env.make_request(overload=0, plan=Plan(pre=5, passes=[env.rng.randint(20, 60)],
                                                corrected=3, list_size=1))
    await env.run_to_end()
    dut._log.info(env.summary())
    check(env.max_occupancy == QUEUE_DEPTH, "queue never full")
    check(env.stall_full_cycles > 100, "stream hardly stalled")
    check(env.bypasses == 0, "a stall profile was bypassed")


@cocotb.test()
async def test_full_queue_bypass(dut):
    """Bypass and stall profiles against a full queue: bypass words complete at once, stall words wait."""
    env = await started(dut, watchdog=200)
    for _ in range(300):
        overload = 1 if env.rng.random() < 0.7 else 0
        env.make_request(overload=overload, plan=Plan(pre=2, passes=[env.rng.randint(10, 40)] * 2,
                                                       corrected=2, list_size=2))
    await env.run_to_end()
    dut._log.info(env.summary())
    check(env.bypasses > 50, "too few bypasses")
    check(env.stall_full_cycles > 0, "no stall profile met a full queue")


@cocotb.test()
async def test_watchdog(dut):
    """Passes at, just over and well over WATCHDOG; several short passes; long front end; each abort bound."""
    watchdog = 30
    env = await started(dut, watchdog=watchdog)
    cases = [
        Plan(pre=2, passes=[watchdog]),                         # exactly WATCHDOG: no timeout
        Plan(pre=2, passes=[watchdog + 1], abort_cycles=1),     # one over: timeout in pass 1
        Plan(pre=2, passes=[5, watchdog + 1], abort_cycles=ENGINE_ABORT_CYCLES),
        Plan(pre=2, passes=[watchdog - 1] * 4),                 # long word, each pass short
        Plan(pre=3 * watchdog, passes=[3]),                     # front end is not a pass
        Plan(pre=0, passes=[1, 1, 200], abort_cycles=7),        # hung in pass 3
        Plan(pre=0, passes=[], status=FAILED),                  # no pass at all
        Plan(pre=1, passes=[watchdog + 1, 3], abort_cycles=2),
    ]
    for plan in cases:
        env.make_request(overload=0, plan=plan)
    await env.run_to_end()
    expected = [False, True, True, False, False, True, False, True]
    for word, timed_out in zip(env.requests, expected):
        check(word.timed_out == timed_out, f"word {word.number} timed out {word.timed_out}, expected {timed_out}")
    check(env.requests[2].expected["passes"] == 2, "passes of a timeout in pass 2")
    check(env.requests[5].expected["passes"] == 3, "passes of a timeout in pass 3")
    # a random batch with short watchdog
    for _ in range(200):
        env.make_request(plan=env.random_plan(timeout_rate=0.3))
    await env.run_to_end()
    dut._log.info(env.summary())
    check(ENGINE_ABORT_CYCLES in env.abort_idle_seen, "no abort that used the whole idle bound")


@cocotb.test()
async def test_out_of_order(dut):
    """Engine 0 holds a long word while engine 1 finishes many short ones; results go out at once."""
    env = await started(dut, watchdog=1000)
    env.make_request(overload=0, plan=Plan(pre=0, passes=[600], corrected=7, list_size=3))
    for _ in range(40):
        env.make_request(overload=0, plan=Plan(pre=1, passes=[env.rng.randint(2, 12)], corrected=1))
    env.make_request(overload=0, plan=Plan(pre=0, passes=[300, 300], status=FAILED))
    for _ in range(40):
        env.make_request(overload=0, plan=Plan(pre=1, passes=[env.rng.randint(2, 12)], corrected=1))
    await env.run_to_end()
    dut._log.info(env.summary())
    first = env.requests[0]
    check(first.engine == 0, "the first word did not go to engine 0")
    check(sum(1 for w in env.requests[1:41] if w.result_cycle < first.result_cycle) >= 30,
          "short words did not overtake the long one")
    check(env.max_latency["done"] <= 4, "done results delayed")


@cocotb.test()
async def test_done_backpressure(dut):
    """Both engines and the bypass register finish together, so done beats wait for their register."""
    env = await started(dut, watchdog=100)
    # Engine 0 ends a short word, so it is last in the round-robin order.
    # Then both engines end a long word in the same cycle as a bypass word
    # meets the full queue: engine 0's result waits two cycles, and the done
    # beat of its next word (no passes) waits for it.
    for round_number in range(6):
        long_pass = 30 + 7 * round_number
        env.make_request(overload=0, plan=Plan(pre=0, passes=[5], corrected=2))
        env.make_request(overload=0, plan=Plan(pre=0, passes=[long_pass + 6], corrected=3))
        follow = env.make_request(overload=0, plan=Plan(pre=0, passes=[long_pass], corrected=4))
        for _ in range(QUEUE_DEPTH):
            env.make_request(overload=0, plan=Plan(pre=0, passes=[], corrected=1, rest=0))
        bypass = env.make_request(overload=1, plan=Plan(pre=0, passes=[], corrected=1))
        bypass.not_before = 1 << 30
        await env.run(until=lambda: follow.engine is not None)
        check(follow.engine == 0, "the third word did not go to engine 0")
        bypass.not_before = env.engines[0].done_cycle
        await env.run_to_end()
        check(bypass.route == "bypass", "the bypass word found room in the queue")
    # and a random stretch with short words and bypass words
    for number in range(200):
        env.make_request(overload=int(number % 3 != 0),
                         plan=Plan(pre=0, passes=[env.rng.randint(1, 4)] if number % 2 else [], rest=0))
    await env.run_to_end()
    dut._log.info(env.summary())
    check(env.done_backpressure >= 6, "done beats were not held in every round")


@cocotb.test()
async def test_dispatch_order(dut):
    """Engines drop start_ready at random while idle: strict queue order and the lowest free engine."""
    env = await started(dut, watchdog=60)
    for engine in env.engines:
        engine.idle_stall_rate = 0.4
    for _ in range(300):
        env.make_request(plan=Plan(pre=env.rng.randint(0, 3), passes=[env.rng.randint(1, 20)],
                                   rest=env.rng.randint(0, 2)))
    await env.run_to_end()
    dut._log.info(env.summary())
    to_one = sum(1 for _, e, _ in env.dispatches if e == 1)
    check(to_one > 30, "engine 1 was hardly used")
    numbers = [n for _, _, n in env.dispatches]
    check(numbers == sorted(numbers), "dispatch out of queue order")


async def flush_window(env, length):
    """Hold the flush level for a number of cycles with requests still coming, then, as the block's
    flush does, until every word held here has left."""
    env.flushing = True
    await env.run(cycles=length)
    rate = env.send_rate
    env.send_rate = 0.0
    await env.run(until=lambda: env.driving is None and not env.awaiting and not env.unreleased)
    env.flushing = False
    env.send_rate = rate


@cocotb.test()
async def test_flush_under_traffic(dut):
    """Flushes at random times under traffic: queued, escalating and running words end ABORTED, the
    others as usual, and every word leaves once with its slot."""
    env = await started(dut, watchdog=60)
    env.send_rate = 0.7
    env.release_bytes = 6
    for _ in range(400):
        env.make_request()
    while env.to_send or env.driving is not None:
        await env.run(cycles=env.rng.randint(20, 300), until=lambda: not env.to_send and env.driving is None)
        await flush_window(env, env.rng.randint(1, 80))
    await env.run_to_end()
    dut._log.info(f"{env.flushed_words} queued words and {env.flush_aborts} running words ended by "
                  f"flushes; {env.summary()}")
    check(env.flushed_words > 20, "too few queued words ended by a flush")
    check(env.flush_aborts > 5, "too few running words aborted by a flush")


@cocotb.test()
async def test_flush_inside_data_word(dut):
    """Flushes that start a few cycles before, at and after the first byte of engine 0's released
    word, with engine 1 idle: an abort lands before the word or waits for its last byte, and the
    first byte itself must count engine 0 as inside its word."""
    env = await started(dut, watchdog=400)
    env.release_bytes = 40
    engine = env.engines[0]
    for offset in range(-4, 5):
        env.make_request(plan=Plan(pre=3, passes=[60]))
        await env.run(until=lambda: engine.word is not None)
        check(env.engines[1].word is None, "engine 1 took a word")
        first_byte = engine.done_cycle - env.release_bytes
        await env.run(until=lambda: env.cycle >= first_byte + offset)
        await flush_window(env, 10)
        await env.run_to_end()


@cocotb.test()
async def test_flush_full_queue(dut):
    """A flush meets a full queue, slow engines and a bypass profile: the queue drains ABORTED and
    requests that meet a full queue wait instead of bypassing."""
    env = await started(dut, watchdog=400)
    for _ in range(40):
        env.make_request(overload=1, plan=Plan(pre=5, passes=[300], corrected=1, list_size=1))
    await env.run(cycles=60)
    check(env.bypasses > 0, "the queue never filled")
    bypasses = env.bypasses
    await flush_window(env, 200)
    check(env.bypasses == bypasses, "a word was bypassed during the flush")
    await env.run_to_end()
    check(env.flushed_words >= QUEUE_DEPTH, f"only {env.flushed_words} words drained by the flush")
    check(env.flush_aborts == 2, f"{env.flush_aborts} engines aborted by the flush, expected 2")


def ask_plan(env, **overrides):
    """A word that ends without a candidate and asks before its done beat."""
    rng = env.rng
    values = dict(pre=rng.randint(0, 3), passes=[rng.randint(2, 20) for _ in range(rng.randint(1, 3))],
                  status=FAILED, corrected=0, list_size=rng.randint(1, 4), ask=True,
                  after_ask=rng.choice([0, 1, 4]), rest=rng.choice([0, 1]),
                  extra_flags=FLAG_RETRIED if rng.random() < 0.3 else 0)
    values.update(overrides)
    return Plan(**values)


def fallback_request(env, kind, overload=None):
    """One request for a fallback route: bypass, list0, ask or watchdog."""
    rng = env.rng
    eta = rng.randint(1, 4)
    if kind == "list0":
        return env.make_request(overload=overload, tp_eta=eta, max_list=0,
                                plan=Plan(pre=0, passes=[1]))
    if kind == "ask":
        return env.make_request(overload=overload, tp_eta=eta, plan=ask_plan(env))
    if kind == "watchdog":
        return env.make_request(overload=overload, tp_eta=eta,
                                plan=Plan(pre=1, passes=[3, env.watchdog + rng.randint(1, 5)],
                                          abort_cycles=rng.choice([1, 2, 6]),
                                          extra_flags=FLAG_RETRIED if rng.random() < 0.3 else 0))
    return env.make_request(overload=1 if overload is None else overload, tp_eta=eta,
                            plan=Plan(pre=2, passes=[rng.randint(10, 30)]))


@cocotb.test()
async def test_fallback_routes(dut):
    """All three routes into the fallback queue beside ordinary words, with a slow fallback."""
    env = await started(dut, watchdog=40)
    env.send_rate = 0.6
    env.fallback.ready_rate = 0.3
    for _ in range(500):
        kind = env.rng.choice(["plain", "plain", "bypass", "list0", "ask", "watchdog"])
        if kind == "plain":
            env.make_request()
        else:
            fallback_request(env, kind)
    await env.run_to_end()
    dut._log.info(env.summary())
    for kind in ("bypass", "list0", "ask", "watchdog"):
        check(env.tp_entries[kind] > 5, f"too few fallback entries by route {kind}: {env.tp_entries}")
    check(env.turned_away > 5, "the fallback queue never turned a word away")
    check(env.escalated_pulses == len(env.dispatches), "word_escalated counted more than dispatches")


@cocotb.test()
async def test_fallback_full_stall(dut):
    """List-size-0 words of stall profiles against a full fallback queue: the stream waits, nothing
    is bypassed or turned away."""
    env = await started(dut, watchdog=200)
    env.fallback.ready_rate = 0.05
    env.fallback.latency = (30, 80)
    for _ in range(60):
        fallback_request(env, "list0", overload=0)
    await env.run_to_end()
    dut._log.info(env.summary())
    check(env.tp_stall_cycles > 50, "the stream hardly waited for the fallback queue")
    check(env.bypasses == 0 and env.turned_away == 0, "a stall word was bypassed or turned away")
    check(env.tp_entries["list0"] == 60, "not every word entered the fallback")
    check(not env.dispatches, "a list-size-0 word reached an engine")


@cocotb.test()
async def test_fallback_full_bypass(dut):
    """List-size-0 and bypass-route words of bypass profiles against a full fallback queue: they
    complete FAILED with path bypass and are counted as turned away."""
    env = await started(dut, watchdog=400)
    env.fallback.ready_rate = 0.05
    env.fallback.latency = (30, 80)
    for number in range(150):
        if number % 2:
            fallback_request(env, "list0", overload=1)
        else:
            env.make_request(overload=1, tp_eta=env.rng.randint(1, 4), plan=Plan(pre=2, passes=[150]))
    await env.run_to_end()
    dut._log.info(env.summary())
    check(env.tp_entries["list0"] > 3 and env.tp_entries["bypass"] > 0, f"entries {env.tp_entries}")
    check(env.turned_away > 20, "too few words turned away")
    check(env.turned_away == env.bypasses, "a bypass word of a fallback profile was not turned away")


@cocotb.test()
async def test_fallback_off_bypass(dut):
    """TP_ETA 0: a full engine queue bypasses as before and an engine's ask is refused at once."""
    env = await started(dut, watchdog=300)
    for number in range(120):
        if number % 3 == 0:
            env.make_request(overload=0, plan=ask_plan(env))
        else:
            env.make_request(overload=1, plan=Plan(pre=2, passes=[100]))
    await env.run_to_end()
    dut._log.info(env.summary())
    check(sum(env.tp_entries.values()) == 0 and env.turned_away == 0, "a word of TP_ETA 0 reached the fallback")
    check(env.asks_refused > 10 and env.bypasses > 10, "too few asks or bypasses")


@cocotb.test()
async def test_priority_collisions(dut):
    """Both engines end their words in the same cycle, by ask or by watchdog, while the stream sends
    list-size-0 words: one entry per cycle, hand-over first, then asks, lower engine first."""
    env = await started(dut, watchdog=30)
    env.fallback.ready_rate = 0.4
    env.fallback.latency = (2, 10)
    for round_number in range(40):
        eta = env.rng.randint(1, 4)
        # the second word starts a cycle later, so a shorter front end lines the ends up
        if round_number % 2:
            plans = [ask_plan(env, pre=1, passes=[12], after_ask=0), ask_plan(env, pre=0, passes=[12], after_ask=0)]
        else:
            plans = [Plan(pre=1, passes=[31], abort_cycles=2), Plan(pre=0, passes=[31], abort_cycles=2)]
        first = env.make_request(overload=0, tp_eta=eta, plan=plans[0])
        second = env.make_request(overload=0, tp_eta=eta, plan=plans[1])
        for _ in range(3):
            fallback_request(env, "list0", overload=0)
        await env.run(until=lambda: first.engine is not None and second.engine is not None)
        await env.run_to_end()
    # mixed: asks beside watchdog hand-overs
    for number in range(80):
        kind = ["ask", "watchdog", "list0"][number % 3]
        fallback_request(env, kind, overload=0)
    await env.run_to_end()
    dut._log.info(env.summary())
    # at least one wait in every round
    check(env.priority_waits >= 40, f"only {env.priority_waits} entry waits")
    check(env.tp_entries["ask"] > 20 and env.tp_entries["watchdog"] > 20, f"entries {env.tp_entries}")


@cocotb.test()
async def test_handover_retried(dut):
    """Words an engine restarted carry the retried flag into the fallback, by ask and by watchdog."""
    env = await started(dut, watchdog=40)
    words = []
    for number in range(40):
        kind = "ask" if number % 2 else "watchdog"
        word = fallback_request(env, kind, overload=0)
        word.plan.extra_flags = FLAG_RETRIED
        word.flags &= ~FLAG_RETRIED
        words.append(word)
    await env.run_to_end()
    dut._log.info(env.summary())
    handed = [w for w in words if w.tp_route == ROUTE_ENGINE]
    check(len(handed) == len(words), f"{len(words) - len(handed)} words were not handed over")
    for word in handed:
        check(word.result_fields["flags"] & FLAG_RETRIED, f"word {word.number} lost its retried flag")


@cocotb.test()
async def test_flush_with_fallback(dut):
    """A flush with words in both queues and in the fallback: the engine queue drains first, then the
    fallback queue, ABORTED with path hard and the route kept; nothing enters the fallback meanwhile."""
    env = await started(dut, watchdog=400)
    for _ in range(6):
        env.fallback.ready_rate = 0.0
        for _ in range(TP_QUEUE_DEPTH + 2):
            fallback_request(env, "list0", overload=1)
        for _ in range(QUEUE_DEPTH + 2):
            env.make_request(overload=0, plan=Plan(pre=5, passes=[300]))
        fallback_request(env, "ask", overload=0)
        await env.run(cycles=80)
        entries = sum(env.tp_entries.values())
        await flush_window(env, env.rng.randint(5, 60))
        check(sum(env.tp_entries.values()) == entries, "a word entered the fallback during the flush")
        env.fallback.ready_rate = 0.5
        await env.run_to_end()
    # and random traffic of every route with flushes
    env.send_rate = 0.7
    env.release_bytes = 4
    for _ in range(300):
        kind = env.rng.choice(["plain", "bypass", "list0", "ask", "watchdog"])
        word = env.make_request() if kind == "plain" else fallback_request(env, kind)
        word.plan.after_ask = max(word.plan.after_ask, env.release_bytes)
    while env.to_send or env.driving is not None:
        await env.run(cycles=env.rng.randint(20, 200), until=lambda: not env.to_send and env.driving is None)
        await flush_window(env, env.rng.randint(1, 60))
    await env.run_to_end()
    dut._log.info(env.summary())
    drained = [w for w in env.requests if w.flushed and w.tp_route]
    check(len(drained) >= 6 * TP_QUEUE_DEPTH, f"only {len(drained)} words drained from the fallback queue")
