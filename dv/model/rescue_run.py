#!/usr/bin/env python3
"""Rescue measurement of the soft pass on shortened RS(40,32) over BPSK/AWGN."""

import argparse
import sys
import time
from pathlib import Path

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.soft_pass import LLR_LSB_NATS, soft_decode  # noqa: E402

POLY = 0x11D
FCR = 1
N = 40
K = 32
BUDGET = 640
EBN0_DB = 6.2
SEED = 2024


def reference_code(poly=POLY, fcr=FCR, n=N, k=K):
    """galois codec of the mother code; shortened words go through it as they are."""
    gf = galois.GF(2**8, irreducible_poly=poly)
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


def make_words(words, ebn0_db, seed, n=N, k=K):
    rng = np.random.default_rng(seed)
    rs, gf = reference_code(n=n, k=k)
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
    args = parser.parse_args()

    start = time.time()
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
