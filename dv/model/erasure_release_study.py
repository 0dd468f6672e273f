#!/usr/bin/env python3
"""Release rules for erasure words near ERASE_MAX with unflagged garbage symbols, measured in the model.

Rule base is the specification, with the erasure guard. The others are the
release 1.3 rule without the guard and variants of it that were not adopted.
"""

import argparse
import functools
import multiprocessing
import sys
import time
from dataclasses import dataclass, replace
from pathlib import Path

import numpy as np

DV_DIR = Path(__file__).resolve().parents[1]
for folder in (DV_DIR, DV_DIR / "top_erase"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from model import channel  # noqa: E402
from model import hard as hard_decoder  # noqa: E402
from model import rescue_run  # noqa: E402
from model.profiles import CompiledProfile, ProfileFields  # noqa: E402
from model.soft_pass import reliability_metric, soft_decode  # noqa: E402
from model.top_model import TopModel, beat_index  # noqa: E402

from erase_stimulus import FramePlan, late_lock_frame, reach  # noqa: E402  (puts dv/top on the path)

RESET_SCREEN_THR = 0x18

# the late-lock words of dv/top_soft_wrong_word
SMALL = ProfileFields(poly=0x2B, fcr=5, n=40, k=32, depth=4, budget=640, max_list=4, stop_rule=0, overload=0,
                      erase_en=1, erase_max=6)
SMALL_RULES = {"A": SMALL, "B": SMALL.with_(stop_rule=1)}

# the line-rate frames of dv/top_erase
LINE = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, budget=256, max_list=1, stop_rule=0, overload=0,
                     erase_en=1, erase_max=30)
LINE_BURSTS = [(200, 240), (1000, 163), (64, 248), (800, 244), (1500, 80), (16, 201), (None, 0), (400, 240)]
ESCALATE_EVERY = 16


# Release rules

@dataclass(frozen=True)
class Rule:
    name: str
    screen: int = RESET_SCREEN_THR
    # the screen fires on any watched correction at or above the threshold when f >= n - k - 3
    any_screen: bool = False
    # threshold of that screen, SCREEN_THR when 0
    top_screen: int = 0
    # the specification's erasure guard in every decoder, as the model has it
    erasure_guard: bool = True
    # f >= n - k - gate_depth: a soft winner is released only when every disagreement has reliability < gate
    gate: int = 0
    gate_depth: int = 3
    text: str = ""


RULES = [
    Rule("base", text="specification with the erasure guard, SCREEN_THR at reset (0x18)"),
    Rule("r13", erasure_guard=False, text="release 1.3: no erasure guard, SCREEN_THR at reset"),
    Rule("A8", screen=8, erasure_guard=False, text="A: r13 with SCREEN_THR 8"),
    Rule("A16", screen=16, erasure_guard=False, text="A: r13 with SCREEN_THR 16"),
    Rule("Aany8", screen=8, any_screen=True, erasure_guard=False,
         text="A, any-correction screen at f >= n-k-3, SCREEN_THR 8"),
    Rule("Aany16", screen=16, any_screen=True, erasure_guard=False,
         text="A, any-correction screen at f >= n-k-3, SCREEN_THR 16"),
    Rule("C16", screen=16, any_screen=True, gate=16, erasure_guard=False,
         text="C: A16 and soft winner gated on reliability < 16 at f >= n-k-3"),
    Rule("C16top", screen=16, any_screen=True, gate=16, gate_depth=2, erasure_guard=False,
         text="C at f = n-k-2 only (soft gate), SCREEN_THR 16"),
    Rule("C8", screen=8, any_screen=True, gate=8, erasure_guard=False, text="C with threshold 8"),
    Rule("Cloc16", any_screen=True, top_screen=16, gate=16, erasure_guard=False,
         text="C with its own threshold 16 at f >= n-k-3 only, SCREEN_THR at reset elsewhere"),
]


NO_SCREEN = 129


def unscreened(profile, llrs, erasure_guard=True):
    """The model's hard result with the screen held off (no reliability reaches 129), and the reliabilities."""
    hard = hard_decoder.hard_decisions(llrs)
    reliability = hard_decoder.reliabilities(llrs)
    erased = hard_decoder.erased_positions(llrs, profile.erase_en)
    erase_max = profile.erase_max if profile.erase_en else None
    return (hard_decoder.decode(profile, hard, reliability, NO_SCREEN, erased, erase_max, erasure_guard),
            reliability)


def hard_outcome(rule, profile, llrs, base=None):
    """The hard result under ``rule``: the model's decoder and screen, then the rule's extra conditions.

    The screen is the decoder's last step, so it is applied here to the result ``base`` decoded without it,
    as decode() applies it.
    """
    result, reliability = base if base is not None else unscreened(profile, llrs, rule.erasure_guard)
    if result.status != hard_decoder.STATUS_OK:
        return result
    f = len(result.erased)
    watched = [s for s in result.error_positions if s not in set(result.erased)]
    fire = bool(watched) and all(int(reliability[s]) >= rule.screen for s in watched)
    if rule.any_screen and profile.erase_en and f >= profile.nk - 3:
        fire = any(int(reliability[s]) >= (rule.top_screen or rule.screen) for s in watched)
    if fire:
        return replace(result, status=hard_decoder.STATUS_FAILED, screened=True, escalates=True, corrected=0)
    return result


def soft_release(rule, profile, llrs, soft):
    """The soft outcome under ``rule`` as (status, word)."""
    if soft.status != "OK":
        return "FAILED", None
    word = np.asarray(soft.word, dtype=np.int64)
    informative = np.asarray(llrs).any(axis=1) if profile.erase_en else np.ones(profile.n, dtype=bool)
    f = profile.n - int(informative.sum())
    hard = hard_decoder.hard_decisions(llrs)
    differ = np.flatnonzero((word != hard) & informative)
    if rule.gate and f >= profile.nk - rule.gate_depth:
        reliability = hard_decoder.reliabilities(llrs)
        if any(int(reliability[s]) >= rule.gate for s in differ):
            return "FAILED", None
    return "OK", [int(v) for v in word]


@dataclass
class Outcome:
    status: str      # "OK" or "FAILED"
    path: str        # "hard" or "soft"
    correct: bool
    word: list = None
    escalated: bool = False


def evaluate(profile, llrs, codeword, soft_cache, rules=RULES, soft=True, checked=(RESET_SCREEN_THR,)):
    """Outcome of one word under every rule. ``soft_cache`` holds the one soft result the word has.

    A plain rule whose threshold is in ``checked`` is compared with the model's own decode() at that threshold.
    """
    outcomes = {}
    bases = {guard: unscreened(profile, llrs, guard) for guard in (True, False)}
    checked = {(guard, screen) for guard in (True, False) for screen in checked}
    for rule in rules:
        base = bases[rule.erasure_guard]
        result = hard_outcome(rule, profile, llrs, base)
        if (rule.erasure_guard, rule.screen) in checked and not rule.any_screen:
            direct = hard_decoder.decode(profile, hard_decoder.hard_decisions(llrs), base[1], rule.screen,
                                         base[0].erased, profile.erase_max if profile.erase_en else None,
                                         rule.erasure_guard)
            if (direct.status, direct.screened, direct.word) != (result.status, result.screened, result.word):
                raise AssertionError(f"rule {rule.name}: screen applied here differs from decode()")
            checked.discard((rule.erasure_guard, rule.screen))
        if result.status == hard_decoder.STATUS_OK:
            word = [int(v) for v in result.word]
            outcomes[rule.name] = Outcome("OK", "hard", word == list(codeword), word)
            continue
        # without the guard no word is stopped at f = n - k - 2, so escalation follows the decoder either way
        escalates = profile.max_list >= 1 and result.escalation
        if not escalates or not soft:
            outcomes[rule.name] = Outcome("FAILED", "hard", False, None, escalates)
            continue
        if rule.erasure_guard not in soft_cache:
            soft_cache[rule.erasure_guard] = soft_decode(
                llrs, dict(TopModel.soft_profile(None, profile), erasure_guard=rule.erasure_guard), result.syndromes)
        status, word = soft_release(rule, profile, llrs, soft_cache[rule.erasure_guard])
        outcomes[rule.name] = Outcome(status, "soft", status == "OK" and word == list(codeword), word, True)
    return outcomes


# Stimulus

def stored(plan, cw):
    """LLRs of codeword ``cw`` as ingest stores them on an ERASE_EN profile (flagged beats zeroed)."""
    llrs = np.array(plan.llrs[cw], dtype=np.int64)
    for symbol in plan.erased_symbols(cw):
        llrs[symbol] = 0
    return llrs


def late_lock_words(fields, rng, f, wrong, magnitude):
    """One frame of the wrong-word test's late lock. Returns (codeword, stored LLRs, garbage positions)
    per word."""
    plan, garbage = late_lock_frame(fields, rng, f, wrong, magnitude)
    return [(plan.codewords[cw], stored(plan, cw), garbage[cw]) for cw in range(fields.depth)]


def late_lock_job(args):
    """Words of one (f, wrong) set, frames numbered as the test numbers them (rule, then magnitude)."""
    f, wrong, first, count, seed = args
    rng = np.random.default_rng(seed)
    profiles = {name: CompiledProfile(fields) for name, fields in SMALL_RULES.items()}
    rows = []
    for number in range(first, first + count):
        rule = "AB"[number % 2]
        magnitude = (20, 31)[number // 2 % 2]
        profile = profiles[rule]
        for codeword, llrs, garbage in late_lock_words(SMALL_RULES[rule], rng, f, wrong, magnitude):
            if len(hard_decoder.erased_positions(llrs, True)) != f:
                continue
            outcomes = evaluate(profile, llrs, codeword, {}, checked=(RESET_SCREEN_THR, 8, 16))
            rows.append(word_row(profile, llrs, codeword, garbage, outcomes, rule, magnitude))
    return rows


def word_row(profile, llrs, codeword, garbage, outcomes, rule, magnitude):
    hard = hard_decoder.hard_decisions(llrs)
    informative = llrs.any(axis=1)
    sent_metric = reliability_metric(llrs, codeword)
    wrong = {}
    for name, outcome in outcomes.items():
        if outcome.status != "OK" or outcome.correct:
            continue
        released = np.asarray(outcome.word)
        moved = [int(s) for s in np.flatnonzero((released != hard) & informative)]
        metric = reliability_metric(llrs, outcome.word)
        wrong[name] = {"moved": moved, "at_garbage": [s in garbage for s in moved], "metric": metric,
                       "magnitudes": [int(hard_decoder.reliabilities(llrs)[s]) for s in moved]}
    summary = {name: (o.status, o.path, o.correct) for name, o in outcomes.items()}
    garbage_reliability = [int(hard_decoder.reliabilities(llrs)[s]) for s in garbage]
    return {"rule": rule, "magnitude": magnitude, "summary": summary, "wrong": wrong, "sent_metric": sent_metric,
            "garbage_reliability": garbage_reliability}


@functools.lru_cache(maxsize=1)
def lock_loss_stream(words):
    _, _, codewords, sent, _, erased = rescue_run.make_lock_loss_words(words, rescue_run.EBN0_DB, rescue_run.SEED)
    return codewords, sent, erased


def lock_loss_job(args):
    """rescue_run's --lock-loss words first to first + count - 1, under every rule."""
    first, count, words = args
    codewords, sent, erased = lock_loss_stream(words)
    stored_llrs = np.where(erased[..., None], 0, sent)
    with_flags = CompiledProfile(rescue_run.rescue_profile(True))
    without = CompiledProfile(rescue_run.rescue_profile(False))
    plain = Rule("plain", screen=rescue_run.SCREEN_THR)
    rows = []
    for index in range(first, min(first + count, len(codewords))):
        codeword = [int(v) for v in codewords[index]]
        outcomes = evaluate(with_flags, stored_llrs[index], codeword, {})
        off = hard_outcome(plain, without, sent[index])
        off_correct = off.status == hard_decoder.STATUS_OK and [int(v) for v in off.word] == codeword
        rows.append({"summary": {name: (o.status, o.path, o.correct) for name, o in outcomes.items()},
                     "off_correct": off_correct, "f": int(erased[index].sum())})
    return rows


def line_rate_job(args):
    """Frames of test_erase_line_rate's line_rate_frames, hard path only."""
    frames, seed = args
    rng = np.random.default_rng(seed)
    profile = CompiledProfile(LINE)
    rows = []
    for number in range(frames):
        start, length = LINE_BURSTS[number % len(LINE_BURSTS)]
        plan = FramePlan(LINE, rng)
        if start is not None:
            plan.erase_burst(start, length)
        for cw in range(LINE.depth):
            f = len(plan.erased_symbols(cw))
            planned = (number * LINE.depth + cw) % ESCALATE_EVERY == ESCALATE_EVERY - 1
            if planned:
                plan.llrs[cw] = channel.clean_llrs(plan.codewords[cw], 31)
                erased = plan.erased_symbols(cw)
                if f == LINE.n - LINE.k - 2:
                    plan.flagged.discard(beat_index(LINE.depth, cw, erased.pop()))
                plan.erase_symbols(cw, erased)
                f = len(erased)
                plan.plant(cw, reach(LINE, f) + 1)
            else:
                plan.plant(cw, int(rng.integers(0, reach(LINE, f) + 1)))
            outcomes = evaluate(profile, stored(plan, cw), plan.codewords[cw], {}, soft=False)
            rows.append({"f": f, "planned": planned, "errors": len(plan.errors[cw]),
                         "summary": {name: (o.status, o.escalated, o.correct) for name, o in outcomes.items()}})
    return rows


# Tables

def late_lock_table(title, rows, detail=False):
    print(f"\n{title} ({len(rows)} words)")
    print(f"  {'rule':8} {'OK-correct':>10} {'FAILED':>7} {'wrong OK hard':>14} {'wrong OK soft':>14} "
          f"{'less reliable':>14}")
    for rule in RULES:
        correct = sum(1 for r in rows if r["summary"][rule.name][2])
        failed = sum(1 for r in rows if r["summary"][rule.name][0] == "FAILED")
        wrong_hard = sum(1 for r in rows if rule.name in r["wrong"] and r["summary"][rule.name][1] == "hard")
        wrong_soft = sum(1 for r in rows if rule.name in r["wrong"] and r["summary"][rule.name][1] == "soft")
        worse = sum(1 for r in rows if rule.name in r["wrong"] and r["wrong"][rule.name]["metric"] > r["sent_metric"])
        print(f"  {rule.name:8} {correct:10} {failed:7} {wrong_hard:14} {wrong_soft:14} {worse:14}")
    if detail:
        shown = {}
        for rule in RULES:
            classes = {}
            for r in rows:
                w = r["wrong"].get(rule.name)
                if w is None:
                    continue
                where = "+".join(sorted({"garbage" if g else "clean" for g in w["at_garbage"]})) or "none"
                likely = ("more likely than" if w["metric"] < r["sent_metric"] else
                          "as likely as" if w["metric"] == r["sent_metric"] else "less likely than")
                key = (r["summary"][rule.name][1], len(w["moved"]), where, likely, r["rule"], r["magnitude"])
                classes[key] = classes.get(key, 0) + 1
            if not classes:
                continue
            lines = sorted(classes.items())
            if repr(lines) in shown:
                print(f"  wrong releases under {rule.name}: as under {shown[repr(lines)]}")
                continue
            shown[repr(lines)] = rule.name
            print(f"  wrong releases under {rule.name}:")
            for (path, moved, where, likely, stop, magnitude), count in lines:
                print(f"    {count:4} path {path}, {moved} moved symbol(s) at {where}, {likely} sent, "
                      f"rule {stop}, magnitude {magnitude}")
    lost = {}
    for rule in RULES:
        for r in rows:
            if r["summary"]["base"][2] and not r["summary"][rule.name][2]:
                worst = max(r["garbage_reliability"], default=0)
                bucket = "<8" if worst < 8 else "8-15" if worst < 16 else "16-23" if worst < 24 else ">=24"
                key = (rule.name, r["summary"][rule.name][0], r["summary"][rule.name][1], bucket)
                lost[key] = lost.get(key, 0) + 1
    for (name, status, path, bucket), count in sorted(lost.items()):
        print(f"  correct under base, {status} under {name} (path {path}): {count}, highest garbage "
              f"reliability {bucket}")


def lock_loss_table(rows, seconds):
    print(f"\nS3 lock-loss rescue stimulus of rescue_run --lock-loss, first {len(rows)} words "
          f"({sum(1 for r in rows if r['f'])} erased, {sum(1 for r in rows if r['f'] > rescue_run.ERASE_MAX)} "
          f"over ERASE_MAX), {seconds:.0f} s")
    off = sum(1 for r in rows if r["off_correct"])
    print(f"  hard path without the flags: {off} correct")
    print(f"  {'rule':8} {'OK-correct':>10} {'hard':>6} {'soft':>6} {'wrong hard':>11} {'wrong soft':>11} "
          f"{'gained':>7} {'lost':>5} {'escalated':>10}  f of the wrong words")
    for rule in RULES:
        summary = [r["summary"][rule.name] for r in rows]
        correct = sum(1 for s in summary if s[2])
        hard_ok = [s[0] == "OK" and s[1] == "hard" and s[2] for s in summary]
        soft_ok = sum(1 for s in summary if s[1] == "soft" and s[2])
        wrong_hard = sum(1 for s in summary if s[0] == "OK" and s[1] == "hard" and not s[2])
        wrong_soft = sum(1 for s in summary if s[0] == "OK" and s[1] == "soft" and not s[2])
        wrong_f = sorted(r["f"] for s, r in zip(summary, rows) if s[0] == "OK" and not s[2])
        gained = sum(1 for h, r in zip(hard_ok, rows) if h and not r["off_correct"])
        lost = sum(1 for h, r in zip(hard_ok, rows) if r["off_correct"] and not h)
        escalated = sum(1 for s in summary if s[1] == "soft")
        print(f"  {rule.name:8} {correct:10} {sum(hard_ok):6} {soft_ok:6} {wrong_hard:11} {wrong_soft:11} "
              f"{gained:7} {lost:5} {escalated:10}  {wrong_f}")


def line_rate_table(rows):
    print(f"\nS4 line-rate frames of dv/top_erase, RS(255,223) depth 8 ERASE_MAX 30, {len(rows)} words "
          f"({sum(r['planned'] for r in rows)} planned out of reach, {sum(r['f'] > 30 for r in rows)} over "
          f"ERASE_MAX, {sum(r['f'] == 30 for r in rows)} at it), hard path only")
    print(f"  {'rule':8} {'escalate':>9} {'fraction':>9} {'unplanned':>10} {'hard OK':>8} {'wrong OK':>9}")
    for rule in RULES:
        summary = [r["summary"][rule.name] for r in rows]
        escalated = sum(1 for s in summary if s[1])
        unplanned = sum(1 for s, r in zip(summary, rows) if s[1] and not r["planned"])
        ok = sum(1 for s in summary if s[0] == "OK" and s[2])
        wrong = sum(1 for s in summary if s[0] == "OK" and not s[2])
        print(f"  {rule.name:8} {escalated:9} {escalated / len(rows):9.4f} {unplanned:10} {ok:8} {wrong:9}")
    unplanned = {}
    for rule in RULES:
        for r in rows:
            if r["summary"][rule.name][1] and not r["planned"]:
                key = (rule.name, r["f"], r["errors"])
                unplanned[key] = unplanned.get(key, 0) + 1
    for (name, f, errors), count in sorted(unplanned.items()):
        print(f"    {name}: {count} unplanned escalations at f = {f} with {errors} planted error(s)")


def run(pool, job, tasks):
    rows = []
    for part in (pool.map(job, tasks) if pool is not None else map(job, tasks)):
        rows += part
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--s1", type=int, default=2000, help="S1 words")
    parser.add_argument("--s2", type=int, default=1000, help="S2 words per set")
    parser.add_argument("--s3", type=int, default=4000, help="S3 words, the first of rescue_run's stream")
    parser.add_argument("--s4", type=int, default=400, help="S4 frames")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sets", default="1234")
    args = parser.parse_args()

    pool = multiprocessing.Pool(args.jobs) if args.jobs > 1 else None
    chunk = 10
    top = SMALL.erase_max
    print("rules:")
    for rule in RULES:
        print(f"  {rule.name:8} {rule.text}")

    def frames_of(words, f, wrong, seed):
        frames = -(-words // SMALL.depth)
        return [(f, wrong, first, min(chunk, frames - first), seed * 1000 + first)
                for first in range(0, frames, chunk)]

    if "1" in args.sets:
        start = time.time()
        rows = run(pool, late_lock_job, frames_of(args.s1, top, 2, args.seed))
        late_lock_table(f"S1 f = ERASE_MAX = {top}, two unflagged garbage symbols, RS(40,32) rules A and B, "
                        f"magnitudes 20 and 31, {time.time() - start:.0f} s", rows, detail=True)
    if "2" in args.sets:
        for index, (f, wrong) in enumerate([(top, 0), (top, 1), (top - 1, 1), (top - 1, 2), (top - 2, 1),
                                            (top - 2, 2)]):
            start = time.time()
            rows = run(pool, late_lock_job, frames_of(args.s2, f, wrong, args.seed + 100 * (index + 1)))
            late_lock_table(f"S2 f = {f}, {wrong} unflagged, {time.time() - start:.0f} s", rows,
                            detail=any(r["wrong"] for r in rows) or wrong == 1 and f == top)
    if "3" in args.sets:
        start = time.time()
        step = 100
        rows = run(pool, lock_loss_job, [(first, step, args.s3) for first in range(0, args.s3, step)])
        lock_loss_table(rows, time.time() - start)
    if "4" in args.sets:
        frames = [(20, args.seed * 7919 + part) for part in range(max(1, args.s4 // 20))]
        rows = run(pool, line_rate_job, frames)
        line_rate_table(rows)
    if pool is not None:
        pool.close()


if __name__ == "__main__":
    main()
