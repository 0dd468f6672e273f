"""Parity errors of two node RAM rows of one engine met in the same cycle, counted one each."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from model.hard import PATH_SOFT, STATUS_FAILED
from model.records import FLAG_POISONED, FLAG_RETRIED
from model.top_model import IRQ_PARITY, frame_beats

from test_top_parity import MEMORIES, PARITY_ERRORS, SOFT, _follow, engine_arrays, parity_bit, poison, rescued_words
from tb import IRQ_ENABLE, IRQ_STATUS, CheckError, start_bench, standard_setup

FIELDS = SOFT.with_(depth=1)
ENGINE = 0
SEED = 23
# soft_engine.rst: a node RAM holds three banks of 129 columns
BANK_COLUMNS = 129
# First flipped column of rows 0 and 1. A shift reads row s at column c + m - s,
# so row 1 starts one column lower to meet row 0 in the same read cycle, and
# the columns that the root search reads row by row are left alone.
FIRST_COLUMN = {0: 6, 1: 5}


class RowFlips:
    """Flips the parity bit of every word the design writes into the chosen rows at or above their first column.

    Every word of all five rows starts with all data bits set and its parity
    right in each run, so that the same writes are seen, and flipped,
    whichever rows are chosen.
    """

    def __init__(self, bench, arrays, chosen):
        self.bench = bench
        self.arrays = arrays
        self.chosen = chosen
        path = MEMORIES["node RAM"].rsplit(".", 1)[0]
        self.rams = {row: _follow(bench.dut, path.format(engine=ENGINE, row=row)) for row in chosen}
        self.flips = 0
        self.values = []
        for array in arrays:
            data_bits = len(array[0]) - 1
            marker = (1 << data_bits) - 1 | (data_bits & 1) << data_bits
            for address in range(len(array)):
                array[address].value = marker
            self.values.append([marker] * len(array))
        self.task = cocotb.start_soon(self._run())

    def _check(self, row, address):
        array, values = self.arrays[row], self.values[row]
        value = int(array[address].value)
        if value != values[address]:
            if address % BANK_COLUMNS >= FIRST_COLUMN[row]:
                value ^= parity_bit(array)
                array[address].value = value
                self.flips += 1
            values[address] = value

    async def _run(self):
        # Reading every word of a row each cycle took most of the test's time, so
        # after one full pass only the word written at the last rising edge is
        # checked. Its write port is sampled one falling edge earlier.
        dut = self.bench.dut
        await FallingEdge(dut.clk)
        for row in self.chosen:
            for address in range(len(self.arrays[row])):
                self._check(row, address)
        written = {}
        while True:
            for row, address in written.items():
                if address < len(self.arrays[row]):
                    self._check(row, address)
            written = {row: int(ram.write_address.value) for row, ram in self.rams.items()
                       if int(ram.write_enable.value)}
            await FallingEdge(dut.clk)


async def watch_irq(bench, rises):
    """Cycles after the release at which irq rises, with IRQ_STATUS.PARITY cleared after each rise."""
    dut = bench.dut
    level = 0
    while True:
        await FallingEdge(dut.clk)
        value = int(dut.irq.value)
        if value and not level:
            rises.append(bench.cycle - bench.release_cycle)
            await bench.write(IRQ_STATUS, IRQ_PARITY)
        level = value


async def run_flips(bench, chosen):
    """One escalated word with the chosen rows flipped; the irq rises and PARITY_ERRORS after the drain."""
    dut = bench.dut
    await bench.reset()
    bench.rng = random.Random(SEED)
    await standard_setup(bench, {2: FIELDS})
    await bench.write(IRQ_ENABLE, IRQ_PARITY)
    llrs = rescued_words(FIELDS, bench.rng, 1)
    # an error in the pass and another in its restart
    poison(bench, 0, retried=True, in_soft_pass=True)
    flips = RowFlips(bench, engine_arrays(dut, "node RAM", ENGINE), chosen)
    rises = []
    watcher = cocotb.start_soon(watch_irq(bench, rises))
    bench.send_beats(frame_beats(llrs, profile=2, tag=0x70))
    await bench.drain(bound=20000)
    flips.task.cancel()
    watcher.cancel()
    bench.consumer.cancel()
    record = bench.model.words[0].record
    bench.check(record.path == PATH_SOFT and record.status == STATUS_FAILED
                and record.flags == FLAG_POISONED | FLAG_RETRIED, f"model: {record}")
    # IRQ_STATUS.PARITY is cleared after each rise, which the rises stand for
    await bench.finish(skip_stats=("PARITY_ERRORS",), irq=False)
    count = await bench.read(PARITY_ERRORS)
    dut._log.info("PARITY_ROWS rows %s: %d words flipped, irq rises %s, PARITY_ERRORS %d", chosen, flips.flips,
                  rises, count)
    return rises, count


@cocotb.test()
async def test_parity_node_rows_same_cycle(dut):
    """Rows 0 and 1 flipped alone first err in the same cycles, so flipped together they count two a pass."""
    bench = await start_bench(dut)
    # The first run after the bench starts is released one cycle later than the
    # runs that follow, so it only warms up.
    await run_flips(bench, (0,))
    row0, count0 = await run_flips(bench, (0,))
    row1, count1 = await run_flips(bench, (1,))
    both, count = await run_flips(bench, (0, 1))

    # The runs are the same up to the first error, so equal rises mean reads of
    # both rows failed in the same cycle, and the engine stops each pass there.
    if not row0 or row0 != row1 or count0 != len(row0) or count1 != len(row1):
        raise CheckError(f"rows 0 and 1 alone do not first err in the same cycles (irq rises {row0} and {row1}, "
                         f"PARITY_ERRORS {count0} and {count1}), so the case is not reached")
    bench.check(both == row0, f"irq rises {both} with both rows flipped, {row0} with each alone")
    bench.check(count == count0 + count1, f"PARITY_ERRORS {count} with rows 0 and 1 flipped together, "
                f"{count0 + count1} for the {len(row0)} cycles in which both fail")
    if bench.errors:
        raise CheckError(bench.errors[0])
