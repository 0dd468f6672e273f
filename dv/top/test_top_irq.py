"""RECORD interrupt coalescing on the irq pin, cycle by cycle against the coalescing model."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import channel
from model.coalesce import COUNT_MASK, IRQ_COAL_COUNT, IRQ_COAL_TIME, TIME_MASK, RecordCoalescing
from model.hard import STATUS_FAILED
from model.profiles import ProfileFields
from model.top_model import IRQ_DMA_ERROR, IRQ_FAILED, IRQ_RECORD, frame_beats

from codes import encode
from tb import AXI_OKAY, IRQ_ENABLE, IRQ_STATUS, random_message, start_bench

SHORT = ProfileFields(poly=0x1D, fcr=0, n=24, k=16, depth=1)
INDEX = 2
# edges between one record's response and the next, enough for the next record to be written
SPACING = 60


class IrqWatch:
    """Steps the coalescing model on the edges seen at the ports and compares irq after every edge.

    Sampling is at the falling edge, where the handshakes that the next rising
    edge takes are already stable, so no read depends on the order in which
    coroutines wake at the rising edge.
    """

    def __init__(self, bench):
        self.bench = bench
        self.model = RecordCoalescing()
        self.active = False
        self.enable = 0
        self.responses = []
        self.accesses = []
        self.mismatches = []
        self.cycles = 0
        self._next_responses = 0
        self._next_writes = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        bench = self.bench
        dut = bench.dut
        while True:
            await FallingEdge(dut.clk)
            edge = bench.cycle
            if bench.in_reset or not int(dut.rst_n.value):
                self.active = False
                self._compare(edge, 0)
                continue

            if not self.active:
                # first edge out of reset: the block was still in reset on it
                self.active = True
                self.model.reset()
                self.model.edge = edge
                self.enable = 0
                self.responses = []
                self.accesses = []
            else:
                clear = False
                enable = self.enable
                for address, value in self._next_writes:
                    self.accesses.append((edge, address, value))
                    if address == IRQ_STATUS:
                        clear = clear or bool(value & IRQ_RECORD)
                    elif address == IRQ_ENABLE:
                        enable = value
                    else:
                        self.model.write(address, value)
                self.model.step(edge, self._next_responses, clear)
                self.enable = enable
            self._compare(edge, self.model.status & self.enable & IRQ_RECORD)

            # handshakes taken at the next rising edge
            self._next_responses = 0
            self._next_writes = []
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                burst = bench.monitor.b_busy
                if burst is not None and hasattr(burst, "record"):
                    self.responses.append((edge + 1, burst))
                    self._next_responses = int(burst.response == AXI_OKAY)
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value) and int(dut.pwrite.value):
                self._next_writes.append((int(dut.paddr.value), int(dut.pwdata.value)))

    def _compare(self, edge, expected):
        self.cycles += 1
        seen = int(self.bench.dut.irq.value)
        if seen != expected:
            self.mismatches.append((edge, seen, expected))

    def response_edges(self):
        return [edge for edge, _ in self.responses]

    def verify(self, what):
        bench = self.bench
        detail = ", ".join(f"edge {edge}: irq {seen}, model {want}" for edge, seen, want in self.mismatches[:8])
        bench.check(not self.mismatches, f"{what}: irq differs from the model on {len(self.mismatches)} of "
                    f"{self.cycles} cycles ({detail}); model events "
                    f"{[(e.set_edge, e.records, e.by_count, e.by_time) for e in self.model.events[:8]]}")
        self.mismatches = []


class Placement:
    """Holds record B responses so that each handshake lands on a chosen edge.

    Records without a planned edge are held while ``holding`` is set. A
    released response shows bvalid after edge e - 1, so with bready high the
    handshake is at edge e.
    """

    def __init__(self, bench):
        self.bench = bench
        self.plan = {}
        self.holding = True
        bench.monitor.b_hold = self.hold

    def hold(self, burst, cycle):
        if not hasattr(burst, "record"):
            return False
        seq = next(i for i, other in enumerate(self.bench.record_bursts) if other is burst)
        if seq in self.plan:
            return cycle < self.plan[seq] - 1
        return self.holding

    def check(self, watch, what):
        edges = dict(enumerate(watch.response_edges()))
        missed = {seq: (edge, edges.get(seq)) for seq, edge in self.plan.items() if edges.get(seq) != edge}
        self.bench.check(not missed, f"{what}: record responses off their planned edges (seq: planned, seen) {missed}")


async def at_edge(bench, edge):
    """Return at the falling edge after rising edge ``edge``."""
    await FallingEdge(bench.dut.clk)
    bench.check(bench.cycle <= edge, f"edge {edge} already passed at {bench.cycle}")
    while bench.cycle < edge:
        await FallingEdge(bench.dut.clk)


async def write_at(bench, edge, address, value):
    """APB write whose access phase is taken at rising edge ``edge`` (no wait states)."""
    await at_edge(bench, edge - 3)
    await bench.write(address, value)


async def setup(bench, enable=IRQ_RECORD):
    await bench.setup_output()
    await bench.program_profile(INDEX, SHORT)
    await bench.write(IRQ_ENABLE, enable)
    await bench.enable(soft=True)


def send_words(bench, count, tag=0, broken=()):
    """Clean words, except that the ones listed in ``broken`` have every symbol wrong."""
    generator = np.random.default_rng(bench.rng.randrange(1 << 30))
    for i in range(count):
        codeword = encode(SHORT, random_message(bench.rng, SHORT.k))
        llrs = channel.clean_llrs(codeword)
        if i in broken:
            llrs = channel.plant_errors(llrs, codeword, list(range(SHORT.n)), generator)
        bench.send_beats(frame_beats([llrs], tag=(tag + i) & 0xFFFF, profile=INDEX))


async def scenario(bench, watch, place, responses, actions=(), tail=40, tag=0, broken=()):
    """Send one word per entry of ``responses`` and place the record responses at the anchor plus those
    offsets, with the APB writes ``actions`` [(offset, address, value)] taken at their offsets too.
    Returns the anchor edge."""
    first = len(bench.record_bursts)
    send_words(bench, len(responses), tag, broken)
    await bench.wait_for(lambda: len(bench.record_bursts) > first, "the first record of the scenario")
    anchor = bench.cycle + 10
    for i, offset in enumerate(responses):
        place.plan[first + i] = anchor + offset
    for offset, address, value in sorted(actions):
        await write_at(bench, anchor + offset, address, value)
    await at_edge(bench, anchor + max(list(responses) + [offset for offset, _, _ in actions]) + tail)
    return anchor


async def finish(bench, watch, what):
    watch.verify(what)
    await bench.finish(irq=False)
    status = await bench.read(IRQ_STATUS)
    expected = (bench.model.irq_status & ~IRQ_RECORD) | watch.model.status
    bench.check(status == expected, f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    watch.verify(f"{what}, final reads")
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} checks failed, first: {bench.errors[0]}")


def events(watch):
    """(edge RECORD is set, records, by count, by time) of every model event."""
    return [(e.set_edge, e.records, e.by_count, e.by_time) for e in watch.model.events]


async def start(dut):
    bench = await start_bench(dut, b_latency=1)
    watch = IrqWatch(bench)
    place = Placement(bench)
    await setup(bench)
    return bench, watch, place


@cocotb.test()
async def test_irq_reset_values(dut):
    """Count 1 and time 0 after reset: every record raises RECORD 4 cycles after its response."""
    bench, watch, place = await start(dut)
    count = await bench.read(IRQ_COAL_COUNT)
    time = await bench.read(IRQ_COAL_TIME)
    bench.check((count, time) == (1, 0), f"IRQ_COAL_COUNT {count}, IRQ_COAL_TIME {time} after reset")

    offsets = [i * SPACING for i in range(6)]
    clears = [(offset + 20, IRQ_STATUS, IRQ_RECORD) for offset in offsets[:4]]
    anchor = await scenario(bench, watch, place, offsets, clears)
    place.check(watch, "reset values")
    bench.check([e[0] for e in events(watch)] == [anchor + offset + 4 for offset in offsets],
                f"model: one event per record expected, got {events(watch)}")

    # field widths
    await bench.write(IRQ_COAL_COUNT, 0xFFFFFFFF)
    await bench.write(IRQ_COAL_TIME, 0xFFFFFFFF)
    count = await bench.read(IRQ_COAL_COUNT)
    time = await bench.read(IRQ_COAL_TIME)
    bench.check((count, time) == (COUNT_MASK, TIME_MASK), f"IRQ_COAL_COUNT {count:#x}, IRQ_COAL_TIME {time:#x} "
                f"after writing all ones")
    await finish(bench, watch, "reset values")


@cocotb.test()
async def test_irq_count_reached(dut):
    bench, watch, place = await start(dut)
    await bench.write(IRQ_COAL_COUNT, 3)
    offsets = [i * SPACING for i in range(8)]
    # clear after the first event, and once while records are pending
    clears = [(offsets[2] + 30, IRQ_STATUS, IRQ_RECORD), (offsets[4] + 30, IRQ_STATUS, IRQ_RECORD)]
    anchor = await scenario(bench, watch, place, offsets, clears)
    place.check(watch, "count")
    bench.check([e[:2] for e in events(watch)] == [(anchor + offsets[2] + 4, 3), (anchor + offsets[5] + 4, 3)],
                f"model: events {events(watch)}")
    bench.check(len(watch.model.pending) == 2, "model: two records left pending")
    await finish(bench, watch, "count reached")


@cocotb.test()
async def test_irq_time_reached(dut):
    """IRQ_COAL_TIME from the oldest record counted, with a record answered on the edge where the time
    runs out (counted) and one on the edge after it (opens the next count)."""
    bench, watch, place = await start(dut)
    await bench.write(IRQ_COAL_COUNT, COUNT_MASK)
    await bench.write(IRQ_COAL_TIME, 150)
    offsets = [0, 50, 100, 150, 300, 451, 520]
    clears = [(170, IRQ_STATUS, IRQ_RECORD), (470, IRQ_STATUS, IRQ_RECORD)]
    anchor = await scenario(bench, watch, place, offsets, clears, tail=200)
    place.check(watch, "time")
    bench.check(events(watch) == [(anchor + 154, 4, False, True), (anchor + 454, 1, False, True),
                                  (anchor + 605, 2, False, True)], f"model: events {events(watch)}")
    await finish(bench, watch, "time reached")


@cocotb.test()
async def test_irq_count_and_time_same_cycle(dut):
    bench, watch, place = await start(dut)
    await bench.write(IRQ_COAL_COUNT, 3)
    await bench.write(IRQ_COAL_TIME, 200)
    # the third record completes the count on the edge where the oldest reaches 200
    offsets = [0, 90, 200, 260]
    clears = [(230, IRQ_STATUS, IRQ_RECORD)]
    anchor = await scenario(bench, watch, place, offsets, clears, tail=240)
    place.check(watch, "count and time")
    bench.check(events(watch) == [(anchor + 204, 3, True, True), (anchor + 464, 1, False, True)],
                f"model: events {events(watch)}")
    await finish(bench, watch, "count and time in one cycle")


@cocotb.test()
async def test_irq_clear_meets_event(dut):
    """W1C of RECORD one cycle before, on and one cycle after the edge where an event sets it."""
    bench, watch, place = await start(dut)
    offsets = [0, 100, 200, 300]
    set_edges = [offset + 4 for offset in offsets]
    clears = [(set_edges[0] - 1, IRQ_STATUS, IRQ_RECORD), (set_edges[0] + 40, IRQ_STATUS, IRQ_RECORD),
              (set_edges[1], IRQ_STATUS, IRQ_RECORD), (set_edges[1] + 40, IRQ_STATUS, IRQ_RECORD),
              (set_edges[2] + 1, IRQ_STATUS, IRQ_RECORD),
              (set_edges[3], IRQ_STATUS, IRQ_RECORD)]
    anchor = await scenario(bench, watch, place, offsets, clears)
    place.check(watch, "clear")
    clear_edges = [edge - anchor for edge, address, _ in watch.accesses if address == IRQ_STATUS]
    bench.check(clear_edges[-len(clears):] == [offset for offset, _, _ in sorted(clears)],
                f"clears taken at {clear_edges}, planned {sorted(clears)}")
    await finish(bench, watch, "clear against event")


@cocotb.test()
async def test_irq_lower_below_pending(dut):
    bench, watch, place = await start(dut)
    await bench.write(IRQ_COAL_COUNT, 8)
    actions = [
        # three pending, count lowered to 2, then 0 with one pending
        (150, IRQ_COAL_COUNT, 2), (180, IRQ_STATUS, IRQ_RECORD), (300, IRQ_COAL_COUNT, 0),
        (340, IRQ_STATUS, IRQ_RECORD),
        # time 1000 with one pending, lowered to 100 after 200 cycles
        (360, IRQ_COAL_COUNT, COUNT_MASK), (370, IRQ_COAL_TIME, 1000), (600, IRQ_COAL_TIME, 100),
        (640, IRQ_STATUS, IRQ_RECORD),
        # time 0 turns the rule off, count 1 then releases the record at once
        (750, IRQ_COAL_TIME, 0), (900, IRQ_COAL_COUNT, 1),
    ]
    offsets = [0, 50, 100, 250, 400, 700]
    anchor = await scenario(bench, watch, place, offsets, actions)
    place.check(watch, "lowering")
    # RECORD two edges after the write that lowers a register
    bench.check(events(watch) == [(anchor + 152, 3, True, False), (anchor + 302, 1, True, False),
                                  (anchor + 602, 1, False, True), (anchor + 902, 1, True, False)],
                f"model: events {events(watch)}")
    await finish(bench, watch, "registers lowered below what is pending")


@cocotb.test()
async def test_irq_reset_with_records_pending(dut):
    bench, watch, place = await start(dut)
    await bench.write(IRQ_COAL_COUNT, 4)
    await bench.write(IRQ_COAL_TIME, 300)
    anchor = await scenario(bench, watch, place, [0, 60], tail=100)
    bench.check(len(watch.model.pending) == 2 and not watch.model.events, "model: two records pending")
    watch.verify("before the reset")
    bench.check(bench.cycle < anchor + 300, "the time rule would fire before the reset")

    # after the reset the old records must not count towards either rule
    await bench.reset()
    place.plan = {}
    await setup(bench)
    await bench.write(IRQ_COAL_COUNT, 3)
    await bench.write(IRQ_COAL_TIME, 300)
    quiet = bench.cycle
    await at_edge(bench, quiet + 400)
    bench.check(not watch.model.events, "model: an event without records")
    anchor = await scenario(bench, watch, place, [0, 60, 120, 180], tail=400, tag=0x100)
    place.check(watch, "after the reset")
    bench.check(events(watch) == [(anchor + 124, 3, True, False), (anchor + 484, 1, False, True)],
                f"model: events {events(watch)}")
    await finish(bench, watch, "reset with records pending")


@cocotb.test()
async def test_irq_failed_and_error_responses(dut):
    """FAILED is set by its own record without coalescing, and a record answered SLVERR is not counted."""
    bench, watch, place = await start(dut)
    await bench.write(IRQ_COAL_COUNT, 3)
    await scenario(bench, watch, place, [0, 60], broken=(1,), tail=60)
    bench.check(bench.model.words[1].record.status == STATUS_FAILED, "model: the broken word is not FAILED")
    status = await bench.read(IRQ_STATUS)
    bench.check(status & (IRQ_FAILED | IRQ_RECORD) == IRQ_FAILED,
                f"IRQ_STATUS {status:#x} with two records of three, one FAILED: FAILED alone expected")

    bench.inject_slverr("record", 4)
    anchor = await scenario(bench, watch, place, [0, 60, 120], tag=2, tail=300)
    place.check(watch, "error responses")
    bench.check(events(watch) == [(anchor + 4, 3, True, False)], f"model: events {events(watch)}")
    bench.check(len(watch.model.pending) == 1, "model: the OKAY record after the event pending alone")
    bench.check(bench.model.irq_status & IRQ_DMA_ERROR, "model: DMA_ERROR not set")
    await finish(bench, watch, "FAILED and error responses")
