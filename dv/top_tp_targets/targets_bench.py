"""Line-rate figures, soft-pass times and outcome checks for the earlier targets on profiles with TP_ETA set."""

import targets_stimulus  # noqa: F401  (puts dv/top, dv/top_tp, dv/top_erase and dv/top_soft on the path)

import cocotb
from cocotb.triggers import RisingEdge

from model.hard import PATH_SOFT, STATUS_FAILED, STATUS_OK
from model.test_pattern import ROUTE_ENGINE_FAILURE
from targets_stimulus import ENGINE_OK, HANDOVER_FAILED, HANDOVER_OK
from test_top_parity import _follow

ACCEPT_TARGET = 0.98
LATENCY_TARGET = 600
PASS_LIMITS = {1: 4000, 4: 12000}
ENGINES = 2
# Engine states in which a pass hands its selection result on, as the engine's unit bench reads them
PASS_STATES = (10, 11)


# Input and output timing

def line_rate_figures(bench, fields, frames):
    """Accept fraction, cycles without a beat after the first frame, the latency of every frame (its last
    beat to the first W beat of its codeword 0) and of every word (its last symbol to its first W beat)."""
    beats = fields.n * fields.depth
    cycles = bench.monitor.soft_cycles
    span = cycles[-1] - cycles[0] + 1
    after_first = cycles[beats:]
    stalled = (after_first[-1] - after_first[0] + 1) - len(after_first) if after_first else 0
    frame_latency, word_latency = [], []
    for frame in range(frames):
        first = bench.writes.get(frame * fields.depth, [])
        if not first:
            bench.check(False, f"frame {frame}: codeword 0 has no data write")
            continue
        frame_latency.append(first[0].w_cycles[0] - cycles[(frame + 1) * beats - 1])
    for word in bench.model.words:
        writes = bench.writes.get(word.seq, [])
        if writes:
            word_latency.append(writes[0].w_cycles[0] - cycles[word.last_beat])
    return len(cycles) / span, len(cycles), span, stalled, frame_latency, word_latency


def check_line_rate(dut, bench, fields, frames, label):
    fraction, beats, span, stalled, frame_latency, word_latency = line_rate_figures(bench, fields, frames)
    dut._log.info("%s accept fraction %.4f (%d beats in %d cycles, target >= %.2f)", label, fraction, beats, span,
                  ACCEPT_TARGET)
    dut._log.info("%s cycles without a beat after the first frame: %d (target 0)", label, stalled)
    dut._log.info("%s frame latency cycles %s (worst %d, target <= %d)", label, frame_latency,
                  max(frame_latency, default=-1), LATENCY_TARGET)
    dut._log.info("%s word latency cycles %d to %d (reported only)", label, min(word_latency, default=-1),
                  max(word_latency, default=-1))
    bench.check(fraction >= ACCEPT_TARGET, f"accept fraction {fraction:.4f} under {ACCEPT_TARGET}")
    bench.check(stalled == 0, f"tready dropped for {stalled} cycles after the first frame")
    bench.check(len(frame_latency) == frames and max(frame_latency) <= LATENCY_TARGET,
                f"frame latency {frame_latency} over {LATENCY_TARGET}")


# Outcomes

def check_kinds(dut, bench, kinds, label):
    """Each escalated word's record shows the outcome its stimulus was chosen for, so the run really handed
    words over to the fallback. The record's other fields are the bench's own check against the model."""
    seen = {}
    for word, kind in zip(bench.model.words, kinds):
        record = bench.records[word.seq] if word.seq < len(bench.records) else None
        if kind is None:
            bench.check(not word.escalated, f"stimulus: word {word.seq} escalates, planned for the hard path")
            continue
        bench.check(word.escalated, f"stimulus: word {word.seq} ({kind}) does not escalate")
        if record is None:
            bench.check(False, f"word {word.seq} ({kind}): no record")
            continue
        handed = record.path == PATH_SOFT and record.tp_route == ROUTE_ENGINE_FAILURE
        expected = {ENGINE_OK: record.path == PATH_SOFT and record.tp_route == 0 and record.status == STATUS_OK,
                    HANDOVER_OK: handed and record.status == STATUS_OK,
                    HANDOVER_FAILED: handed and record.status == STATUS_FAILED}[kind]
        bench.check(expected, f"word {word.seq} ({kind}): record {record}")
        seen[kind] = seen.get(kind, 0) + 1
    dut._log.info("%s escalated words by planned outcome %s", label, seen)
    return seen


# Soft passes

class PassWatch:
    """Start handshake, selection results, hand-over ask and done beat of each soft engine.

    The times count from the start handshake, as the engine's unit bench
    counts them. A pass ends in the cycle in which the engine takes its
    selection result. The k-th start over both engines belongs to the k-th
    word handed to an engine.
    """

    def __init__(self, bench):
        self.bench = bench
        self.engines = [_follow(bench.dut, f"g_engine[{engine}].u_engine") for engine in range(ENGINES)]
        self.open = [None] * ENGINES
        self.words = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        bench = self.bench
        while True:
            await RisingEdge(bench.dut.clk)
            if bench.in_reset:
                continue
            cycle = bench.cycle
            for number, engine in enumerate(self.engines):
                current = self.open[number]
                if current is not None:
                    if int(engine.state_q.value) in PASS_STATES and int(engine.pass_result_accept.value):
                        current["ends"].append(cycle - current["start"])
                    if int(engine.engine_sched_ask_valid.value) and int(engine.sched_engine_ask_done.value):
                        current["asked"] = cycle - current["start"]
                        if int(engine.sched_engine_ask_taken.value):
                            current["handed"] = True
                            current["end"] = current["asked"]
                            self.open[number] = None
                    if int(engine.engine_sched_done_valid.value) and int(engine.engine_sched_done_ready.value):
                        current["end"] = cycle - current["start"]
                        self.open[number] = None
                if int(engine.sched_engine_start_valid.value) and int(engine.sched_engine_start_ready.value):
                    self.open[number] = {"engine": number, "start": cycle, "ends": [], "asked": None,
                                         "handed": False, "end": None}
                    self.words.append(self.open[number])

    def finish(self):
        """Words started, in start order, each with its word from the model."""
        self.task.cancel()
        bench = self.bench
        handed = [word for word in bench.model.words if word.escalated and word.handed]
        bench.check(len(self.words) == len(handed),
                    f"{len(self.words)} engine starts for {len(handed)} words handed to an engine")
        starts = sorted(self.words, key=lambda item: (item["start"], item["engine"]))
        for item, word in zip(starts, handed):
            item["word"] = word
            bench.check(item["end"] is not None, f"word {word.seq}: engine {item['engine']} never ended it")
            bench.check(bool(item["ends"]), f"word {word.seq}: no selection result seen")
        return starts


def check_pass_limits(dut, bench, starts, label):
    """The last selection result of every word within the limit of its profile's list size, as in the engine's
    unit suite: 4,000 cycles at list size 1 and cost 256, 12,000 at list size 4 and cost 640."""
    worst = {}
    for item in starts:
        word = item.get("word")
        if word is None or not item["ends"]:
            continue
        fields = word.profile.fields
        limit = PASS_LIMITS[fields.max_list]
        total = item["ends"][-1]
        record = bench.records[word.seq]
        dut._log.info("%s word %d max L %d B %d, engine %d: %d cycles to the selection result (limit %d), passes "
                      "end at %s, %s %s, record status %d route %d list %d passes %d", label, word.seq,
                      fields.max_list, fields.budget, item["engine"], total, limit, item["ends"],
                      "handed over at" if item["handed"] else "done at", item["end"], record.status,
                      record.tp_route, record.list_size, record.passes)
        worst[fields.max_list] = max(worst.get(fields.max_list, 0), total)
        # the start order is matched to the words, so a hand-over must fall on a word whose record shows one
        bench.check(item["handed"] == (record.tp_route == ROUTE_ENGINE_FAILURE),
                    f"word {word.seq}: engine {item['engine']} handed over {item['handed']}, record route "
                    f"{record.tp_route}")
        bench.check(total <= limit, f"word {word.seq}: max L {fields.max_list}, selection result after {total} "
                    f"cycles, over {limit}")
    dut._log.info("%s worst cycles to the selection result by max list size %s", label, worst)
    return worst
