"""GF(2^8) multiplier, inverter and package functions against galois."""

import random
from collections import deque

import cocotb
import galois
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from sizes import scaled

SYM_W = 8
RED_CONSTS = 7
INV_LATENCY = 11

# Every primitive polynomial of degree 8 (16 of them, 0x11D and 0x12B among them)
PRIMITIVE_POLYS = [int(p) for p in galois.primitive_polys(2, SYM_W)]
EXHAUSTIVE_POLYS = [0x11D, 0x12B, 0x163, 0x187, 0x1F5]
RANDOM_SAMPLES = 4096
# Every 17th product in CI, every product in make regress. 17 is prime to 256, so
# the subset still takes every value of a and of b.
EXHAUSTIVE_STRIDE = scaled(1, 17)
# Random products per polynomial: 1,024 in CI, 4,096 in make regress
RANDOM_KEPT = scaled(RANDOM_SAMPLES, 1024)

_fields = {}
_reds = {}
_inverses = {}


def field(poly):
    if poly not in _fields:
        _fields[poly] = galois.GF(2**SYM_W, irreducible_poly=poly, compile="python-calculate")
    return _fields[poly]


def to_ints(values):
    return values.view(np.ndarray).astype(np.int64)


def red_constants(poly):
    """x^(8+i) mod p(x) for i = 0..6, computed by galois."""
    if poly not in _reds:
        p = galois.Poly.Int(poly)
        _reds[poly] = [int(galois.Poly.Degrees([SYM_W + i]) % p) for i in range(RED_CONSTS)]
    return _reds[poly]


def pack_red(red):
    return sum(r << (SYM_W * i) for i, r in enumerate(red))


def unpack_red(value):
    return [(value >> (SYM_W * i)) & 0xFF for i in range(RED_CONSTS)]


def inverse(poly, a):
    if poly not in _inverses:
        gf = field(poly)
        _inverses[poly] = [0] + to_ints(gf(np.arange(1, 256)) ** -1).tolist()
    return _inverses[poly][a]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.inv_in_valid.value = 0
    dut.inv_in_operand.value = 0
    dut.inv_in_red.value = 0
    dut.inv_in_tag.value = 0
    dut.mul_a.value = 0
    dut.mul_b.value = 0
    dut.mul_red.value = 0
    dut.fn_poly.value = 0
    await Timer(25, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def check_products(dut, poly, a_values, b_values):
    gf = field(poly)
    expected = to_ints(gf(a_values) * gf(b_values)).tolist()
    squares = to_ints(gf(a_values) ** 2).tolist()
    inverses = [inverse(poly, a) for a in range(256)]
    red = pack_red(red_constants(poly))
    dut.mul_red.value = red
    dut.fn_poly.value = poly & 0xFF
    await Timer(1, unit="ns")
    assert unpack_red(int(dut.fn_red.value)) == red_constants(poly), f"red constants of {poly:#x}"
    errors = 0
    for a, b, want, square in zip(a_values.tolist(), b_values.tolist(), expected, squares):
        dut.mul_a.value = int(a)
        dut.mul_b.value = int(b)
        await Timer(1, unit="ns")
        got = int(dut.mul_product.value)
        fn_got = int(dut.fn_product.value)
        if got != want or fn_got != want:
            errors += 1
            if errors <= 5:
                dut._log.error(f"poly {poly:#x}: {a:#04x} * {b:#04x} = {got:#04x} / fn {fn_got:#04x}, want {want:#04x}")
        if int(dut.fn_square.value) != square or int(dut.fn_inverse.value) != inverses[a]:
            errors += 1
            if errors <= 5:
                dut._log.error(f"poly {poly:#x}: square or inverse of {a:#04x} wrong")
    assert errors == 0, f"{errors} mismatches for poly {poly:#x}"


@cocotb.test()
async def test_red_constants(dut):
    """gf_red_from_poly for every primitive polynomial."""
    await start(dut)
    assert len(PRIMITIVE_POLYS) == 16
    for poly in PRIMITIVE_POLYS:
        dut.fn_poly.value = poly & 0xFF
        await Timer(1, unit="ns")
        assert unpack_red(int(dut.fn_red.value)) == red_constants(poly), f"poly {poly:#x}"


@cocotb.test()
async def test_mul_exhaustive(dut):
    """All 65,536 products for five polynomials, every 17th of them in CI."""
    await start(dut)
    grid = np.arange(256 * 256)
    for number, poly in enumerate(EXHAUSTIVE_POLYS):
        # each polynomial takes another offset, so CI meets other pairs in each
        pairs = grid[number % EXHAUSTIVE_STRIDE::EXHAUSTIVE_STRIDE]
        await check_products(dut, poly, pairs >> 8, pairs & 0xFF)


@cocotb.test()
async def test_mul_random(dut):
    """Random products, with 0, 1 and 0xFF mixed in, for every primitive polynomial."""
    await start(dut)
    rng = np.random.default_rng(1)
    edges = np.array([0, 1, 2, 0x80, 0xFF])
    for poly in PRIMITIVE_POLYS:
        a = rng.integers(0, 256, RANDOM_SAMPLES)
        b = rng.integers(0, 256, RANDOM_SAMPLES)
        a[: len(edges)] = edges
        b[len(edges) : 2 * len(edges)] = edges
        await check_products(dut, poly, a[:RANDOM_KEPT], b[:RANDOM_KEPT])


async def run_inverter(dut, operands, gap_rate, reset_at=None):
    """Stream (poly, operand, tag) tuples through the inverter and check each result
    leaves exactly INV_LATENCY cycles after it entered."""
    pending = deque()
    checked = 0
    cycle = 0
    index = 0
    while index < len(operands) or pending:
        await FallingEdge(dut.clk)
        cycle += 1

        # Outputs of the previous rising edge
        if int(dut.inv_out_valid.value):
            assert pending, f"cycle {cycle}: unexpected output"
            due, poly, operand, tag = pending.popleft()
            assert due == cycle, f"operand {operand:#04x} left at cycle {cycle}, due {due}"
            want = inverse(poly, operand)
            got = int(dut.inv_out_inverse.value)
            assert got == want, f"poly {poly:#x}: inverse of {operand:#04x} = {got:#04x}, want {want:#04x}"
            assert int(dut.inv_out_tag.value) == tag, f"tag of operand {operand:#04x}"
            assert unpack_red(int(dut.inv_out_red.value)) == red_constants(poly)
            checked += 1
        else:
            assert not pending or pending[0][0] != cycle, f"cycle {cycle}: missing output"

        if reset_at is not None and cycle == reset_at:
            dut.rst_n.value = 0
            dut.inv_in_valid.value = 0
            await Timer(2, unit="ns")
            dut.rst_n.value = 1
            pending.clear()
            continue

        # Next input
        if index < len(operands) and random.random() >= gap_rate:
            poly, operand, tag = operands[index]
            index += 1
            dut.inv_in_valid.value = 1
            dut.inv_in_operand.value = operand
            dut.inv_in_red.value = pack_red(red_constants(poly))
            dut.inv_in_tag.value = tag
            pending.append((cycle + INV_LATENCY, poly, operand, tag))
        else:
            dut.inv_in_valid.value = 0
            dut.inv_in_operand.value = random.getrandbits(SYM_W)
            dut.inv_in_red.value = random.getrandbits(SYM_W * RED_CONSTS)
            dut.inv_in_tag.value = random.getrandbits(12)
    return checked


@cocotb.test()
async def test_inverter_all(dut):
    """Every operand under every primitive polynomial, back to back, then with gaps."""
    await start(dut)
    assert int(dut.inv_latency.value) == INV_LATENCY
    random.seed(2)
    operands = [(poly, a, random.getrandbits(12)) for poly in PRIMITIVE_POLYS for a in range(256)]
    assert await run_inverter(dut, operands, gap_rate=0.0) == len(operands)
    random.shuffle(operands)
    assert await run_inverter(dut, operands[:2000], gap_rate=0.4) == 2000


@cocotb.test()
async def test_inverter_reset(dut):
    """A reset drops the operands in flight and the pipe restarts cleanly."""
    await start(dut)
    random.seed(3)
    operands = [(random.choice(PRIMITIVE_POLYS), random.getrandbits(8), n) for n in range(60)]
    checked = await run_inverter(dut, operands, gap_rate=0.2, reset_at=20)
    assert checked > 0
    for _ in range(INV_LATENCY + 2):
        await FallingEdge(dut.clk)
        assert not int(dut.inv_out_valid.value)
