#!/usr/bin/env python3
"""Rescue measurement of the soft pass on shortened RS(40,32) over BPSK/AWGN, with or without lock-loss bursts."""

import argparse
import sys
import time
from pathlib import Path

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import hard as hard_decoder  # noqa: E402
from model.profiles import CompiledProfile, ProfileFields  # noqa: E402
from model.soft_pass import LLR_LSB_NATS, soft_decode  # noqa: E402

POLY = 0x11D
FCR = 1
N = 40
K = 32
BUDGET = 640
EBN0_DB = 6.2
SEED = 2024

# Lock-loss bursts on an ERASE_EN profile, drawn from their own seed so the
# AWGN words stay those of the plain run
DEPTH = 8
ERASE_MAX = N - K - 2
SCREEN_THR = 0x18
LOCK_SEED = SEED + 1
LOCK_SHARE = 0.25
LOCK_LONGEST = 64


def reference_code(poly=POLY, fcr=FCR, n=N, k=K, compile=None):
    """galois codec of the mother code; shortened words go through it as they are.

    ``compile`` is galois's mode for the field, its default when None.
    """
    gf = galois.GF(2**8, irreducible_poly=poly, compile=compile)
    return galois.ReedSolomon(255, 255 - (n - k), c=fcr, field=gf, alpha=gf(2)), gf


def quantize(llr_nats):
    """6-bit LLR at LLR_LSB_NATS per LSB, nearest with halves away from zero."""
    scaled = np.asarray(llr_nats) / LLR_LSB_NATS
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -32, 31).astype(np.int64)


def channel(codewords, ebn0_db, rng, n=N, k=K):
    """BPSK (bit 0 -> +1) over AWGN; returns quantized LLRs of shape (words, n, 8)."""
    bits = (np.asarray(codewords, dtype=np.int64)[..., None] >> np.arange(8)) & 1
    sigma2 = 1.0 / (2.0 * (k / n) * 10 ** (ebn0_db / 10))
    received = 1.0 - 2.0 * bits + rng.normal(0.0, np.sqrt(sigma2), bits.shape)
    return quantize(2.0 * received / sigma2)


def hard_symbols(llr):
    return ((llr < 0).astype(np.int64) << np.arange(8)).sum(axis=-1)


def make_words(words, ebn0_db, seed, n=N, k=K, compile=None):
    rng = np.random.default_rng(seed)
    rs, gf = reference_code(n=n, k=k, compile=compile)
    messages = gf(rng.integers(0, 256, (words, k)))
    codewords = np.asarray(rs.encode(messages), dtype=np.int64)
    llr = channel(codewords, ebn0_db, rng, n=n, k=k)
    return rs, gf, codewords, llr


def hard_failures(rs, gf, codewords, llr):
    """Indices of words that the reference hard decoder does not return correctly."""
    hard = hard_symbols(llr)
    decoded = np.asarray(rs.decode(gf(hard)), dtype=np.int64)
    k = decoded.shape[1]
    return np.nonzero(np.any(decoded != codewords[:, :k], axis=1))[0]


def lock_loss(frames, seed=LOCK_SEED, depth=DEPTH, n=N):
    """Flagged beats of each frame and the LLRs the demodulator sends on them.

    Every frame makes the same draws whether it is hit or not, so its burst
    does not depend on the frames before it. A hit frame loses lock from a
    uniform start beat for 1 to LOCK_LONGEST beats, clipped at the frame's
    end. Over the interleave a burst of B beats gives each word B // depth or
    B // depth + 1 erasures, so bursts over depth * ERASE_MAX beats put some
    words over the limit.
    """
    rng = np.random.default_rng(seed)
    flagged, garbage = [], []
    for _ in range(frames):
        hit = rng.random() < LOCK_SHARE
        start = int(rng.integers(0, depth * n))
        length = int(rng.integers(1, LOCK_LONGEST + 1))
        garbage.append(rng.integers(-32, 32, (depth * n, 8)))
        flagged.append(sorted(range(start, min(start + length, depth * n))) if hit else [])
    return flagged, garbage


def make_lock_loss_words(words, ebn0_db, seed, lock_seed=LOCK_SEED, depth=DEPTH, n=N, k=K, compile=None):
    """The words of make_words with lock-loss bursts: LLRs as sent, flagged beats per frame, erased mask."""
    frames = -(-words // depth)
    rs, gf, codewords, llr = make_words(frames * depth, ebn0_db, seed, n=n, k=k, compile=compile)
    flagged, garbage = lock_loss(frames, lock_seed, depth, n)
    sent = llr.copy()
    erased = np.zeros((frames * depth, n), dtype=bool)
    for frame, beats in enumerate(flagged):
        for beat in beats:
            word = frame * depth + beat % depth
            sent[word, beat // depth] = garbage[frame][beat]
            erased[word, beat // depth] = True
    return rs, gf, codewords, sent, flagged, erased


def rescue_profile(erase_en, max_list=4, budget=BUDGET, stop_rule=0, erase_max=ERASE_MAX):
    return ProfileFields(poly=POLY & 0xFF, fcr=FCR, n=N, k=K, depth=DEPTH, budget=budget, max_list=max_list,
                         stop_rule=stop_rule, erase_en=int(erase_en), erase_max=erase_max if erase_en else 0)


def hard_outcomes(profile, codewords, llr):
    """Per word: the model's hard result and whether it is OK with the codeword sent."""
    results, correct = [], []
    for word, codeword in zip(llr, codewords):
        hard = hard_decoder.hard_decisions(word)
        erased = hard_decoder.erased_positions(word, profile.erase_en)
        result = hard_decoder.decode(profile, hard, hard_decoder.reliabilities(word), SCREEN_THR, erased,
                                     profile.erase_max if profile.erase_en else None)
        results.append(result)
        correct.append(result.status == hard_decoder.STATUS_OK and list(result.word) == list(codeword))
    return results, np.array(correct)


def measure_lock_loss(words=4000, ebn0_db=EBN0_DB, seed=SEED, lock_seed=LOCK_SEED, erase_max=ERASE_MAX, soft=True):
    """Hard decoding of the flagged stream with ERASE_EN on and off, and the soft pass on the escalations."""
    rs, gf, codewords, sent, flagged, erased = make_lock_loss_words(words, ebn0_db, seed, lock_seed)
    stored = np.where(erased[..., None], 0, sent)
    with_flags = CompiledProfile(rescue_profile(True, erase_max=erase_max))
    without = CompiledProfile(rescue_profile(False))
    results_on, correct_on = hard_outcomes(with_flags, codewords, stored)
    results_off, correct_off = hard_outcomes(without, codewords, sent)
    counts = erased.sum(axis=1)
    limit = counts > erase_max
    escalated = [i for i, r in enumerate(results_on) if r.escalation]
    report = {
        "words": len(codewords), "frames_hit": sum(1 for beats in flagged if beats),
        "frames": len(flagged), "words_erased": int((counts >= 1).sum()),
        "within_limit": int(((counts >= 1) & ~limit).sum()), "over_limit": int(limit.sum()),
        "hard_on": int(correct_on.sum()), "hard_off": int(correct_off.sum()),
        "gained": [int(i) for i in np.flatnonzero(correct_on & ~correct_off)],
        "lost": [int(i) for i in np.flatnonzero(correct_off & ~correct_on)],
        "escalated": escalated, "erase_limit": int(sum(r.erase_limit for r in results_on)),
        "erase_max": erase_max,
        "wrong_on": [int(i) for i, r in enumerate(results_on)
                     if r.status == hard_decoder.STATUS_OK and not correct_on[i]],
        "wrong_off": [int(i) for i, r in enumerate(results_off)
                      if r.status == hard_decoder.STATUS_OK and not correct_off[i]],
    }
    if soft:
        prof = dict(poly=POLY, fcr=FCR, n=N, k=K, budget=BUDGET, max_list=4, stop_rule="A", erase_en=True)
        rescued = wrong = 0
        for index in escalated:
            result = soft_decode(stored[index], prof)
            if result.status != "FAILED":
                if np.array_equal(result.word, codewords[index]):
                    rescued += 1
                else:
                    wrong += 1
        report["soft"] = {"rescued": rescued, "wrong": wrong}
    return report


def print_lock_loss(report, ebn0_db, seed, lock_seed):
    words = report["words"]
    print(f"RS({N},{K}) poly 0x{POLY:X} fcr {FCR}, Eb/N0 {ebn0_db} dB, seed {seed}, lock-loss seed {lock_seed}, "
          f"ERASE_MAX {report['erase_max']}, SCREEN_THR {SCREEN_THR:#x}")
    print(f"lock losses: {report['frames_hit']} of {report['frames']} frames, {report['words_erased']} words "
          f"erased ({report['within_limit']} within ERASE_MAX, {report['over_limit']} over)")
    print(f"hard path correct: {report['hard_on']} of {words} with the flags, {report['hard_off']} without")
    print(f"hard path OK with a wrong word: {len(report['wrong_on'])} with the flags, "
          f"{len(report['wrong_off'])} without")
    print(f"decoded with the flags and not without: {len(report['gained'])} words; "
          f"without the flags and not with: {len(report['lost'])} words")
    print(f"with the flags: {len(report['escalated'])} escalations, {report['erase_limit']} over ERASE_MAX")
    if "soft" in report:
        soft = report["soft"]
        print(f"soft pass at list size 4 on the escalations: rescued {soft['rescued']}, wrong {soft['wrong']}")


def measure(words=4000, ebn0_db=EBN0_DB, seed=SEED, max_lists=(1, 4), stop_rule="A",
            budget=BUDGET):
    rs, gf, codewords, llr = make_words(words, ebn0_db, seed)
    failed = hard_failures(rs, gf, codewords, llr)
    report = {"words": words, "hard_failures": len(failed), "by_list": {}}
    for max_list in max_lists:
        prof = dict(poly=POLY, fcr=FCR, n=N, k=K, budget=budget, max_list=max_list,
                    stop_rule=stop_rule)
        rescued = wrong = failed_soft = passes = reused = 0
        list_sizes = []
        for index in failed:
            result = soft_decode(llr[index], prof)
            passes += result.passes
            reused += sum(1 for entry in result.trace if entry.reused)
            list_sizes.append(result.list_size)
            if result.status == "FAILED":
                failed_soft += 1
            elif np.array_equal(result.word, codewords[index]):
                rescued += 1
            else:
                wrong += 1
        report["by_list"][max_list] = {
            "rescued": rescued, "wrong": wrong, "failed": failed_soft,
            "passes": passes, "reused": reused,
            "mean_list": float(np.mean(list_sizes)) if list_sizes else 0.0,
        }
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--words", type=int, default=4000)
    parser.add_argument("--ebn0", type=float, default=EBN0_DB)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--budget", type=int, default=BUDGET)
    parser.add_argument("--rule", choices=("A", "B"), default="A")
    parser.add_argument("--lock-loss", action="store_true", help="lock-loss bursts on an ERASE_EN profile")
    parser.add_argument("--lock-seed", type=int, default=LOCK_SEED)
    parser.add_argument("--erase-max", type=int, default=ERASE_MAX, choices=range(N - K - 1))
    args = parser.parse_args()

    start = time.time()
    if args.lock_loss:
        report = measure_lock_loss(args.words, args.ebn0, args.seed, args.lock_seed, args.erase_max)
        print_lock_loss(report, args.ebn0, args.seed, args.lock_seed)
        print(f"elapsed {time.time() - start:.0f} s")
        return
    report = measure(args.words, args.ebn0, args.seed, stop_rule=args.rule, budget=args.budget)
    failures = report["hard_failures"]
    print(f"RS({N},{K}) poly 0x{POLY:X} fcr {FCR}, Eb/N0 {args.ebn0} dB, seed {args.seed}, "
          f"budget {args.budget}, rule {args.rule}, LLR LSB {LLR_LSB_NATS} nat")
    print(f"hard failures: {failures} of {report['words']} "
          f"({100.0 * failures / report['words']:.2f} %)")
    for max_list, row in report["by_list"].items():
        share = row["rescued"] / failures if failures else 0.0
        print(f"max list {max_list}: rescued {row['rescued']} ({100.0 * share:.1f} %), "
              f"wrong {row['wrong']}, failed {row['failed']}, passes run {row['passes']}, "
              f"passes reused {row['reused']}, mean list size {row['mean_list']:.2f}")
    print(f"elapsed {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
