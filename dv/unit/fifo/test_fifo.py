"""FIFO, register slice and reset synchronizer with random valid/ready and a scoreboard."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

WIDTH = 16
DEPTH = 5
SMALL_DEPTH = 2
SLICE_ENTRIES = 2


class Stream:
    """One valid/ready unit under test, driven at the falling edge and sampled
    just after it, so every value read is the one the next rising edge sees."""

    def __init__(self, dut, prefix, capacity, has_count):
        self.dut = dut
        self.capacity = capacity
        self.has_count = has_count
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in
                    ("in_valid", "in_ready", "in_data", "out_valid", "out_ready", "out_data")}
        if has_count:
            self.sig["count"] = getattr(dut, f"{prefix}_count")
        self.model = deque()
        self.valid = 0
        self.data = 0
        self.sent = 0
        self.received = 0

    def idle(self):
        self.sig["in_valid"].value = 0
        self.sig["in_data"].value = 0
        self.sig["out_ready"].value = 0
        self.valid = 0

    def reset(self):
        self.model.clear()
        self.idle()

    async def cycle(self, push_rate, pop_rate):
        """One clock: offer and accept at the given rates, check, and return (pushed, popped)."""
        result = await self.offer(push_rate, pop_rate)
        await FallingEdge(self.dut.clk)
        return result

    async def offer(self, push_rate, pop_rate):
        """Drive and check one cycle without waiting for the clock."""
        # Valid is held with the same data until it is taken
        if not self.valid and random.random() < push_rate:
            self.valid = 1
            self.data = random.getrandbits(WIDTH)
        ready = int(random.random() < pop_rate)
        self.sig["in_valid"].value = self.valid
        self.sig["in_data"].value = self.data if self.valid else random.getrandbits(WIDTH)
        self.sig["out_ready"].value = ready
        await Timer(1, unit="ns")

        held = len(self.model)
        in_ready = int(self.sig["in_ready"].value)
        out_valid = int(self.sig["out_valid"].value)
        assert out_valid == int(held > 0), f"out_valid {out_valid} with {held} held"
        if self.has_count:
            assert int(self.sig["count"].value) == held, f"count {int(self.sig['count'].value)}, model {held}"
            # A full FIFO still takes a word in a cycle that pops one
            assert in_ready == int(held < self.capacity or ready), f"in_ready {in_ready} with {held} held"
        else:
            # The slice's ready comes from its skid entry only
            assert in_ready == int(held < self.capacity), f"in_ready {in_ready} with {held} held"

        popped = pushed = False
        if out_valid and ready:
            got = int(self.sig["out_data"].value)
            want = self.model.popleft()
            assert got == want, f"out_data {got:#06x}, want {want:#06x}"
            self.received += 1
            popped = True
        if self.valid and in_ready:
            self.model.append(self.data)
            self.valid = 0
            self.sent += 1
            pushed = True
        return pushed, popped


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    streams = {
        "fifo": Stream(dut, "fifo", DEPTH, True),
        "small": Stream(dut, "small", SMALL_DEPTH, True),
        "slice": Stream(dut, "slice", SLICE_ENTRIES, False),
    }
    for stream in streams.values():
        stream.idle()
    await Timer(25, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    return streams


async def edges(stream):
    """Fill to full, push and pop at full, drain to empty, push and pop at empty."""
    while len(stream.model) < stream.capacity:
        await stream.cycle(1.0, 0.0)
    for _ in range(3):
        pushed, popped = await stream.cycle(0.0, 0.0)
        assert not pushed and not popped and int(stream.sig["in_ready"].value) == 0
    # Full with a waiting word: the FIFO takes it while popping, the slice waits
    for _ in range(2 * stream.capacity):
        pushed, popped = await stream.cycle(1.0, 1.0)
        assert popped
        if stream.has_count:
            assert pushed and len(stream.model) == stream.capacity
    while stream.model or stream.valid:
        await stream.cycle(0.0, 1.0)
    for _ in range(3):
        pushed, popped = await stream.cycle(0.0, 1.0)
        assert not popped and not pushed
    # First word falls through: visible the cycle after it is pushed
    await stream.cycle(1.0, 0.0)
    await stream.cycle(0.0, 1.0)
    assert not stream.model


async def random_traffic(stream, cycles):
    for rates in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.7), (0.7, 1.0)):
        for _ in range(cycles):
            await stream.cycle(*rates)


async def throughput(stream, cycles):
    """Always valid and always ready: one word per cycle once it runs."""
    await stream.cycle(1.0, 1.0)
    start = stream.received
    for _ in range(cycles):
        await stream.cycle(1.0, 1.0)
    assert stream.received - start == cycles, f"{stream.received - start} words in {cycles} cycles"


@cocotb.test()
async def test_fifo(dut):
    """FIFO of depth 5: edges, random traffic, full throughput."""
    streams = await start(dut)
    random.seed(20)
    stream = streams["fifo"]
    await edges(stream)
    await random_traffic(stream, 600)
    await throughput(stream, 200)
    await edges(stream)
    assert stream.sent > 1500


@cocotb.test()
async def test_fifo_small(dut):
    """FIFO of depth 2: edges, random traffic, full throughput."""
    streams = await start(dut)
    random.seed(21)
    stream = streams["small"]
    await edges(stream)
    await random_traffic(stream, 600)
    await throughput(stream, 200)
    await edges(stream)


@cocotb.test()
async def test_reg_slice(dut):
    """Register slice: edges, random traffic, full throughput."""
    streams = await start(dut)
    random.seed(22)
    stream = streams["slice"]
    await edges(stream)
    await random_traffic(stream, 600)
    await throughput(stream, 200)
    await edges(stream)


@cocotb.test()
async def test_reset_under_traffic(dut):
    """A reset in the middle of traffic empties every unit, which then restarts."""
    streams = await start(dut)
    random.seed(23)
    for _ in range(4):
        for _ in range(random.randrange(20, 60)):
            for stream in streams.values():
                await stream.offer(0.8, 0.4)
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for stream in streams.values():
            stream.reset()
        await Timer(1, unit="ns")
        for stream in streams.values():
            assert int(stream.sig["out_valid"].value) == 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)


@cocotb.test()
async def test_reset_sync(dut):
    """Reset asserts at once and releases on the second rising edge."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    for offset in (1, 2, 4):
        # Assert between a falling and a rising edge
        await FallingEdge(dut.clk)
        await Timer(offset, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        assert int(dut.sync_rst_n.value) == 0, "assertion waits for the clock"
        # Release in the low phase of a later cycle
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await Timer(offset, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert int(dut.sync_rst_n.value) == 0, "released after one edge"
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert int(dut.sync_rst_n.value) == 1, "not released after two edges"
