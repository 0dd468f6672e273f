"""Issue order of records and data bursts, and the addresses they go to."""

import random

import cocotb

import rob_env
from rob_env import (ABORTED, NUM_SRC, OK, PATH_HARD, PATH_NONE, RECORD_BYTES, RESP_OKAY, RESP_SLVERR,
                     SEQ_MASK, SLOT_BYTES, CheckError, Env, Result, check, make_word)
from sizes import scaled

# Bases just under a 4 GiB line, so slot 8 and ring entry 8 carry into bit 32
CARRY_SLOT_BASE = 0x0000_0012_FFFF_F800
CARRY_RING_BASE = 0x0000_0034_FFFF_FF80

# A base or CONS_IDX written over APB lands in its register on the access
# edge, so the DMA's input has it from the first cycle after the write. We
# count a burst as issued in the cycle its awvalid first rises, and the new
# value applies from the fourth cycle after the write, this many cycles after
# the input changed.
APPLY_DELAY = 3

# Held records that a late data word meets
RUN_LENGTH = 22


def quick_env(dut, ring_log2=6):
    """An always-ready bus, prompt responses and sources that send a byte every cycle."""
    env = Env(dut, seed=random.getrandbits(32), ring_log2=ring_log2)
    env.aw_ready_rate = env.w_ready_rate = env.b_valid_rate = 1.0
    env.alloc_rate = 1.0
    env.src_rate = [1.0] * NUM_SRC
    env.hard_delay = (0, 0)
    env.result_delay = (1, 1)
    env.b_delay = (0, 0)
    env.ext_rate = 0.0
    env.consumer_rate = 1.0
    return env


def hard_word(env, k):
    word = make_word(env.rng, 0, soft_rate=0.0, aborted_rate=0.0, k=k)
    word.result = Result(OK, PATH_HARD, corrected=2)
    return word


def short_word(env):
    return hard_word(env, env.rng.randint(1, 16))


def record_only_word(env):
    """A word ended before it sent data, so it brings its record alone."""
    word = make_word(env.rng, 0, soft_rate=0.0, aborted_rate=0.0, k=env.rng.randint(1, 64))
    word.hard_data = None
    word.result = Result(ABORTED, PATH_NONE)
    return word


async def fill_to(env, seq):
    """Short words until the next word entered gets seq, all consumed."""
    for _ in range(seq - len(env.words)):
        env.add_word(short_word(env))
    await env.run_to_end(limit=50000)


def watch_offers(env):
    """Stamp every AW burst with the cycle its awvalid first showed it."""
    env.aw_offered = None
    sample_axi = env.sample_axi
    accept_aw = env.accept_aw

    def sample(status):
        if status["m_axi_awvalid"] and env.aw_offered is None:
            env.aw_offered = env.cycle
        sample_axi(status)

    def accept():
        offered = env.aw_offered
        env.aw_offered = None
        accept_aw()
        env.aw_log[-1]["offered"] = offered

    env.sample_axi = sample
    env.accept_aw = accept


def records_of(bursts, seqs):
    return [b for b in bursts if b["kind"] == "record" and b["seq"] in seqs]


def back_to_back(records):
    return [(a, b) for a, b in zip(records, records[1:]) if b["cycle"] == a["cycle"] + 1]


def pair_name(pair):
    return f"{pair[0]['seq']}->{pair[1]['seq']}"


class MovingBases:
    """Slot and ring bases that the test moves with bursts in flight.

    Each burst is judged against the bases it may use when its awvalid rose,
    and the consumer reads every slot and record where it was written.
    """

    def __init__(self, env):
        self.env = env
        self.changes = {"slot": [(None, rob_env.SLOT_BASE)], "ring": [(None, rob_env.RING_BASE)]}
        self.record_base = {}
        self.slot_base = {}
        self.accept_aw = env.accept_aw
        self.consume_seq = env.consume
        env.accept_aw = self.accept
        env.consume = self.consume

    def move(self, kind, value):
        port = self.env.slot_base if kind == "slot" else self.env.ring_base
        port.set(value)
        self.changes[kind].append((self.env.cycle, value))

    def allowed(self, kind, offered):
        """The base in force APPLY_DELAY cycles before the offer, then any written since."""
        values = []
        for cycle, value in self.changes[kind]:
            if cycle is None or cycle + APPLY_DELAY <= offered:
                values = [value]
            elif cycle <= offered:
                values.append(value)
        return values

    def accept(self):
        env = self.env
        offered = env.aw_offered
        addr = int(env.dut.m_axi_awaddr.value)
        n = env.ring_size
        slot = [b for b in self.allowed("slot", offered) if b <= addr < b + n * SLOT_BYTES]
        ring = [b for b in self.allowed("ring", offered) if b <= addr < b + n * RECORD_BYTES]
        if not slot and not ring:
            latest = {kind: changes[-1] for kind, changes in self.changes.items()}
            raise CheckError(f"burst at {addr:#x} offered in cycle {offered} matches none of the bases it "
                             f"may use (slot {[hex(b) for b in self.allowed('slot', offered)]}, ring "
                             f"{[hex(b) for b in self.allowed('ring', offered)]}); last changes "
                             f"{ {k: (c, hex(v)) for k, (c, v) in latest.items()} }")
        saved = rob_env.SLOT_BASE, rob_env.RING_BASE
        if slot:
            rob_env.SLOT_BASE = slot[0]
        if ring:
            rob_env.RING_BASE = ring[0]
        try:
            self.accept_aw()
        finally:
            rob_env.SLOT_BASE, rob_env.RING_BASE = saved
        burst = env.aw_log[-1]
        burst["base"] = slot[0] if slot else ring[0]
        if burst["kind"] == "record":
            self.record_base[burst["seq"]] = ring[0]
        else:
            self.slot_base[burst["seq"]] = slot[0]

    def consume(self, seq):
        saved = rob_env.SLOT_BASE, rob_env.RING_BASE
        rob_env.SLOT_BASE = self.slot_base.get(seq, saved[0])
        rob_env.RING_BASE = self.record_base.get(seq, saved[1])
        try:
            self.consume_seq(seq)
        finally:
            rob_env.SLOT_BASE, rob_env.RING_BASE = saved


@cocotb.test()
async def test_data_behind_record_run(dut):
    """A data burst that becomes ready while a run of held records leaves goes out behind at most
    one of them, and the run keeps sequence order."""
    env = quick_env(dut)
    await env.reset()
    watch_offers(env)

    # Last byte to AW handshake of a lone one-byte word, the earliest its burst can go
    env.add_word(hard_word(env, 1))
    await env.run_to_end(limit=5000)
    earliest = env.latencies[-1]

    # The late word's data starts only when the test says so
    deferred = []
    start_word = env.start_word

    def start(word):
        if not any(word is late for late in deferred):
            start_word(word)

    env.start_word = start

    figures = []
    # Records of the run on AW before the late word's byte is sent
    for lead in scaled((1, 3, 6, 10, 15), (1, 4, 9)):
        held = env.add_word(hard_word(env, 16))
        held.hold_result = True
        followers = [env.add_word(short_word(env)) for _ in range(RUN_LENGTH)]
        late = env.add_word(hard_word(env, 1))
        deferred.append(late)
        await env.run(until=lambda: late.seq is not None and held.bursts_answered == 1
                      and all(w.bursts_answered == 1 and w.result_sent for w in followers), limit=20000)
        await env.run(cycles=20)
        check(not held.record_issued and not any(w.record_issued for w in followers),
              f"a record of seq {held.seq} on was issued before seq {held.seq} was final")

        start_log = len(env.aw_log)
        seqs = {held.seq} | {w.seq for w in followers}
        env.send_result(held)
        await env.run(until=lambda: len(records_of(env.aw_log[start_log:], seqs)) >= lead, limit=2000)
        env.start_stage(late, "hard")
        await env.run(until=lambda: late.bursts_issued == 1, limit=2000)
        await env.run_to_end(limit=20000)

        run = records_of(env.aw_log[start_log:], seqs)
        check([b["seq"] for b in run] == [(held.seq + i) & SEQ_MASK for i in range(RUN_LENGTH + 1)],
              f"records of the run left as {[b['seq'] for b in run]}")
        data_aw = next(b["cycle"] for b in env.aw_log[start_log:] if b["kind"] == "data" and b["word"] is late)
        ready = late.write_cycles[0] + earliest
        ahead = [b["seq"] for b in run if ready <= b["cycle"] < data_aw]
        behind = [b["seq"] for b in run if b["cycle"] > data_aw]
        waiting = [b for b in run if b["cycle"] >= ready]
        span = run[-1]["cycle"] - run[0]["cycle"] + 1
        figures.append(f"lead {lead}: run of {len(run)} records in {span} cycles, data ready at AW cycle "
                       f"{ready - run[0]['cycle']} of the run, out {data_aw - ready} cycles later behind "
                       f"{len(ahead)} records, {len(behind)} records after it")
        check(len(waiting) >= 2, f"lead {lead}: only {len(waiting)} records of the run were left when seq "
              f"{late.seq}'s data was ready, so it met no run")
        check(len(ahead) <= 1, f"lead {lead}: data of seq {late.seq} ready at cycle {ready} went out at "
              f"{data_aw} behind records {ahead}, more than one")
    dut._log.info(f"last byte to AW on an idle bus: {earliest} cycles; " + "; ".join(figures))


@cocotb.test()
async def test_back_to_back_record_addresses(dut):
    """Records in consecutive cycles after a held word, after the restart of a halted output and
    after a response stall each land at RING_BASE + 16 (s mod 64) with their own SEQ, once, on a
    ring base whose entry 8 carries into bit 32."""
    saved = rob_env.SLOT_BASE, rob_env.RING_BASE
    rob_env.SLOT_BASE, rob_env.RING_BASE = CARRY_SLOT_BASE, CARRY_RING_BASE
    try:
        env = quick_env(dut)
        await env.reset()
        watch_offers(env)
        n = env.ring_size
        phases = {}

        # A held word at seq 59, so its run crosses entries 63 to 0 and 7 to 8
        await fill_to(env, 59)
        held = env.add_word(hard_word(env, 16))
        held.hold_result = True
        followers = [env.add_word(short_word(env)) for _ in range(20)]
        await env.run(until=lambda: held.bursts_answered == 1
                      and all(w.bursts_answered == 1 and w.result_sent for w in followers), limit=20000)
        await env.run(cycles=20)
        start_log = len(env.aw_log)
        env.send_result(held)
        await env.run_to_end()
        seqs = {held.seq} | {w.seq for w in followers}
        phases["held word"] = (records_of(env.aw_log[start_log:], seqs), seqs, [])

        # A record error at an entry-62 seq halts the output with its successors ready
        bad = len(env.words) + (62 - len(env.words)) % n
        await fill_to(env, bad)
        env.b_delay = (8, 8)
        failures = []

        def rule(burst):
            if burst["kind"] == "record" and burst["seq"] == bad and not failures:
                failures.append(env.cycle)
                return RESP_SLVERR
            return RESP_OKAY

        env.error_rule = rule
        before_log = len(env.aw_log)
        words = [env.add_word(short_word(env)) for _ in range(16)]
        await env.run(until=lambda: int(dut.dma_halted.value) == 1, limit=20000)
        await env.run(cycles=200)
        check(int(dut.prod_idx.value) == bad, f"PROD_IDX {int(dut.prod_idx.value)} after the record error "
              f"on seq {bad}")
        env.b_delay = (0, 0)
        start_log = len(env.aw_log)
        env.restart_records(bad)
        env.schedule(1, lambda: env.flush_restart.set(1))
        env.schedule(2, lambda: env.flush_restart.set(0))
        await env.run_to_end()
        env.error_rule = None
        seqs = {w.seq for w in words}
        phases["restart"] = (records_of(env.aw_log[start_log:], seqs), seqs,
                             records_of(env.aw_log[before_log:start_log], seqs))

        # Responses held back while the data of an entry-62 run is written
        first = len(env.words) + (62 - len(env.words)) % n
        await fill_to(env, first)
        env.b_stall_until = env.cycle + 150
        start_log = len(env.aw_log)
        words = [env.add_word(short_word(env)) for _ in range(16)]
        await env.run_to_end()
        seqs = {w.seq for w in words}
        phases["response stall"] = (records_of(env.aw_log[start_log:], seqs), seqs, [])

        figures = []
        crossings = set()
        for name, (run, seqs, earlier) in phases.items():
            order = [b["seq"] for b in run]
            check(order == sorted(seqs), f"{name}: records left as {order}")
            for burst in run:
                want = CARRY_RING_BASE + RECORD_BYTES * (burst["seq"] % n)
                check(burst["addr"] == want, f"{name}: record of seq {burst['seq']} at {burst['addr']:#x}, "
                      f"expected {want:#x}")
                check(burst["beats"][0][0] & SEQ_MASK == burst["seq"],
                      f"{name}: record at entry {burst['seq'] % n} carries SEQ {burst['beats'][0][0] & SEQ_MASK}")
            # Before the restart a record may have gone out once; from the restart on, once each
            repeats = [b["seq"] for b in earlier]
            check(len(repeats) == len(set(repeats)), f"{name}: records written twice before the restart: "
                  f"{repeats}")
            pairs = back_to_back(run)
            for pair in pairs:
                entry = pair[1]["seq"] % n
                if entry in (0, 8):
                    crossings.add(entry)
            figures.append(f"{name}: {len(run)} records in {run[-1]['cycle'] - run[0]['cycle'] + 1} cycles, "
                           f"{len(pairs)} back-to-back pairs, at entries 63->0 and 7->8: "
                           f"{[pair_name(p) for p in pairs if p[1]['seq'] % n in (0, 8)]}")
        dut._log.info("; ".join(figures))
        for name, (run, _, _) in phases.items():
            check(back_to_back(run), f"{name}: no two records left in consecutive cycles, so the address "
                  f"of a back-to-back record was never formed")
        check(crossings == {0, 8}, f"back-to-back records crossed only entries {sorted(crossings)} of the "
              f"wrap to 0 and the carry at 8")
    finally:
        rob_env.SLOT_BASE, rob_env.RING_BASE = saved


@cocotb.test()
async def test_base_change_timing(dut):
    """SLOT_BASE and RING_BASE moved while a data word and a record wait for the window: every burst
    offered from the third cycle after the DMA's input changed uses the new base."""
    saved = rob_env.SLOT_BASE, rob_env.RING_BASE
    try:
        env = quick_env(dut)
        env.consumer_enabled = False
        await env.reset()
        watch_offers(env)
        bases = MovingBases(env)
        n = env.ring_size

        # A full window of unread records
        for _ in range(n):
            env.add_word(short_word(env))
        await env.run(until=lambda: int(dut.prod_idx.value) == n, limit=20000)

        # Each base pair sits in its own region, so an address tells which one a burst used
        moves = [(0x0000_0022_FFFF_F000, 0x0000_0044_FFFF_FFC0), (0x0000_0023_4560_0000, 0x0000_0045_6780_0000),
                 (saved[0], saved[1])]
        offsets = None
        figures = []
        for step, (slot, ring) in enumerate(moves):
            record = env.add_word(record_only_word(env))
            data = env.add_word(hard_word(env, 32))
            await env.run(until=lambda: record.result_sent and data.parts_left == 0 and len(data.writes) == 1,
                          limit=5000)
            await env.run(cycles=30)
            check(not record.record_issued and data.bursts_issued == 0,
                  f"seq {record.seq} or {data.seq} written outside the window")

            # Software reads two records and then moves CONS_IDX past them
            for seq in (env.cons, (env.cons + 1) & SEQ_MASK):
                env.consume(seq)
            opened = env.cycle + 10
            if offsets is None:
                # The first move comes with CONS_IDX and measures when the bursts go out
                slot_at = ring_at = opened
            else:
                slot_at = opened + offsets["data"] - APPLY_DELAY
                ring_at = opened + offsets["record"] - APPLY_DELAY
            due = min(slot_at, ring_at)
            check(due > env.cycle, f"move {step}: base move due in cycle {due}, before cycle {env.cycle}")
            env.schedule(opened - env.cycle, lambda: setattr(env, "cons", (env.cons + 2) & SEQ_MASK))
            env.schedule(slot_at - env.cycle, lambda slot=slot: bases.move("slot", slot))
            env.schedule(ring_at - env.cycle, lambda ring=ring: bases.move("ring", ring))
            await env.run(until=lambda: record.record_issued and data.bursts_issued == 1, limit=1000)

            record_burst = next(b for b in env.aw_log if b["kind"] == "record" and b["seq"] == record.seq)
            data_burst = next(b for b in env.aw_log if b["kind"] == "data" and b["seq"] == data.seq)
            record_after = record_burst["offered"] - ring_at
            data_after = data_burst["offered"] - slot_at
            figures.append(f"move {step}: record offered {record_after} and data {data_after} cycles after "
                           f"their base moved, CONS_IDX moved {opened - ring_at} and {opened - slot_at} "
                           f"cycles after it")
            if offsets is None:
                offsets = {"record": record_burst["offered"] - opened, "data": data_burst["offered"] - opened}
            else:
                check(record_after == APPLY_DELAY and data_after == APPLY_DELAY,
                      f"move {step}: bursts offered {record_after} and {data_after} cycles after the move, "
                      f"not at the bound of {APPLY_DELAY}, so the bound was not tested")
            if record_after >= APPLY_DELAY:
                check(record_burst["base"] == ring, f"move {step}: record of seq {record.seq} at "
                      f"{record_burst['addr']:#x}, {record_after} cycles after RING_BASE moved to {ring:#x}")
            if data_after >= APPLY_DELAY:
                check(data_burst["base"] == slot, f"move {step}: data of seq {data.seq} at "
                      f"{data_burst['addr']:#x}, {data_after} cycles after SLOT_BASE moved to {slot:#x}")
            await env.run(until=lambda: int(dut.prod_idx.value) == (data.seq + 1) & SEQ_MASK, limit=2000)

        dut._log.info("; ".join(figures))
        env.consumer_enabled = True
        await env.run_to_end()
    finally:
        rob_env.SLOT_BASE, rob_env.RING_BASE = saved


@cocotb.test()
async def test_record_first_after_rewind(dut):
    """After a record error halts the output and a restart rewinds it, no record is offered before the
    second cycle after the rewind, and the first one offered is the failed record."""
    env = quick_env(dut)
    await env.reset()
    watch_offers(env)
    figures = []
    # Responses late enough that records behind the failed one are issued before the halt, or not
    for delay in scaled((0, 4, 8, 16), (0, 8)):
        env.b_delay = (delay, delay)
        bad = len(env.words) + 10
        words = [env.add_word(short_word(env)) for _ in range(24)]
        failures = []

        def rule(burst, bad=bad, failures=failures):
            if burst["kind"] == "record" and burst["seq"] == bad and not failures:
                failures.append(env.cycle)
                return RESP_SLVERR
            return RESP_OKAY

        env.error_rule = rule
        await env.run(until=lambda: int(dut.dma_halted.value) == 1, limit=20000)
        await env.run(cycles=100)
        check(int(dut.prod_idx.value) == bad, f"PROD_IDX {int(dut.prod_idx.value)}, expected {bad}")
        issued_past = len(records_of(env.aw_log, {w.seq for w in words if w.seq > bad}))

        env.restart_records(bad)
        restart = env.cycle + 1
        env.schedule(1, lambda: env.flush_restart.set(1))
        env.schedule(2, lambda: env.flush_restart.set(0))
        start_log = len(env.aw_log)
        # The rewind cycle is the one in which the DMA tells the reorder buffer to rewind
        rewinds = []
        for _ in range(30):
            await env.step()
            if int(dut.dma_rob_rewind.value):
                rewinds.append(env.cycle)
        check(rewinds, f"no rewind within 30 cycles of the restart in cycle {restart}")
        rewind = rewinds[0]
        await env.run_to_end()
        env.error_rule = None

        records = [b for b in env.aw_log[start_log:] if b["kind"] == "record"]
        first = records[0]
        figures.append(f"responses {delay} cycles late: {issued_past} later records issued before the halt, "
                       f"rewind high for {len(rewinds)} cycles from {rewind - restart} cycles after the "
                       f"restart, first record offered "
                       f"{first['offered'] - rewind} cycles after the rewind")
        check(first["seq"] == bad and first["beats"][0][0] & SEQ_MASK == bad,
              f"first record after the rewind carries SEQ {first['beats'][0][0] & SEQ_MASK}, expected {bad}")
        check(first["addr"] == rob_env.RING_BASE + RECORD_BYTES * (bad % env.ring_size),
              f"first record after the rewind at {first['addr']:#x}")
        check(first["offered"] >= rewind + 2, f"record of seq {bad} offered in cycle {first['offered']}, "
              f"{first['offered'] - rewind} cycles after the rewind in cycle {rewind}")
    dut._log.info("; ".join(figures))
