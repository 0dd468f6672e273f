"""Combining store of the model: four slots of LLR sums, the released-tag table and the five judging rules."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .channel import unpack_beat
from .records import FLAG_COMBINED

SLOTS = 4
RELEASED_TAGS = 16
SUM_MIN = -128
SUM_MAX = 127
COMB_TIMEOUT_RESET = 0x10000

# Judging outcomes
SINGLE = "single"
OPENED = "opened"
ADDED = "added"
RELEASED = "released"
LATE = "late"
DUPLICATE = "duplicate"
MISMATCH = "mismatch"


def codeword_llrs(frame, depth, n):
    """Per codeword of a frame laid out as depth x n: (n x 8 LLRs, complete, last beat ordinal).

    Positions the frame did not supply hold zero LLRs.
    """
    received = min(len(frame.beats), depth * n)
    out = []
    for cw in range(depth):
        llrs = np.zeros((n, 8), dtype=np.int64)
        last_beat = -1
        for symbol in range(n):
            beat = symbol * depth + cw
            if beat < received:
                tdata, ordinal = frame.beats[beat]
                llrs[symbol] = unpack_beat(tdata)
                last_beat = ordinal
        out.append((llrs, received > depth * (n - 1) + cw, last_beat))
    return out


def same_snapshot(profile, other):
    """Both compiled from the same field values; a recommit with equal values keeps the snapshot."""
    return profile.fields == other.fields


def saturating_add(total, addend):
    return np.clip(np.asarray(total, dtype=np.int64) + np.asarray(addend, dtype=np.int64), SUM_MIN, SUM_MAX)


@dataclass
class Slot:
    tag: int
    first: object
    opened: object
    sums: list
    complete: list
    last_beat: list
    copies: set = field(default_factory=set)
    length_error: bool = False
    poisoned: set = field(default_factory=set)
    # per codeword, how many of the added copies carried ERASE at each symbol
    flagged: list = field(default_factory=list)

    @property
    def profile(self):
        return self.first.profile

    @property
    def count(self):
        return len(self.copies)


class CombiningStore:
    """Slots in the order they were opened, the last 16 released tags, and the residency timeout.

    Time is the caller's cycle count (``now``). The model opens a slot when copy 0
    closes, while the block opens it when copy 0 is read out of the frame buffer,
    so a timeout whose deadline falls within ``margin`` cycles of a judged frame
    has no defined order against it in the model. Such cases go to
    ``ambiguous`` and a test must keep that list empty.
    """

    def __init__(self):
        self.timeout = COMB_TIMEOUT_RESET
        self.margin = 1024
        self.reset()

    def reset(self):
        self.slots = []
        self.released = deque(maxlen=RELEASED_TAGS)
        self.ambiguous = []
        self.deadlines = []
        self.log = []

    def resident(self, tag):
        return next((slot for slot in self.slots if slot.tag == tag), None)

    # Time
    def deadline(self, slot):
        if not self.timeout or slot.opened is None:
            return None
        return slot.opened + self.timeout

    def expire(self, model, now):
        """Release every slot whose residency limit has passed by ``now``, in the order they were opened."""
        for slot in list(self.slots):
            deadline = self.deadline(slot)
            if deadline is not None and deadline <= now:
                self.deadlines.append(deadline)
                self._release(model, slot, "SLOTS_TIMEOUT")

    def _check_separation(self, now, frame):
        pending = [self.deadline(slot) for slot in self.slots]
        for deadline in self.deadlines + [d for d in pending if d is not None]:
            if abs(deadline - now) < self.margin:
                self.ambiguous.append((frame.tag, frame.copy, now, deadline))

    # Judging
    def judge(self, model, frame, length_error):
        """Apply rules 1 to 5 to a closed frame of a valid profile, returning the outcome."""
        now = model.now
        if now is not None:
            self.expire(model, now)
            self._check_separation(now, frame)
        outcome = self._judge(model, frame, length_error, now)
        self.log.append((frame.tag, frame.copy, frame.last_copy, outcome))
        return outcome

    def _judge(self, model, frame, length_error, now):
        tag, copy = frame.tag, frame.copy
        slot = self.resident(tag)

        # rule 1
        if slot is not None:
            if copy in slot.copies:
                return self._drop(model, "COPIES_DUPLICATE", DUPLICATE)
            if frame.profile.index != slot.profile.index or not same_snapshot(frame.profile, slot.profile):
                return self._drop(model, "COPIES_MISMATCH", MISMATCH)
            self._add(slot, frame, length_error)
            if frame.last_copy or copy == 3:
                self._release(model, slot, None)
                return RELEASED
            return ADDED

        # rule 2
        if copy != 0:
            return self._drop(model, "COPIES_LATE", LATE)

        # rule 3
        if frame.last_copy:
            model._release(frame, length_error)
            return SINGLE

        # rule 4
        if tag in self.released:
            return self._drop(model, "COPIES_LATE", LATE)

        # rule 5
        if len(self.slots) == SLOTS:
            self._release(model, self.slots[0], "SLOTS_EVICTED")
        profile = frame.profile
        slot = Slot(tag=tag, first=frame, opened=now,
                    sums=[np.zeros((profile.n, 8), dtype=np.int64) for _ in range(profile.depth)],
                    complete=[False] * profile.depth, last_beat=[-1] * profile.depth,
                    flagged=[np.zeros(profile.n, dtype=np.int64) for _ in range(profile.depth)])
        self._add(slot, frame, length_error)
        self.slots.append(slot)
        return OPENED

    def _drop(self, model, counter, outcome):
        from .top_model import IRQ_DROP
        model.stats[counter] += 1
        model.irq_status |= IRQ_DROP
        return outcome

    def _add(self, slot, frame, length_error):
        profile = slot.profile
        for cw, (llrs, complete, last_beat) in enumerate(codeword_llrs(frame, profile.depth, profile.n)):
            slot.sums[cw] = saturating_add(slot.sums[cw], llrs)
            slot.complete[cw] = slot.complete[cw] or complete
            slot.last_beat[cw] = max(slot.last_beat[cw], last_beat)
        for beat in frame.flagged:
            if beat < profile.depth * profile.n:
                slot.flagged[beat % profile.depth][beat // profile.depth] += 1
        slot.copies.add(frame.copy)
        slot.length_error = slot.length_error or length_error

    def _release(self, model, slot, counter):
        self.slots.remove(slot)
        self.released.append(slot.tag)
        if counter is not None:
            model.stats[counter] += 1
        for cw in range(slot.profile.depth):
            word = model._enter_word(slot.first, cw, slot.sums[cw], slot.complete[cw], slot.length_error,
                                     slot.last_beat[cw])
            word.record.copies = slot.count
            word.flagged_copies = slot.flagged[cw].copy()
            if slot.count >= 2:
                word.record.flags |= FLAG_COMBINED
            if cw in slot.poisoned:
                model.mark_poisoned(word)

    # Requests from tests and the flush
    def poison(self, tag, cw):
        """A read of codeword ``cw`` of the tag's resident slot ended poisoned."""
        slot = self.resident(tag)
        if slot is None:
            raise KeyError(f"tag {tag:#x} has no resident slot")
        slot.poisoned.add(cw)

    def release_all(self, model):
        """Every resident slot released as it stands, in the order opened, counted as neither eviction nor timeout."""
        for slot in list(self.slots):
            self._release(model, slot, None)
