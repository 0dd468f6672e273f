"""Input rate of short codes with the write responses up to 40 cycles after the immediate one."""

import cocotb
from cocotb.triggers import FallingEdge

from rate_stimulus import IMMEDIATE_RESPONSE, run_short_code
from model.profiles import ProfileFields
from sizes import scaled
from tb import standard_setup, start_bench
from traffic import random_frame

# frames per run by depth; the CI size keeps the deeper codes near 2,400 input cycles
FRAMES = {1: scaled(1000, 300), 2: scaled(1000, 150), 8: scaled(1000, 100)}
LATEST = 20
PROBE_FRAMES = 24

# (n, k, depth) and the response delays, in cycles after the immediate response
SWEEPS = [
    ((3, 1, 1), (*range(LATEST + 1), 30, 40)),
    ((3, 1, 8), (*range(LATEST + 1), 30, 40)),
    ((4, 2, 1), (0, LATEST)),
    ((9, 1, 1), (0, LATEST)),
    ((8, 4, 2), (0, LATEST)),
]

history = []


def short_code(n, k, depth):
    return ProfileFields(poly=0x1D, fcr=1, n=n, k=k, depth=depth, budget=256)


# Response timing on the pins

async def watch_pins(bench, edges):
    """Rising edges that take a last W beat, that end the first cycle of each response, and that take it.

    The pins are read at the falling edge, where they hold what the next rising edge takes, so this does not
    rely on the monitor's own sampling.
    """
    dut = bench.dut
    showing = False
    while True:
        await FallingEdge(dut.clk)
        if bench.in_reset:
            continue
        edge = bench.monitor.cycle + 1
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and int(dut.m_axi_wlast.value):
            edges["last"].append(edge)
        valid = bool(int(dut.m_axi_bvalid.value))
        if valid and not showing:
            edges["raised"].append(edge)
        if valid and int(dut.m_axi_bready.value):
            edges["taken"].append(edge)
            showing = False
        else:
            showing = valid


async def timing_probe(dut, b_latency):
    fields = short_code(3, 1, 1)
    bench = await start_bench(dut, b_latency=b_latency)
    edges = {"last": [], "raised": [], "taken": []}
    cocotb.start_soon(watch_pins(bench, edges))
    await standard_setup(bench, {0: fields})
    for number in range(PROBE_FRAMES):
        bench.send_beats(random_frame(bench, 0, fields, tag=number))
    await bench.drain()
    for _ in range(4):
        await FallingEdge(dut.clk)

    bursts = bench.monitor.bursts
    counts = [len(bursts)] + [len(edges[name]) for name in ("last", "raised", "taken")]
    bench.check(len(set(counts)) == 1 and len(bursts) == 2 * PROBE_FRAMES,
                f"{counts[0]} bursts, {counts[1]} last W beats, {counts[2]} responses raised and {counts[3]} taken "
                f"on the pins")
    gaps = set()
    for index, (burst, last, raised, taken) in enumerate(zip(bursts, edges["last"], edges["raised"],
                                                            edges["taken"])):
        if index < 6:
            dut._log.info("b_latency %d burst %d at %#x: AW at edge %d, last W beat at edge %d, bvalid first high "
                          "in the cycle up to edge %d, taken at edge %d", b_latency, index, burst.address,
                          burst.aw_cycle, last, raised, taken)
        gaps.add((raised - last, taken - raised))
        bench.check(burst.aw_cycle <= last, f"burst {index}: AW at edge {burst.aw_cycle} after its last W beat")
        bench.check(raised - last == b_latency + 1,
                    f"burst {index}: last W beat at edge {last}, bvalid raised for edge {raised}")
        bench.check(taken == raised, f"burst {index}: response raised for edge {raised}, taken at edge {taken}")
        bench.check((burst.w_cycles[-1], burst.b_raised + 1, burst.b_cycle) == (last, raised, taken),
                    f"burst {index}: the monitor saw edges {burst.w_cycles[-1]}, {burst.b_raised + 1} and "
                    f"{burst.b_cycle}, the pins {last}, {raised} and {taken}")
    dut._log.info("b_latency %d: (first response edge - last W edge, taken - first response edge) over %d bursts: "
                  "%s", b_latency, len(bursts), sorted(gaps))
    await bench.finish()


@cocotb.test()
async def test_response_timing_immediate(dut):
    """The immediate response: bvalid in the cycle after the edge that takes the last W beat."""
    await timing_probe(dut, IMMEDIATE_RESPONSE)


@cocotb.test()
async def test_response_timing_three_late(dut):
    await timing_probe(dut, IMMEDIATE_RESPONSE + 3)


# Input rate

def test_name(n, k, depth, delay):
    return f"test_response_rs{n}_{k}_depth{depth}_delay{delay:02d}"


def delay_test(n, k, depth, delay):
    async def run(dut):
        label = f"RESPONSE_RATE RS({n},{k}) depth {depth} response {delay} late"
        await run_short_code(dut, short_code(n, k, depth), FRAMES[depth], delay, label, history)
    run.__name__ = test_name(n, k, depth, delay)
    run.__qualname__ = run.__name__
    return cocotb.test()(run)


for _code, _delays in SWEEPS:
    for _delay in _delays:
        globals()[test_name(*_code, _delay)] = delay_test(*_code, _delay)
del _code, _delays, _delay
