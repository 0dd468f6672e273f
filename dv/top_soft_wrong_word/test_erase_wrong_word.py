"""X-1: words at ERASE_MAX and one over it with zero to two unflagged wrong symbols, never a wrong word OK."""

import sys
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_soft"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_erase"))

import soft_bench  # noqa: E402,F401  (puts dv/top on the path)
from erase_stimulus import late_lock_frame, released  # noqa: E402
from model.hard import PATH_HARD, STATUS_FAILED, STATUS_OK  # noqa: E402
from model.profiles import ProfileFields  # noqa: E402
from sizes import FULL  # noqa: E402
from soft_bench import start_soft_bench  # noqa: E402
from stimulus import reliability_metric  # noqa: E402
from tb import standard_setup  # noqa: E402

RULE_A = ProfileFields(poly=0x2B, fcr=5, n=40, k=32, depth=4, budget=640, max_list=4, stop_rule=0, overload=0,
                       erase_en=1, erase_max=6)
RULE_B = RULE_A.with_(stop_rule=1)
PROFILES = {2: RULE_A, 3: RULE_B}


async def run_wrong_words(dut, cases, repeats, chosen=None):
    """Every repeat is drawn, and only those in ``chosen`` are sent when it is given."""
    bench = await start_soft_bench(dut, soft_pause=0.1, stall=0.05)
    await standard_setup(bench, PROFILES)
    rng = np.random.default_rng(bench.rng.randrange(1 << 30))
    sent = []
    for number in range(repeats):
        for f, wrong in cases:
            index = 2 + number % 2
            fields = PROFILES[index]
            plan, _ = late_lock_frame(fields, rng, f, wrong, (20, 31)[number // 2 % 2])
            if chosen is not None and number not in chosen:
                continue
            plan.send(bench, tag=len(sent), index=index)
            sent += [(f, wrong, c, llrs) for c, llrs in zip(plan.codewords, plan.llrs)]
    await bench.drain(bound=40000)

    wrong_ok = []
    for word, (f, wrong, codeword, llrs) in zip(bench.model.words, sent):
        record = word.record
        bench.check(record.erased == f, f"stimulus: word {word.seq} erased {record.erased}, planned {f}")
        if word.profile.erase_en and f > word.profile.erase_max:
            bench.check((record.status, record.path, record.erase_limit) == (STATUS_FAILED, PATH_HARD, 1)
                        and not word.escalated, f"model: word {word.seq} over the limit: {record}")
        if record.status == STATUS_OK and released(word) != list(codeword):
            wrong_ok.append(word.seq)
            # no decoder can call a word wrong that is more reliable than the one sent
            bench.check(reliability_metric(word.llrs, released(word)) <= reliability_metric(word.llrs, codeword),
                        f"word {word.seq}: released a word less reliable than the one sent")
    summary = {}
    for word, (f, wrong, _, _) in zip(bench.model.words, sent):
        key = (f, wrong, word.record.status, word.record.path)
        summary[key] = summary.get(key, 0) + 1
    dut._log.info("ERASE_WRONG_WORD (f, wrong, status, path): count %s; wrong words released OK %s",
                  sorted(summary.items()), wrong_ok)
    bench.check(not wrong_ok, f"wrong words released OK: {wrong_ok}")
    await bench.finish()


@cocotb.test()
async def test_erase_wrong_word_within_limit(dut):
    """f = ERASE_MAX with zero and one unflagged wrong symbol, f = ERASE_MAX + 1 with zero to two."""
    top = RULE_A.erase_max
    await run_wrong_words(dut, [(top, 0), (top, 1), (top + 1, 0), (top + 1, 1), (top + 1, 2)], 4)


@cocotb.test()
async def test_erase_wrong_word_two_unflagged(dut):
    """f = ERASE_MAX with two unflagged wrong symbols: the informative positions have distance 3, so a
    codeword at distance 1 from the received word is often there (known issue when one is released)."""
    # CI sends repeats 0 (rule A, magnitude 20) and 7 (rule B, magnitude 31) of
    # the 12, which hold the two words that make regress sees released wrong
    await run_wrong_words(dut, [(RULE_A.erase_max, 2)], 12, chosen=None if FULL else (0, 7))
