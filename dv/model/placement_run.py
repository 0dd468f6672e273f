#!/usr/bin/env python3
"""Randomly placed escalations at line rate, RS(255,223) at depth 8: how often entry would stall."""

import argparse
import heapq
import random
from collections import deque
from dataclasses import dataclass

# Engine time per escalated word, start handshake to done handshake, at RS(255,223),
# list size 1 and cost 256, as logged by the engine suite
# (make test SUITE=engine TESTS=test_rs255_list1_occupancy, 12 words)
MEASURED_ENGINE_CYCLES = (3837, 3806, 3818, 2806, 2809, 2821, 2808, 3814, 3782, 3837, 3808, 3811)

WORD_CYCLES = 255
ENGINES = 2
QUEUE_DEPTH = 8
ROB_ENTRIES = 64
RETENTION_SLOTS = 16

# Word entry to the end of its correction stream, where the word is final or
# escalates. Entry, syndromes, key equation, Chien search and the correction
# stream come to about 600 cycles at RS(255,223); the result barely moves with it.
HARD_CYCLES = 600
# scheduler: accept to start, done to result (doc/design.rst, Scheduler latencies)
DISPATCH_CYCLES = 1
RESULT_CYCLES = 2


@dataclass
class Outcome:
    escalations: int = 0
    queue_filled: bool = False
    request_held: bool = False
    rob_stall: bool = False
    retention_stall: bool = False

    @property
    def entry_stall(self):
        return self.request_held or self.rob_stall or self.retention_stall


def trial(words, probability, engine_cycles, rng, hard_cycles=HARD_CYCLES):
    """One run of ``words`` words entering every WORD_CYCLES cycles, each escalating with
    ``probability``; stops at the first stall, since the timing after it no longer holds."""
    outcome = Outcome()
    engines = [0] * ENGINES
    waiting = deque()          # dispatch times of words accepted and not yet started
    held = []                  # heap of the cycles at which retention slots come free
    issued = []                # cycle each word's record can go out, in sequence order
    for word in range(words):
        entry = word * WORD_CYCLES

        # entry needs a reorder buffer entry and a retention slot
        if word >= ROB_ENTRIES and issued[word - ROB_ENTRIES] > entry:
            outcome.rob_stall = True
        while held and held[0] <= entry:
            heapq.heappop(held)
        if len(held) >= RETENTION_SLOTS:
            outcome.retention_stall = True
        if outcome.entry_stall:
            break

        request = entry + hard_cycles
        if rng.random() < probability:
            outcome.escalations += 1
            while waiting and waiting[0] <= request:
                waiting.popleft()
            if len(waiting) >= QUEUE_DEPTH:
                outcome.request_held = True
                break
            engine = min(range(ENGINES), key=lambda index: engines[index])
            start = max(request + DISPATCH_CYCLES, engines[engine])
            engines[engine] = start + rng.choice(engine_cycles)
            waiting.append(start)
            if len(waiting) >= QUEUE_DEPTH:
                outcome.queue_filled = True
            done = engines[engine] + RESULT_CYCLES
        else:
            done = request
        heapq.heappush(held, done)
        issued.append(max(done, issued[-1] if issued else 0))
    return outcome


def run(trials, words, probability, engine_cycles, seed, hard_cycles=HARD_CYCLES):
    rng = random.Random(seed)
    outcomes = [trial(words, probability, engine_cycles, rng, hard_cycles) for _ in range(trials)]
    return {
        "escalations": sum(o.escalations for o in outcomes) / trials,
        "queue_filled": sum(o.queue_filled or o.request_held for o in outcomes),
        "request_held": sum(o.request_held for o in outcomes),
        "rob_stall": sum(o.rob_stall for o in outcomes),
        "retention_stall": sum(o.retention_stall for o in outcomes),
        "either": sum(o.queue_filled or o.entry_stall for o in outcomes),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--words", type=int, nargs="+", default=[64, 1024, 4096],
                        help="words per trial, one run per value")
    parser.add_argument("--probability", type=float, default=1 / 16)
    parser.add_argument("--seed", type=int, default=12)
    parser.add_argument("--hard-cycles", type=int, default=HARD_CYCLES)
    args = parser.parse_args()

    cases = [
        ("engine times measured on the RTL", MEASURED_ENGINE_CYCLES),
        (f"every word at the longest measured time ({max(MEASURED_ENGINE_CYCLES)})",
         (max(MEASURED_ENGINE_CYCLES),)),
        ("every word at 4,000 cycles", (4000,)),
    ]
    print(f"RS(255,223) depth 8, a word every {WORD_CYCLES} cycles, {ENGINES} engines, queue {QUEUE_DEPTH}, "
          f"reorder buffer {ROB_ENTRIES}, retention {RETENTION_SLOTS}, escalation probability "
          f"{args.probability:.4f}, {args.trials} trials, seed {args.seed}, hard path {args.hard_cycles} cycles")
    print("engine times measured: " + ", ".join(str(c) for c in MEASURED_ENGINE_CYCLES))
    for name, cycles in cases:
        for words in args.words:
            result = run(args.trials, words, args.probability, cycles, args.seed, args.hard_cycles)
            print(f"{name}, {words} words: queue filled or entry stalled in {result['either']} of {args.trials} "
                  f"({100.0 * result['either'] / args.trials:.1f}%); queue filled {result['queue_filled']}, "
                  f"request held at a full queue {result['request_held']}, reorder buffer stall "
                  f"{result['rob_stall']}, retention stall {result['retention_stall']}; "
                  f"mean escalations {result['escalations']:.1f}")


if __name__ == "__main__":
    main()
