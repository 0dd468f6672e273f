"""Copies of frames for the combining tests, and the bench's clock for the model's residency timeout."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import channel
from model.top_model import frame_beats

from codes import encode
from tb import COMB_TIMEOUT, random_message


class CombineClock:
    """Gives the model the bench's cycle count, so that combining slots time out in the model too.

    Each accepted beat is stamped before the model takes it, and every cycle
    without a beat advances the model, which releases a slot past its limit
    even when no frame follows it.
    """

    def __init__(self, bench, margin=None):
        self.bench = bench
        self.margin = margin
        bench.monitor.on_soft_beat.insert(0, self._beat)
        self.task = cocotb.start_soon(self._run())

    def _beat(self, beat, cycle):
        self.bench.model.advance(cycle)

    async def _run(self):
        bench = self.bench
        while True:
            await RisingEdge(bench.dut.clk)
            if not bench.in_reset:
                if self.margin is not None:
                    bench.model.combining.margin = self.margin
                bench.model.advance(bench.cycle)

    def check_separated(self):
        ambiguous = self.bench.model.combining.ambiguous
        self.bench.check(not ambiguous, f"timeouts within {self.bench.model.combining.margin} cycles of a "
                         f"judged frame, order undefined (tag, copy, cycle, deadline): {ambiguous[:4]}")


async def set_comb_timeout(bench, cycles):
    await bench.write(COMB_TIMEOUT, cycles)
    bench.model.combining.timeout = cycles & 0xFFFFFF


def copy_beats(llrs, tag, copy, last_copy, profile, cut=None):
    """Beats of one copy, cut short to ``cut`` beats with tlast on the last one when given."""
    beats = frame_beats(llrs, tag=tag, profile=profile, copy=copy, last_copy=last_copy)
    if cut is not None:
        beats = beats[:cut]
        beats[-1] = (beats[-1][0], beats[-1][1], True)
    return beats


def random_codewords(rng, fields):
    return [encode(fields, random_message(rng, fields.k)) for _ in range(fields.depth)]


def planted_copy(rng, fields, codewords, errors=None, strong=20):
    """One copy of the codewords with its own weak symbol errors, at most t/2 per codeword by default."""
    generator = np.random.default_rng(rng.randrange(1 << 30))
    t = (fields.n - fields.k) // 2
    llrs = []
    for codeword in codewords:
        count = rng.randint(0, t // 2) if errors is None else errors
        positions = generator.choice(fields.n, count, replace=False) if count else []
        llrs.append(channel.plant_errors(channel.clean_llrs(codeword, strong), codeword, positions, generator,
                                         magnitude=2))
    return llrs


def noisy_copy(rng, codewords, sigma):
    generator = np.random.default_rng(rng.randrange(1 << 30))
    return [channel.awgn_llrs(codeword, sigma, generator) for codeword in codewords]
