"""Soft input ready while tvalid is low, against the idle tdata, tuser and tlast."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.types import LogicArray

from model.profiles import ProfileFields
from model.top_model import SOF, frame_beats, soft_tuser

from codes import encode
from sizes import scaled
from tb import CTRL, CTRL_IN_EN, CheckError, random_message, start_bench, word_llrs

SMALL = ProfileFields(poly=0x2B, fcr=1, n=32, k=24, depth=3)
OTHER = ProfileFields(poly=0x1D, fcr=0, n=40, k=32, depth=2)
# reason 1: n under 2
INVALID = ProfileFields(poly=0x1D, fcr=0, n=0, k=0, depth=1)
VALID, COMPILING, REJECTED = 2, 3, 5
TDATA_BITS = 48
TUSER_BITS = 25
# Idle values: all 0 (the reference), X, new random values every cycle, and SOF
# with a profile that is valid, compiling or invalid, tlast high
MODES = ("zero", "x", "random", "sof")
SEED = 11


class SoftDriver:
    """Drives the soft input from a schedule of frames and idle gaps, with the idle inputs set by ``mode``."""

    def __init__(self, bench, mode):
        self.bench = bench
        self.dut = bench.dut
        self.mode = mode
        self.rng = random.Random(SEED)
        self.items = []
        self.beat = None
        self.gap = 0
        self.driving = False
        self.task = cocotb.start_soon(self._run())

    def frame(self, beats, gaps=()):
        """Beats of one frame; ``gaps`` gives (beat index, idle cycles) before those beats."""
        gaps = dict(gaps)
        for index, beat in enumerate(beats):
            if gaps.get(index):
                self.items.append(("gap", gaps[index]))
            self.items.append(("beat", beat))

    def idle(self, cycles):
        self.items.append(("gap", cycles))

    @property
    def busy(self):
        return bool(self.items) or self.beat is not None or self.gap > 0

    def _idle_values(self):
        rng = self.rng
        if self.mode == "zero":
            return 0, 0, 0
        if self.mode == "x":
            return LogicArray("X" * TDATA_BITS), LogicArray("X" * TUSER_BITS), LogicArray("X")
        if self.mode == "random":
            return rng.getrandbits(TDATA_BITS), rng.getrandbits(TUSER_BITS), rng.getrandbits(1)
        profile = rng.choice((VALID, COMPILING, REJECTED))
        tuser = soft_tuser(rng.getrandbits(16), rng.getrandbits(2), rng.getrandbits(1), profile) | SOF
        return rng.getrandbits(TDATA_BITS), tuser, 1

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.driving or self.bench.in_reset:
                continue
            if self.beat is not None and str(dut.s_axis_soft_tready.value) == "1":
                self.beat = None
            if self.beat is None and self.gap == 0 and self.items:
                kind, item = self.items.pop(0)
                if kind == "beat":
                    self.beat = item
                else:
                    self.gap = item
            if self.beat is not None:
                tdata, tuser, tlast = self.beat
                dut.s_axis_soft_tvalid.value = 1
            else:
                if self.gap:
                    self.gap -= 1
                tdata, tuser, tlast = self._idle_values()
                dut.s_axis_soft_tvalid.value = 0
            dut.s_axis_soft_tdata.value = tdata
            dut.s_axis_soft_tuser.value = tuser
            dut.s_axis_soft_tlast.value = int(tlast) if isinstance(tlast, (bool, int)) else tlast


class ReadyTrace:
    """tready in the middle of every cycle after a release, with the scenario phase it fell in."""

    def __init__(self, bench):
        self.bench = bench
        self.phase = "reset"
        self.samples = []
        self.unknown = []
        self.idle_inputs = set()
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            value = str(dut.s_axis_soft_tready.value)
            if value not in ("0", "1"):
                self.unknown.append((len(self.samples), self.phase, value))
            if str(dut.s_axis_soft_tvalid.value) == "0":
                self.idle_inputs.add(str(dut.s_axis_soft_tuser.value)[:4])
            self.samples.append((value, self.phase, str(dut.s_axis_soft_tvalid.value)))


def frame_of(bench, fields, index, tag, tlast=True):
    llrs = [word_llrs(fields, encode(fields, random_message(bench.rng, fields.k)), bench.rng, errors=1)
            for _ in range(fields.depth)]
    return frame_beats(llrs, tag=tag, profile=index, tlast=tlast)


async def scenario(bench, driver, trace):
    """Moments where a profile compiles and where a frame would open, the same cycles in every mode."""
    dut = bench.dut
    await bench.setup_output(6)
    await bench.program_profile(VALID, SMALL)
    await bench.program_profile(REJECTED, INVALID)
    bench.consumer = cocotb.start_soon(bench.run_consumer())
    driver.driving = True

    trace.phase = "input disabled"
    driver.idle(40)
    await bench.wait_for(lambda: not driver.busy, "the idle gap")
    await bench.write(CTRL, CTRL_IN_EN)

    # a compile with no frame open, then a frame of the compiling profile held at its SOF
    # The block holds a frame of the compiling profile until the compile ends, so
    # the model takes the commit at once.
    trace.phase = "compile, no frame open"
    await bench.program_profile(COMPILING, OTHER, wait=False)
    bench.model.commit(COMPILING)
    driver.idle(60)
    driver.frame(frame_of(bench, SMALL, VALID, 0x11), gaps={0: 4, 40: 3})
    await bench.wait_for(lambda: not driver.busy, "a frame during the compile")
    trace.phase = "compile, SOF of the compiling profile held"
    driver.frame(frame_of(bench, OTHER, COMPILING, 0x12))
    await bench.wait_compile(COMPILING)
    await bench.wait_for(lambda: not driver.busy, "the held frame")

    # a recommit while a frame is open with gaps, and a frame of an invalid profile
    trace.phase = "compile, frame open with gaps"
    driver.frame(frame_of(bench, SMALL, VALID, 0x13), gaps={index: 1 + index % 5 for index in range(1, 96, 7)})
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) > 250, "the gapped frame under way")
    recommitted = OTHER.with_(fcr=4)
    await bench.program_profile(COMPILING, recommitted, wait=False)
    bench.model.commit(COMPILING)
    await bench.wait_for(lambda: not driver.busy, "the gapped frame")
    await bench.wait_compile(COMPILING)
    trace.phase = "invalid frame with gaps"
    driver.frame(frame_of(bench, SMALL, REJECTED, 0x14), gaps={10: 5, 60: 2})
    driver.idle(20)
    await bench.wait_for(lambda: not driver.busy, "the invalid frame")

    # output held, so the frame buffer fills and an SOF would find no bank
    # The buffer is full after five frames, about 1,250 cycles into the hold. CI
    # runs the first 12 of the 32 frames against a hold of 3,000 cycles, not 9,000.
    trace.phase = "block full"
    bench.monitor.w_stall.hold(bench.cycle, scaled(9000, 3000))
    for tag in range(0x20, 0x20 + scaled(32, 12)):
        driver.frame(frame_of(bench, SMALL, VALID, tag), gaps={0: 1 + tag % 4, 50: 2})
        driver.idle(150)
    await bench.wait_for(lambda: not driver.busy, "frames against the held output", bound=8000)

    # IN_EN cleared inside a frame
    trace.phase = "paused frame"
    start = len(bench.monitor.soft_cycles)
    driver.frame(frame_of(bench, recommitted, COMPILING, 0x41), gaps={30: 2})
    await bench.wait_for(lambda: len(bench.monitor.soft_cycles) > start + 20, "the paused frame under way")
    await bench.write(CTRL, 0)
    driver.idle(30)
    for _ in range(60):
        await RisingEdge(dut.clk)
    await bench.write(CTRL, CTRL_IN_EN)
    await bench.wait_for(lambda: not driver.busy, "the paused frame")

    trace.phase = "drain"
    await bench.drain(bound=8000)
    trace.phase = "end"
    bench.consumer.cancel()


@cocotb.test()
async def test_soft_ready_ignores_idle_inputs(dut):
    """tready with X, random or SOF values on tdata, tuser and tlast while tvalid is low equals tready with 0 there."""
    bench = await start_bench(dut)
    traces = {}
    for mode in MODES:
        await bench.reset()
        bench.monitor.soft_cycles.clear()
        bench.rng = random.Random(SEED)
        bench.monitor.w_stall.holds.clear()
        driver = SoftDriver(bench, mode)
        trace = ReadyTrace(bench)
        await scenario(bench, driver, trace)
        trace.task.cancel()
        driver.task.cancel()
        traces[mode] = trace
        dut._log.info("mode %s: %d cycles, %d beats, idle tuser reads as %s", mode, len(trace.samples),
                      len(bench.monitor.soft_cycles), sorted(trace.idle_inputs)[:4])
        await bench.finish()

    reference = traces["zero"].samples
    summary = {}
    for value, phase, valid in reference:
        counts = summary.setdefault(phase, [0, 0, 0, 0])
        counts[(valid == "1") * 2 + (value == "1")] += 1
    dut._log.info("SOFT_READY cycles by phase (idle and tready low, idle and tready high, beat held, beat taken): "
                  "%s", summary)
    # the frame buffer must have filled, or the phase did not reach a full block
    bench.check(summary.get("block full", [0, 0, 0])[2] > 0, "no beat held in the block full phase")
    problems = []
    for mode, trace in traces.items():
        if trace.unknown:
            problems.append(f"{mode}: tready unknown {len(trace.unknown)} times, first at cycle {trace.unknown[0]}")
        samples = trace.samples
        differ = [i for i, (a, b) in enumerate(zip(samples, reference)) if a[0] != b[0]]
        phases = {}
        for i in differ:
            phases.setdefault(samples[i][1], []).append(i)
        for phase, cycles in phases.items():
            first = cycles[0]
            problems.append(f"{mode}: tready {samples[first][0]} at cycle {first} after the reset ({phase}, tvalid "
                            f"{samples[first][2]}), {reference[first][0]} with idle inputs at 0, {len(cycles)} "
                            f"cycles differ in the phase")
        if not differ and len(samples) != len(reference):
            problems.append(f"{mode}: the scenario took {len(samples)} cycles, {len(reference)} with idle inputs at 0")
    problems += bench.errors
    if problems:
        raise CheckError("; ".join(problems))
