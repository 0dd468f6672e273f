"""Flush writes, the flush end and a halted output's records for the top-level bench."""

from cocotb.triggers import ReadOnly, RisingEdge

from model.flush import FlushModel, counter_bounds
from model.top_model import STATISTICS

from tb import AXI_OKAY, CTRL, CTRL_IN_EN, STATUS

CTRL_FLUSH = 1 << 4
STATUS_FLUSH_ACTIVE = 1 << 0


class OutputHalt:
    """Record writes around a record error response.

    Records issued after the failed one are written again when a flush
    restarts the output, so their first copies are marked superseded: they
    advance nothing and are not counted.
    """

    def __init__(self, bench):
        self.bench = bench
        self.failed = None
        self.superseded = []
        bench.monitor.on_response.insert(0, self._response)
        bench.monitor.on_burst.append(self._burst)

    def reset(self):
        self.failed = None

    def _response(self, burst):
        if getattr(burst, "record", None) is None or getattr(burst, "superseded", False):
            return
        if burst.response != AXI_OKAY and self.failed is None:
            self.failed = self.bench.record_bursts.index(burst)
            for later in self.bench.record_bursts[self.failed + 1:]:
                later.superseded = True

    def _burst(self, burst):
        if self.failed is not None and getattr(burst, "record", None) is not None \
                and burst is not self.bench.record_bursts[self.failed]:
            burst.superseded = True

    def restart(self):
        """The output restarts at the failed record. Returns its sequence number."""
        bench = self.bench
        failed = self.failed
        self.failed = None
        gone = bench.record_bursts[failed:]
        for burst in gone:
            burst.superseded = True
        self.superseded += gone
        del bench.record_bursts[failed:]
        del bench.records[failed:]
        return failed


class FlushDriver:
    """CTRL.FLUSH writes with the model's flush start and end, and the checks on the soft input."""

    def __init__(self, bench, ctrl=CTRL_IN_EN):
        self.bench = bench
        self.model = FlushModel(bench.model)
        self.halt = OutputHalt(bench)
        self.ctrl = ctrl
        self.write_cycle = None
        self.end_cycle = None
        self.restarted = None
        self.flag_reads = []
        self.early_beats = []
        bench.monitor.on_soft_beat.append(self._beat)

    def reset(self):
        self.model = FlushModel(self.bench.model)
        self.halt.reset()
        self.write_cycle = None

    def _beat(self, beat, cycle):
        if self.model.active and self.write_cycle is not None and cycle > self.write_cycle:
            self.early_beats.append(cycle)

    async def write(self):
        """Write CTRL.FLUSH and apply the flush start to the model after the beats of the write cycle."""
        bench = self.bench
        await bench.write(CTRL, self.ctrl | CTRL_FLUSH)
        await ReadOnly()
        cycle = bench.cycle
        halted = self.halt.failed is not None
        words, issued, open_frame = len(bench.model.words), len(bench.records), bench.model.open is not None
        if self.model.start(issued):
            self.write_cycle = cycle
            self.end_cycle = None
            self.flag_reads = []
            self.restarted = self.halt.restart() if halted else None
            bench.dut._log.info("flush written at cycle %d: %d words, %d records issued, open frame %s",
                                cycle, words, issued, open_frame)
        elif halted:
            # a record failed again during the flush: the write restarts it
            self.restarted = self.halt.restart()
        return cycle

    async def read_flags(self):
        """CTRL.FLUSH and STATUS.FLUSH_ACTIVE; both are logged with the cycle their read completed."""
        bench = self.bench
        ctrl = await bench.read(CTRL)
        await ReadOnly()
        self.flag_reads.append((bench.cycle, "CTRL", bool(ctrl & CTRL_FLUSH)))
        status = await bench.read(STATUS)
        await ReadOnly()
        self.flag_reads.append((bench.cycle, "STATUS", bool(status & STATUS_FLUSH_ACTIVE)))
        return bool(ctrl & CTRL_FLUSH), bool(status & STATUS_FLUSH_ACTIVE)

    async def wait_end(self, bound):
        """Poll the flush flags until both read 0; the model's flush ends there.

        ``bound`` is in cycles without a port moving, as in Bench.wait_for, so
        a flush that waits for the soft engines or a slow consumer is allowed.
        """
        bench = self.bench
        while True:
            before = bench.monitor.last_progress
            ctrl, status = await self.read_flags()
            # The flag reads themselves are no progress, or a flush that never ends would keep
            # the cycle watchdog below from ever firing
            if bench.monitor.last_progress == bench.cycle:
                bench.monitor.last_progress = before
            if not ctrl and not status:
                break
            if bench.cycle - bench.monitor.last_progress > bound + bench.soft_allowance() \
                    and bench.cycle - self.write_cycle > bound:
                bench.check(False, f"flush still active {bench.cycle - self.write_cycle} cycles after its write")
                return None
        self.end_cycle = bench.cycle
        self.model.end()
        self.check_flags()
        return self.end_cycle

    def check_flags(self):
        """Both flags read 1 from the write until the end and 0 after, and no beat was taken in between."""
        bench = self.bench
        values = [value for _, _, value in self.flag_reads]
        ones = values.count(True)
        bench.check(values == [True] * ones + [False] * (len(values) - ones),
                    f"flush flags read {[(c, n, int(v)) for c, n, v in self.flag_reads]}")
        # a read shows the register as it is in its access cycle, the one that its completing edge ends
        last_one = max((cycle for cycle, _, value in self.flag_reads if value), default=self.write_cycle)
        early = [cycle for cycle in self.early_beats if cycle <= last_one]
        bench.check(not early, f"soft beats taken during the flush at cycles {early[:8]}")
        self.early_beats = []

    async def check_counters(self, skip=()):
        """Final checks with WORDS_SCREENED and WORDS_ESCALATED between the flush bounds."""
        bench = self.bench
        bounds = counter_bounds(bench.model.words)
        for name, (low, high) in bounds.items():
            value = await bench.read(STATISTICS[name])
            bench.check(low <= value <= high, f"{name} reads {value}, expected {low} to {high}")
        await bench.finish(skip_stats=tuple(bounds) + tuple(skip))


async def wait_cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)
