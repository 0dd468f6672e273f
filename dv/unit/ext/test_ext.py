"""Extrinsic datapath against the model's values, with stalls and clears."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model import extrinsic as ext

CANDS = 5
METRIC_BITS = 18
METRIC_MAX = (1 << METRIC_BITS) - 1
TAG_BITS = 16
LATENCY = 2
WATCHDOG_CYCLES = 200


@dataclass
class Vector:
    llr: list
    syms: list
    valid: list
    metrics: list
    best: int
    beta: int
    tag: int = 0
    want: list = None

    def expect(self):
        self.want = ext.extrinsic_symbol(self.llr, self.syms, self.valid, self.metrics, self.best,
                                         self.beta)
        return self


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def unpack_signed(word, width, count):
    values = []
    for index in range(count):
        value = (word >> (width * index)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return values


# Stimulus classes, taken from the vector alone

def _gaps(vector):
    """Per bit: None without a competitor, else D."""
    best_sym = vector.syms[vector.best]
    best_metric = vector.metrics[vector.best]
    gaps = []
    for bit in range(8):
        rivals = [metric for sym, valid, metric in zip(vector.syms, vector.valid, vector.metrics)
                  if valid and (sym ^ best_sym) >> bit & 1]
        gaps.append(min(rivals) - best_metric if rivals else None)
    return gaps


def _gap_bin(gap):
    if gap is None:
        return "beta"
    if gap == 0:
        return "tie"
    if gap < 128:
        return "small"
    if gap < 1 << 17:
        return "large"
    return "wide"


def _competitors(vector):
    best_sym = vector.syms[vector.best]
    return sum(1 for index in range(CANDS)
               if index != vector.best and vector.valid[index] and vector.syms[index] != best_sym)


def _beta_bin(vector):
    return vector.beta if vector.beta in (0, 1, 64, 127) else "other"


def _extreme_llr(vector):
    return [value for value in vector.llr if value in (-128, 0, 127)]


@CoverPoint("ext.symbol.competitors", xf=_competitors, bins=list(range(5)))
@CoverPoint("ext.symbol.beta", xf=_beta_bin, bins=[0, 1, 64, 127, "other"])
@CoverPoint("ext.symbol.best", xf=lambda vector: vector.best, bins=list(range(CANDS)))
@CoverPoint("ext.symbol.equal_to_best",
            xf=lambda vector: any(vector.valid[index] and index != vector.best
                                  and vector.syms[index] == vector.syms[vector.best]
                                  for index in range(CANDS)),
            bins=[True, False])
@CoverPoint("ext.symbol.wild_invalid",
            xf=lambda vector: any(not vector.valid[index]
                                  and vector.metrics[index] < vector.metrics[vector.best]
                                  for index in range(CANDS)),
            bins=[True, False])
def sample_symbol(vector):
    best_sym = vector.syms[vector.best]
    for bit, gap in enumerate(_gaps(vector)):
        sample_bit(_gap_bin(gap), best_sym >> bit & 1, vector.llr[bit], vector.want[bit])


def _llr_bin(llr):
    return llr if llr in (-128, 0, 127) else "other"


def _value_bin(value):
    return value if value in (-127, 127) else "inside"


@CoverPoint("ext.bit.gap", xf=lambda gap, sign, llr, value: gap,
            bins=["beta", "tie", "small", "large", "wide"])
@CoverPoint("ext.bit.sign", xf=lambda gap, sign, llr, value: sign, bins=[0, 1])
@CoverPoint("ext.bit.llr", xf=lambda gap, sign, llr, value: _llr_bin(llr),
            bins=[-128, 0, 127, "other"])
@CoverPoint("ext.bit.value", xf=lambda gap, sign, llr, value: _value_bin(value),
            bins=[-127, 127, "inside"])
@CoverCross("ext.bit.gap_x_sign", items=["ext.bit.gap", "ext.bit.sign"])
@CoverCross("ext.bit.gap_x_llr", items=["ext.bit.gap", "ext.bit.llr"])
def sample_bit(gap, sign, llr, value):
    pass


@CoverPoint("ext.flow.event", xf=lambda event: event,
            bins=["in_stall", "out_stall", "clear_busy", "clear_with_input"])
def sample_flow(event):
    pass


def uncovered(prefix):
    """Names and bins of the cover points under prefix that were never hit."""
    missing = []
    for name, item in coverage_db.items():
        if name.startswith(prefix) and hasattr(item, "detailed_coverage"):
            if item.coverage < item.size:
                bins = [key for key, hits in item.detailed_coverage.items() if not hits]
                missing.append(f"{name} {bins}")
    return missing


# Vectors

def llr_value(rng):
    choice = rng.random()
    if choice < 0.15:
        return -128
    if choice < 0.3:
        return 127
    if choice < 0.4:
        return 0
    return rng.randrange(-128, 128)


def random_vector(rng):
    best = rng.randrange(CANDS)
    valid = [rng.random() < 0.6 for _ in range(CANDS)]
    valid[best] = True

    kind = rng.random()
    if kind < 0.2:
        best_metric = 0
    elif kind < 0.3:
        best_metric = METRIC_MAX
    elif kind < 0.6:
        best_metric = rng.randrange(1024)
    else:
        best_metric = rng.randrange(METRIC_MAX + 1)

    best_sym = rng.randrange(256)
    syms = []
    metrics = []
    for index in range(CANDS):
        if index == best:
            syms.append(best_sym)
            metrics.append(best_metric)
            continue
        shape = rng.random()
        if shape < 0.15:
            sym = best_sym
        elif shape < 0.45:
            sym = best_sym ^ (1 << rng.randrange(8))
        else:
            sym = rng.randrange(256)
        syms.append(sym)
        if not valid[index]:
            metrics.append(rng.randrange(METRIC_MAX + 1))
            continue
        spread = rng.random()
        if spread < 0.2:
            gap = 0
        elif spread < 0.5:
            gap = rng.randrange(1, 128)
        elif spread < 0.75:
            gap = rng.randrange(128, 512)
        else:
            gap = rng.randrange(METRIC_MAX + 1)
        metrics.append(min(best_metric + gap, METRIC_MAX))

    beta = rng.choice([0, 1, 64, 127, rng.randrange(128)])
    llr = [llr_value(rng) for _ in range(8)]
    return Vector(llr, syms, valid, metrics, best, beta).expect()


def directed_vectors():
    vectors = []

    def add(llr, syms, valid, metrics, best, beta):
        vectors.append(Vector(list(llr), list(syms), list(valid), list(metrics), best, beta).expect())

    extremes = [-128, 127, 0, 1, -1, 64, -64, 100]
    spare = [0x5A, 0xC3, 0x0F, 0xF0]

    # No competitor at every beta, best at every index, with the others absent
    for beta in (0, 1, 16, 64, 127):
        for best in range(CANDS):
            syms = [spare[index % 4] for index in range(CANDS)]
            syms[best] = 0xA5
            valid = [index == best for index in range(CANDS)]
            add(extremes, syms, valid, [METRIC_MAX] * CANDS, best, beta)

    # Correction stream: C = {d}, whatever the other inputs hold
    for best_sym in (0x00, 0xFF, 0x96):
        add(extremes, [best_sym, 0x12, 0x34, 0x56, 0x78], [1, 0, 0, 0, 0],
            [4000, 0, 7, METRIC_MAX, 100], 0, 77)

    # Ties at lambda -128, 0 and +127 on both signs
    for llr in (-128, 0, 127):
        for best_sym in (0x00, 0xFF, 0x5A):
            add([llr] * 8, [best_sym, best_sym ^ 0xFF, 0, 0, 0], [1, 1, 0, 0, 0],
                [321, 321, 0, 0, 0], 0, 99)

    # Ties with the competitor at a lower index than best
    add(extremes, [0x3C, 0x00, 0x00, 0x3C, 0x00], [1, 0, 0, 1, 0], [55, 0, 0, 55, 0], 3, 5)

    # D past 127, at the saturation edge and at the full 18 bits
    for gap in (127, 128, 200, 254, 255, 256, 257, 300, 383, 384, 511, 512, 1 << 16, (1 << 17) - 1,
                1 << 17, METRIC_MAX - 1, METRIC_MAX):
        for best_sym in (0x00, 0xFF):
            for llr in (-128, -1, 0, 1, 127):
                add([llr] * 8, [best_sym, best_sym ^ 0xFF, 0, 0, 0], [1, 1, 0, 0, 0],
                    [0, gap, 0, 0, 0], 0, 3)
    add(extremes, [0x0F, 0xF0, 0, 0, 0], [1, 1, 0, 0, 0], [METRIC_MAX, METRIC_MAX, 0, 0, 0], 0, 3)

    # The spec's examples: beta 16 without a competitor, D 300 at lambda +100
    add([0, 0, 0, 31, 0, 0, 0, 0], [0x00, 0, 0, 0, 0], [1, 0, 0, 0, 0], [0] * CANDS, 0, 16)
    add([100] * 8, [0x00, 0xFF, 0, 0, 0], [1, 1, 0, 0, 0], [10, 310, 0, 0, 0], 0, 16)

    # Zero to four competitors, each on its own bits, with the cheapest not first
    for count in range(5):
        for best in (0, 2, 4):
            syms = [0x00] * CANDS
            metrics = [500] * CANDS
            valid = [0] * CANDS
            valid[best] = 1
            others = [index for index in range(CANDS) if index != best][:count]
            for rank, index in enumerate(others):
                valid[index] = 1
                syms[index] = 0x0F << (rank % 2 * 4) | 1 << rank
                metrics[index] = 500 + 40 * (count - rank)
            add(extremes, syms, valid, metrics, best, 64)

    # Overlapping competitors: every bit goes to the cheapest that flips it
    add(extremes, [0x00, 0xFF, 0x0F, 0x03, 0x01], [1] * CANDS, [10, 200, 150, 100, 90], 0, 1)
    add(extremes, [0xFF, 0x00, 0xF0, 0xFC, 0xFE], [1] * CANDS, [10, 10, 11, 12, 13], 0, 1)
    add(extremes, [0x01, 0x03, 0x0F, 0xFF, 0x00], [1] * CANDS, [90, 100, 150, 200, 10], 4, 1)

    # A candidate equal to best, cheaper or dearer than the real competitor
    add(extremes, [0x77, 0x77, 0x88, 0, 0], [1, 1, 1, 0, 0], [20, 20, 40, 0, 0], 0, 127)
    add(extremes, [0x77, 0x77, 0x88, 0, 0], [1, 1, 1, 0, 0], [20, 50, 40, 0, 0], 0, 127)
    add(extremes, [0x77, 0x77, 0x77, 0x77, 0x77], [1] * CANDS, [20, 20, 30, 40, 50], 0, 64)

    # Invalid candidates with wild metrics and symbols that would win if counted
    add(extremes, [0x00, 0xFF, 0xFF, 0xFF, 0xFF], [1, 0, 0, 0, 0], [5000, 0, 1, 2, 3], 0, 64)
    add(extremes, [0xFF, 0x00, 0x00, 0xAA, 0x55], [0, 0, 1, 0, 1], [0, 1, 700, METRIC_MAX, 9000],
        2, 0)
    add(extremes, [0x11, 0xEE, 0x22, 0xEE, 0x44], [0, 1, 0, 1, 1], [0, 900, 3, 800, 700], 4, 64)
    return vectors


# Bench

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.expected = deque()
        self.holding = None
        self.next_tag = 0
        self.checked = 0
        self.cycle = 0
        self.idle_cycles = 0
        self.fire_cycles = []
        self.out_cycles = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.idle(random.Random(0))
        self.dut.out_ready.value = 0
        await Timer(25, unit="ns")
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def idle(self, rng):
        """Deassert valid and fill the data inputs with noise."""
        dut = self.dut
        dut.clear.value = 0
        dut.in_valid.value = 0
        dut.in_llr.value = rng.getrandbits(64)
        dut.in_cand_sym.value = rng.getrandbits(8 * CANDS)
        dut.in_cand_valid.value = rng.getrandbits(CANDS)
        dut.in_cand_metric.value = rng.getrandbits(METRIC_BITS * CANDS)
        dut.in_best.value = rng.getrandbits(3)
        dut.in_beta.value = rng.getrandbits(7)
        dut.in_tag.value = rng.getrandbits(TAG_BITS)

    def drive(self, vector):
        dut = self.dut
        dut.in_valid.value = 1
        dut.in_llr.value = pack(vector.llr, 8)
        dut.in_cand_sym.value = pack(vector.syms, 8)
        dut.in_cand_valid.value = pack(vector.valid, 1)
        dut.in_cand_metric.value = pack(vector.metrics, METRIC_BITS)
        dut.in_best.value = vector.best
        dut.in_beta.value = vector.beta
        dut.in_tag.value = vector.tag

    async def step(self, pending, rng, in_rate, out_rate, clear=False):
        """Drive one cycle from the falling edge, check it and let the rising edge pass."""
        dut = self.dut
        if self.holding is None and pending and rng.random() < in_rate:
            self.holding = pending.popleft()
            self.holding.tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % (1 << TAG_BITS)
        if self.holding is None:
            self.idle(rng)
        else:
            self.drive(self.holding)
        out_ready = int(rng.random() < out_rate)
        dut.out_ready.value = out_ready
        dut.clear.value = int(clear)
        await Timer(1, unit="ns")

        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)
        if not out_valid or out_ready:
            assert in_ready, f"cycle {self.cycle}: in_ready low with the output free"
        if out_valid:
            assert self.expected, f"cycle {self.cycle}: out_valid with nothing in flight"
        else:
            assert len(self.expected) < LATENCY + 1, f"cycle {self.cycle}: {len(self.expected)} in flight"

        if out_valid and not out_ready:
            sample_flow("out_stall")
        if self.holding is not None and not in_ready:
            sample_flow("in_stall")
        if clear and self.expected:
            sample_flow("clear_busy")
        if clear and self.holding is not None and in_ready:
            sample_flow("clear_with_input")

        if out_valid and out_ready:
            want = self.expected.popleft()
            got_tag = int(dut.out_tag.value)
            got = unpack_signed(int(dut.out_ext.value), 8, 8)
            assert got_tag == want.tag, f"cycle {self.cycle}: tag {got_tag:#x}, want {want.tag:#x}"
            assert got == want.want, (f"cycle {self.cycle}: tag {want.tag:#x} ext {got}, want "
                                      f"{want.want} for {want}")
            self.checked += 1
            self.out_cycles.append(self.cycle)
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            assert self.idle_cycles < WATCHDOG_CYCLES, "no output for too long"

        if self.holding is not None and in_ready:
            if not clear:
                self.expected.append(self.holding)
                self.fire_cycles.append(self.cycle)
            self.holding = None
        if clear:
            self.expected.clear()

        self.cycle += 1
        await FallingEdge(dut.clk)

    async def run(self, vectors, rng, in_rate=1.0, out_rate=1.0):
        pending = deque(vectors)
        while pending or self.holding is not None or self.expected:
            await self.step(pending, rng, in_rate, out_rate)

    async def drain(self, rng):
        await self.run([], rng)
        for _ in range(LATENCY + 2):
            await self.step(deque(), rng, 0.0, 1.0)


# Tests

@cocotb.test()
async def test_directed(dut):
    """Hand-picked cases: beta, ties, wide gaps, extreme LLRs, competitor counts, invalid words."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(1)
    vectors = directed_vectors()
    await bench.run(vectors, rng)
    await bench.drain(rng)
    assert bench.checked == len(vectors)


@cocotb.test()
async def test_directed_stalls(dut):
    """The hand-picked cases again with random stalls on both sides."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(2)
    vectors = directed_vectors()
    await bench.run(vectors, rng, 0.6, 0.5)
    await bench.drain(rng)
    assert bench.checked == len(vectors)


@cocotb.test()
async def test_random(dut):
    """Random candidate sets under random stalls, with every cover point hit."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(3)
    total = 0
    for in_rate, out_rate in ((1.0, 1.0), (0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.7), (0.8, 1.0)):
        vectors = [random_vector(rng) for _ in range(1000)]
        for vector in vectors:
            sample_symbol(vector)
        await bench.run(vectors, rng, in_rate, out_rate)
        total += len(vectors)
    for vector in directed_vectors():
        sample_symbol(vector)
    await bench.drain(rng)
    assert bench.checked == total
    missing = [item for item in uncovered("ext.") if not item.startswith("ext.flow")]
    assert not missing, f"cover points not hit: {missing}"


@cocotb.test()
async def test_throughput(dut):
    """One symbol per cycle after LATENCY cycles when both sides always allow."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(4)
    vectors = [random_vector(rng) for _ in range(300)]
    await bench.run(vectors, rng)
    assert bench.checked == len(vectors)
    assert bench.out_cycles[0] - bench.fire_cycles[0] == LATENCY
    assert bench.out_cycles[-1] - bench.out_cycles[0] == len(vectors) - 1, "gaps in the output"
    assert bench.fire_cycles[-1] - bench.fire_cycles[0] == len(vectors) - 1, "gaps in the input"


@cocotb.test()
async def test_clear(dut):
    """Clears in mid-stream, while stalled and while an input is offered, empty the pipeline."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    pending = deque(random_vector(rng) for _ in range(3000))
    clears = 0
    while pending:
        rates = rng.choice(((1.0, 1.0), (0.7, 0.4), (1.0, 0.0), (0.5, 0.9)))
        for _ in range(rng.randrange(1, 12)):
            await bench.step(pending, rng, *rates)
        await bench.step(pending, rng, *rates, clear=True)
        clears += 1
        assert int(dut.out_valid.value) == 0, "output valid after a clear"
    await bench.drain(rng)
    assert clears > 100
    assert bench.checked > 1000
    missing = uncovered("ext.flow")
    assert not missing, f"cover points not hit: {missing}"
