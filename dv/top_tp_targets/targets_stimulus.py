"""Escalating words for the earlier targets with TP_ETA set, each checked against the models before it is sent."""

import sys
from pathlib import Path

DV_DIR = Path(__file__).resolve().parents[1]
for _folder in (DV_DIR / "top", DV_DIR / "top_tp", DV_DIR / "top_erase", DV_DIR / "top_soft"):
    if str(_folder) not in sys.path:
        sys.path.insert(0, str(_folder))

import numpy as np  # noqa: E402

from model import channel  # noqa: E402
from model import hard as hard_decoder  # noqa: E402
from model.profiles import CompiledProfile  # noqa: E402
from model.soft_pass import soft_decode_memo  # noqa: E402
from model.test_pattern import OUTCOME_NO_PATTERN, OUTCOME_OK, tp_decode  # noqa: E402

from codes import encode  # noqa: E402

SCREEN = 0x18
STRONG = 20
WEAK = 3
DRAWS = 40

# What happens to an escalated word on a profile with MAX_LIST >= 1 and TP_ETA set
ENGINE_OK = "engine OK"
HANDOVER_OK = "hand-over, fallback OK"
HANDOVER_FAILED = "hand-over, fallback FAILED"
KINDS = (ENGINE_OK, HANDOVER_OK, HANDOVER_FAILED)


def soft_profile(fields):
    return {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k, "budget": fields.budget,
            "max_list": fields.max_list, "stop_rule": "B" if fields.stop_rule else "A",
            "erase_en": bool(fields.erase_en)}


def erased_positions(llrs):
    return [int(s) for s in np.flatnonzero(~np.asarray(llrs).any(axis=1))]


def kind_of(fields, llrs, erased=()):
    """The kind of an escalated word as the models decode it, None when the hard path ends it OK.

    ``llrs`` are the sums the block decodes, so an erased position has zero sums.
    """
    profile = CompiledProfile(fields)
    hard = hard_decoder.decode(profile, [int(v) for v in hard_decoder.hard_decisions(llrs)],
                               [int(v) for v in hard_decoder.reliabilities(llrs)], SCREEN,
                               erased=list(erased) if fields.erase_en else ())
    if hard.status == hard_decoder.STATUS_OK:
        return None
    soft = soft_decode_memo(llrs, soft_profile(fields), hard.syndromes)
    if soft.status == "OK":
        return ENGINE_OK
    outcome = tp_decode(profile, llrs, fields.tp_eta, SCREEN).outcome
    return {OUTCOME_OK: HANDOVER_OK, OUTCOME_NO_PATTERN: HANDOVER_FAILED}.get(outcome)


def single_bit(llrs, sent, position, rng, magnitude=STRONG):
    """Symbol ``position`` wrong in one bit only, whose LLR is the word's weakest (magnitude 1)."""
    bit = int(rng.integers(0, 8))
    wrong = int(sent[position]) ^ (1 << bit)
    llrs[position] = np.where(channel.symbol_bits([wrong])[0] == 1, -magnitude, magnitude)
    llrs[position][bit] = -1 if wrong >> bit & 1 else 1


def escalating_word(fields, rng, kind):
    """LLRs of an RS word without erasures that escalates and ends as ``kind``.

    The engine at list size 1 rescues t + 1 weak errors. It fails on t
    reliable errors beside one symbol wrong in its weakest bit, which the
    fallback's first test position repairs, and on t + 1 reliable errors
    beside it, which no pattern decodes.
    """
    t = (fields.n - fields.k) // 2
    for _ in range(DRAWS):
        sent = np.asarray(encode(fields, [int(v) for v in rng.integers(0, 256, fields.k)]), dtype=np.int64)
        llrs = channel.clean_llrs(sent, STRONG)
        if kind == ENGINE_OK:
            positions = rng.choice(fields.n, t + 1, replace=False)
            llrs = channel.plant_errors(llrs, sent, positions, rng, magnitude=WEAK)
        else:
            reliable = t if kind == HANDOVER_OK else t + 1
            positions = [int(p) for p in rng.choice(fields.n, reliable + 1, replace=False)]
            llrs = channel.plant_errors(llrs, sent, positions[1:], rng, magnitude=STRONG)
            single_bit(llrs, sent, positions[0], rng)
        if kind_of(fields, llrs) == kind:
            return llrs
    raise RuntimeError(f"no {kind} word in {DRAWS} draws")


def plan_kinds(flags, cycle=(HANDOVER_OK, ENGINE_OK, HANDOVER_FAILED)):
    """Kind of every word of a plan: None for the words that stay on the hard path, ``cycle`` repeated over the
    escalating ones."""
    kinds, count = [], 0
    for flag in flags:
        if flag:
            kinds.append(cycle[count % len(cycle)])
            count += 1
        else:
            kinds.append(None)
    return kinds


def plant_kind(plan, cw, kind, reach, rng):
    """Errors in codeword ``cw`` of an erasure FramePlan so that it escalates and ends as ``kind``.

    The clean symbols are at magnitude 31, above SCREEN_THR, so a
    miscorrection is screened and escalates as well. ``reach`` is the number
    of errors the hard decoder corrects beside the word's erasures.
    """
    fields = plan.fields
    erased = plan.erased_symbols(cw)
    saved = plan.llrs[cw].copy(), list(plan.errors[cw])
    for _ in range(DRAWS):
        plan.llrs[cw], plan.errors[cw] = saved[0].copy(), list(saved[1])
        plan.llrs[cw] = channel.clean_llrs(plan.codewords[cw], 31)
        plan.erase_symbols(cw, erased)
        if kind == ENGINE_OK:
            plan.plant(cw, reach + 1)
        else:
            plan.plant(cw, reach if kind == HANDOVER_OK else reach + 1, magnitude=31)
            position = plan.plant(cw, 1)[0]
            single_bit(plan.llrs[cw], plan.codewords[cw], position, rng, magnitude=31)
        sums = plan.llrs[cw].copy()
        sums[erased] = 0
        if kind_of(fields, sums, erased) == kind:
            return
    raise RuntimeError(f"no {kind} word with {len(erased)} erasures in {DRAWS} draws")
