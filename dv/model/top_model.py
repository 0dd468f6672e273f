"""Transaction-level model of the whole block: frames in, data slots, records, counters and interrupts out."""

from dataclasses import dataclass, field, fields as dataclass_fields, replace

import numpy as np

from . import extrinsic
from . import hard as hard_decoder
from . import test_pattern
from .combining import CombiningStore
from .channel import pack_beat, unpack_beat
from .hard import PATH_BYPASS, PATH_HARD, PATH_NONE, PATH_SOFT, STATUS_FAILED, STATUS_OK
from .profiles import ProfileTable
from .records import (FLAG_BUS_ERROR, FLAG_LENGTH_ERROR, FLAG_POISONED, FLAG_RETRIED, FLAG_SCREENED,
                      FLAG_TIMEOUT, Record)
from .test_pattern import (OUTCOME_SCREENED, ROUTE_BYPASS, ROUTE_ENGINE_FAILURE, ROUTE_LIST_ZERO,
                           ROUTE_NONE)

SOF = 1 << 23
ERASE = 1 << 24

# Statistics counters by address
STATISTICS = {
    "FRAMES_ACCEPTED": 0x080,
    "FRAMES_INVALID": 0x084,
    "FRAMES_SHORT": 0x088,
    "FRAMES_LONG": 0x08C,
    "BEATS_DROPPED": 0x090,
    "COPIES_LATE": 0x094,
    "COPIES_DUPLICATE": 0x098,
    "COPIES_MISMATCH": 0x09C,
    "SLOTS_EVICTED": 0x0A0,
    "SLOTS_TIMEOUT": 0x0A4,
    "WORDS_ENTERED": 0x0A8,
    "WORDS_OK": 0x0AC,
    "WORDS_FAILED": 0x0B0,
    "WORDS_ABORTED": 0x0B4,
    "WORDS_ESCALATED": 0x0B8,
    "WORDS_SCREENED": 0x0BC,
    "PARITY_ERRORS": 0x0C0,
    "WORDS_POISONED": 0x0C4,
    "FLUSH_WORDS": 0x0C8,
    "ENC_LENGTH_ERRORS": 0x0CC,
    "ENC_INVALID": 0x0D0,
    "ERASED_SYMBOLS": 0x0D4,
    "WORDS_ERASED": 0x0D8,
    "WORDS_ERASE_LIMIT": 0x0DC,
    "TP_TAKEN": 0x0E0,
    "TP_OK": 0x0E4,
    "TP_SCREENED": 0x0E8,
    "TP_FAILED": 0x0EC,
    "TP_TURNED_AWAY": 0x0F0,
}

TP_STATISTICS = ("TP_TAKEN", "TP_OK", "TP_SCREENED", "TP_FAILED", "TP_TURNED_AWAY")

# Stages of the fallback in which a parity error can meet a word (tp_parity_error)
TP_STAGE_LOAD = "load"
TP_STAGE_COLLECT = "collect"
TP_STAGE_CHECK = "check"
TP_STAGE_STREAM = "stream"
TP_STAGES = (TP_STAGE_LOAD, TP_STAGE_COLLECT, TP_STAGE_CHECK, TP_STAGE_STREAM)

IRQ_RECORD = 1 << 0
IRQ_FAILED = 1 << 1
IRQ_DROP = 1 << 2
IRQ_PARITY = 1 << 3
IRQ_DMA_ERROR = 1 << 4
IRQ_COMPILE_DONE = 1 << 5
IRQ_FLUSH_DONE = 1 << 6


def soft_tuser(tag=0, copy=0, last_copy=1, profile=0, sof=True, erase=False):
    return ((tag & 0xFFFF) | (copy & 3) << 16 | (last_copy & 1) << 18 | (profile & 0xF) << 19 | (SOF if sof else 0)
            | (ERASE if erase else 0))


def tuser_fields(tuser):
    return {"tag": tuser & 0xFFFF, "copy": tuser >> 16 & 3, "last_copy": tuser >> 18 & 1,
            "profile": tuser >> 19 & 0xF, "sof": tuser >> 23 & 1, "erase": tuser >> 24 & 1}


def interleave(codeword_llrs):
    """Beats of a frame from D arrays of n x 8 LLRs: beat i is symbol i div D of codeword i mod D."""
    depth = len(codeword_llrs)
    n = len(codeword_llrs[0])
    return [pack_beat(codeword_llrs[i % depth][i // depth]) for i in range(depth * n)]


def frame_beats(codeword_llrs, tag=0, profile=0, copy=0, last_copy=1, tlast=True, erase=()):
    """(tdata, tuser, tlast) beats of one frame, tuser repeated on every beat with SOF on the first.

    ``erase`` holds the frame beat indices that carry the ERASE flag.
    """
    data = interleave(codeword_llrs)
    sof_user = soft_tuser(tag, copy, last_copy, profile, True)
    rest_user = soft_tuser(tag, copy, last_copy, profile, False)
    beats = [(value, sof_user if i == 0 else rest_user, False) for i, value in enumerate(data)]
    if tlast:
        beats[-1] = (beats[-1][0], beats[-1][1], True)
    return flag_beats(beats, erase)


def flag_beats(beats, erase):
    """The beats with the ERASE flag set on the given indices (the LLRs are left as they are)."""
    erase = set(erase)
    return [(value, user | ERASE if i in erase else user, last) for i, (value, user, last) in enumerate(beats)]


def beat_index(depth, cw, symbol):
    """Frame beat that carries symbol ``symbol`` of codeword ``cw``."""
    return symbol * depth + cw


def lock_loss(depth, start, length):
    """Beats start to start + length - 1 of a frame, with the erasure count each codeword gets from them."""
    beats = list(range(start, start + length))
    counts = [sum(1 for beat in beats if beat % depth == cw) for cw in range(depth)]
    return beats, counts


@dataclass
class Word:
    seq: int
    tag: int
    cw: int
    profile: object
    record: Record
    slot: list
    hard: list
    reliability: list
    llrs: np.ndarray
    result: object = None
    frame: int = 0
    last_beat: int = -1
    incomplete: bool = False
    # soft path (block with soft engines only)
    escalated: bool = False
    handed: bool = False
    soft: object = None
    writes: list = field(default_factory=list)
    outcome: str = ""
    loose_fields: tuple = ()
    # erased stream indices at word entry (empty without ERASE_EN)
    erased: list = field(default_factory=list)
    # copies flagged at each stream index, for a word released from a combining slot
    flagged_copies: object = None
    # test-pattern fallback: its TpResult for the word (computed once the word can reach it), the route
    # of the result the model expects (0 when the fallback does not produce it), and the word's share
    # of the TP counters
    tp: object = None
    tp_route: int = 0
    tp_counts: dict = field(default_factory=dict)
    # the engine's pass was aborted by the watchdog
    timed_out: bool = False
    # SCREEN_THR when the word entered decoding
    screen_threshold: int = 0x18
    # a data write of the word was answered other than OKAY
    bus_error: bool = False

    @property
    def k(self):
        return self.profile.k


@dataclass
class Frame:
    profile: object
    tag: int
    copy: int
    last_copy: int
    first_beat: int
    beats: list = field(default_factory=list)
    # frame beat indices that carried ERASE, whatever the profile
    flagged: set = field(default_factory=set)


class TopModel:
    """Block state as software and the bus see it, driven by accepted beats and register writes."""

    def __init__(self, soft_engines=False):
        # soft_engines: the block has soft engines wired in, so escalating words
        # go through the soft pass. Off matches the current build.
        self.soft_engines = soft_engines
        # on_escalate(word) may return "bypass" or "timeout" for a word whose
        # outcome the test injects or has observed; None keeps the soft result
        self.on_escalate = None
        self.reset()

    def reset(self):
        self.table = ProfileTable()
        self.screen_threshold = 0x18
        self.stats = {name: 0 for name in STATISTICS}
        self.irq_status = 0
        self.words = []
        self.frames = []
        self.next_seq = 0
        self.open = None
        self.dropping = None
        self.beat_count = 0
        self.combining = CombiningStore()
        # cycle count of the bench, None when the test does not keep time
        self.now = None

    def advance(self, now):
        """Time moves on to cycle ``now``: combining slots past COMB_TIMEOUT are released."""
        self.now = now
        self.combining.expire(self, now)

    # Soft input
    def accept_beat(self, tdata, tuser, tlast):
        """One beat accepted by the soft input, in acceptance order."""
        ordinal = self.beat_count
        self.beat_count += 1
        sof = bool(tuser & SOF)

        if self.open is not None and sof:
            self._close(short=True)
        if sof:
            self.dropping = None
            fields = tuser_fields(tuser)
            profile = self.table.snapshot(fields["profile"])
            if profile is None:
                self.stats["FRAMES_INVALID"] += 1
                self.irq_status |= IRQ_DROP
                self.dropping = None if tlast else "invalid"
                return
            self.stats["FRAMES_ACCEPTED"] += 1
            self.open = Frame(profile, fields["tag"], fields["copy"], fields["last_copy"], ordinal)

        if self.open is None:
            if self.dropping == "invalid":
                if tlast:
                    self.dropping = None
                return
            self.stats["BEATS_DROPPED"] += 1
            if tlast and self.dropping == "long":
                self.dropping = None
            return

        frame = self.open
        if tuser & ERASE:
            frame.flagged.add(len(frame.beats))
        if frame.profile.erase_en and tuser & ERASE:
            tdata = 0
        frame.beats.append((tdata, ordinal))
        full = len(frame.beats) == frame.profile.frame_beats
        if tlast:
            self._close(short=not full)
        elif full:
            self._close(long=True)
            self.dropping = "long"

    def accept_beats(self, beats):
        for beat in beats:
            self.accept_beat(*beat)

    def _close(self, short=False, long=False):
        frame = self.open
        self.open = None
        self.frames.append(frame)
        if short:
            self.stats["FRAMES_SHORT"] += 1
        if long:
            self.stats["FRAMES_LONG"] += 1
        self.combining.judge(self, frame, length_error=short or long)

    def _release(self, frame, length_error):
        profile = frame.profile
        depth, n = profile.depth, profile.n
        received = len(frame.beats)
        for cw in range(depth):
            llrs = np.zeros((n, 8), dtype=np.int64)
            last_beat = -1
            for symbol in range(n):
                beat = symbol * depth + cw
                if beat < received:
                    tdata, ordinal = frame.beats[beat]
                    llrs[symbol] = unpack_beat(tdata)
                    last_beat = ordinal
            complete = received > depth * (n - 1) + cw
            self._enter_word(frame, cw, llrs, complete, length_error, last_beat)

    def _enter_word(self, frame, cw, llrs, complete, length_error, last_beat):
        profile = frame.profile
        hard = [int(v) for v in hard_decoder.hard_decisions(llrs)]
        reliability = [int(v) for v in hard_decoder.reliabilities(llrs)]
        erased = hard_decoder.erased_positions(llrs, profile.erase_en)
        erase_limit = bool(profile.erase_en) and len(erased) > profile.erase_max
        record = Record(seq=self.next_seq & 0xFFFFFFFF, tag=frame.tag, cw=cw, profile=profile.index, copies=1, k=profile.k,
                        erased=len(erased), erase_limit=int(erase_limit))
        word = Word(seq=self.next_seq, tag=frame.tag, cw=cw, profile=profile, record=record, slot=[],
                    hard=hard, reliability=reliability, llrs=llrs, frame=len(self.frames) - 1,
                    last_beat=last_beat, incomplete=not complete, erased=erased,
                    screen_threshold=self.screen_threshold)
        self.next_seq += 1
        self.stats["WORDS_ENTERED"] += 1
        self.stats["ERASED_SYMBOLS"] += len(erased)
        self.stats["WORDS_ERASED"] += int(len(erased) >= 1)
        self.stats["WORDS_ERASE_LIMIT"] += int(erase_limit)

        if length_error:
            record.flags |= FLAG_LENGTH_ERROR
        if not complete:
            # Missing positions hold zero LLRs, whose hard decision is 0
            record.status = STATUS_FAILED
            record.path = PATH_NONE
            word.slot = hard[:profile.k]
            if self.soft_engines:
                word.writes = [list(word.slot)]
                word.outcome = "none"
        else:
            result = hard_decoder.decode(profile, hard, reliability, self.screen_threshold, erased,
                                         profile.erase_max if profile.erase_en else None)
            word.result = result
            record.status = result.status
            record.path = PATH_HARD
            record.corrected = result.corrected if result.status == STATUS_OK else 0
            if result.screened:
                record.flags |= FLAG_SCREENED
            word.slot = result.word[:profile.k]
            if self.soft_engines:
                word.writes = [list(word.slot)]
                word.outcome = "hard"
                if result.screened:
                    self.stats["WORDS_SCREENED"] += 1
                # MAX_LIST 0 escalates only to the test-pattern fallback
                if result.escalation and (profile.max_list >= 1 or profile.tp_eta >= 1):
                    self._escalate(word)
        self.sync_ext_valid(word)
        self.words.append(word)
        return word

    # Extrinsic output
    @staticmethod
    def sync_ext_valid(word):
        """EXT_VALID follows STATUS: set exactly for an OK word of a profile with EXT_EN."""
        record = word.record
        record.ext_valid = int(record.status == STATUS_OK and bool(word.profile.ext_en))

    @staticmethod
    def hard_sent_word(word):
        """The n symbols the correction stream sends: corrected, else the hard decisions (0 where missing)."""
        if word.result is not None:
            return list(word.result.word)
        return list(word.hard)

    @classmethod
    def hard_extrinsic(cls, word):
        """The hard path's extrinsic write of any word of an EXT_EN profile, C = {d}."""
        return extrinsic.hard_extrinsic(word.llrs, cls.hard_sent_word(word), word.profile.beta)

    @staticmethod
    def _released_by_fallback(word, record):
        if record.path != PATH_SOFT or not record.tp_route:
            return False
        if word.tp is None:
            raise ValueError(f"word {word.seq}: fallback record without a fallback result in the model")
        return True

    @classmethod
    def extrinsic(cls, word, record=None):
        """Expected (n, 8) extrinsic slot of a word whose record is ``record`` (the model's by default).

        None when EXT_VALID is 0, where the slot is undefined. A record with
        TP_ROUTE set takes the fallback's values: C is its winner and the four
        best other distinct codewords.
        """
        record = word.record if record is None else record
        if record.status != STATUS_OK or not word.profile.ext_en:
            return None
        beta = word.profile.beta
        if cls._released_by_fallback(word, record):
            return word.tp.extrinsic
        if record.path == PATH_SOFT:
            if word.soft is None or word.soft.status != "OK":
                raise ValueError(f"word {word.seq}: soft OK record without an OK soft result")
            return extrinsic.soft_extrinsic(word.llrs, word.soft, beta)
        return extrinsic.hard_extrinsic(word.llrs, word.result.word, beta)

    @classmethod
    def extrinsic_competition(cls, word, record=None):
        """(competitors, ties) of the candidate set behind extrinsic(), None when EXT_VALID is 0."""
        record = word.record if record is None else record
        if record.status != STATUS_OK or not word.profile.ext_en:
            return None
        if cls._released_by_fallback(word, record):
            return extrinsic.competition(word.llrs, word.tp.winner.word, [c.word for c in word.tp.candidates[1:]])
        if record.path == PATH_SOFT:
            return extrinsic.soft_competition(word.llrs, word.soft)
        return extrinsic.competition(word.llrs, word.result.word, [])

    # Soft path
    def soft_profile(self, profile):
        """Profile of soft_pass.soft_decode from a compiled profile snapshot."""
        fields = profile.fields
        return {"poly": fields.poly, "fcr": fields.fcr, "n": fields.n, "k": fields.k,
                "budget": fields.budget, "max_list": fields.max_list,
                "stop_rule": "B" if fields.stop_rule else "A", "erase_en": bool(fields.erase_en)}

    def _escalate(self, word):
        """A complete, unpoisoned word that is not final OK, of a profile with MAX_LIST >= 1 or TP_ETA >= 1."""
        from .soft_pass import soft_decode_memo
        profile = word.profile
        word.escalated = True
        event = self.on_escalate(word) if self.on_escalate is not None else None
        if event == "bypass":
            self.mark_bypassed(word)
            return
        if profile.max_list == 0:
            self.mark_test_pattern(word, ROUTE_LIST_ZERO)
            return
        if event == "timeout":
            self.mark_timeout(word)
            return
        word.soft = soft_decode_memo(word.llrs, self.soft_profile(profile), word.result.syndromes)
        if word.soft.status != "OK" and profile.tp_eta >= 1:
            self._handed(word, True)
            self.mark_test_pattern(word, ROUTE_ENGINE_FAILURE)
        else:
            self._soft_outcome(word)

    def _handed(self, word, handed):
        """WORDS_ESCALATED counts words handed to a soft engine."""
        if handed != word.handed:
            self.stats["WORDS_ESCALATED"] += 1 if handed else -1
            word.handed = handed

    def _tp_counts(self, word, **counts):
        """The word's share of the TP counters becomes ``counts`` (nothing when none are given)."""
        for name, value in word.tp_counts.items():
            self.stats[name] -= value
        word.tp_counts = {name: value for name, value in counts.items() if value}
        for name, value in word.tp_counts.items():
            self.stats[name] += value

    @staticmethod
    def _request_flags(word):
        """Flags a word takes to an engine or the fallback: the record's, without timeout, and screened
        only when the hard path's screen fired."""
        flags = word.record.flags & ~(FLAG_TIMEOUT | FLAG_SCREENED)
        if word.result is not None and word.result.screened:
            flags |= FLAG_SCREENED
        return flags

    def _leave_fallback(self, word):
        """Clear the fallback's fields and counts from a word that completes without it."""
        word.tp_route = ROUTE_NONE
        word.record.tp_route = 0
        word.record.tp_found = 0
        word.record.flags = self._request_flags(word)
        self._tp_counts(word)

    @staticmethod
    def _keep_bus_error(word):
        # a failed data write decides the status whatever the path
        if word.bus_error:
            word.record.status = STATUS_FAILED
            word.record.flags |= FLAG_BUS_ERROR
            word.record.corrected = 0
            word.record.ext_valid = 0

    def _soft_outcome(self, word):
        """The engine's own result: OK with its candidate, or FAILED with the hard decisions it writes."""
        result = word.soft
        profile = word.profile
        record = word.record
        self._handed(word, True)
        self._leave_fallback(word)
        word.outcome = "soft"
        word.loose_fields = ()
        record.path = PATH_SOFT
        record.list_size = result.list_size
        record.passes = result.passes
        if result.status == "OK":
            record.status = STATUS_OK
            record.corrected = result.corrected
            word.slot = list(result.word[:profile.k])
        else:
            record.status = STATUS_FAILED
            record.corrected = 0
            word.slot = list(word.hard[:profile.k])
        # the engine writes the slot a second time, after the hard write
        word.writes = [word.writes[0], list(word.slot)]
        self.sync_ext_valid(word)
        self._keep_bus_error(word)

    def _hard_slot_only(self, word):
        word.soft = None
        word.record.corrected = 0
        word.slot = list(word.writes[0])
        word.writes = [word.writes[0]]

    def mark_bypassed(self, word):
        """Escalation queue full under the bypass policy: FAILED, path bypass, slot as the hard path wrote.

        On a profile with TP_ETA >= 1 a bypass means that the fallback queue
        was full too, so the word counts in TP_TURNED_AWAY.
        """
        record = word.record
        self._handed(word, False)
        self._hard_slot_only(word)
        self._leave_fallback(word)
        if word.profile.tp_eta >= 1:
            self._tp_counts(word, TP_TURNED_AWAY=1)
        word.outcome = "bypass"
        word.loose_fields = ()
        record.status = STATUS_FAILED
        record.path = PATH_BYPASS
        record.list_size = 0
        record.passes = 0
        self.sync_ext_valid(word)
        self._keep_bus_error(word)

    def mark_timeout(self, word, list_size=None, passes=None, turned_away=False):
        """A pass longer than WATCHDOG: the engine's word is aborted.

        On a profile with TP_ETA >= 1 the scheduler hands the word to the
        fallback (route 3, LIST 0, PASSES the passes started), unless
        ``turned_away`` says that the fallback queue was full. Otherwise, and
        on a profile without the fallback, it completes FAILED, path soft,
        with the timeout flag and the slot as the hard path wrote it.

        The list size and pass count at the expiry are not fixed by the
        specification; None leaves them to the bench (``loose_fields``).
        """
        word.timed_out = True
        self._handed(word, True)
        if word.profile.tp_eta >= 1 and not turned_away:
            self.mark_test_pattern(word, ROUTE_ENGINE_FAILURE, list_size=0, passes=passes)
            return
        self._timeout_outcome(word, list_size, passes)
        if word.profile.tp_eta >= 1:
            self._tp_counts(word, TP_TURNED_AWAY=1)

    def _timeout_outcome(self, word, list_size, passes):
        record = word.record
        self._hard_slot_only(word)
        self._leave_fallback(word)
        word.outcome = "timeout"
        record.status = STATUS_FAILED
        record.path = PATH_SOFT
        record.flags |= FLAG_TIMEOUT
        record.list_size = 0 if list_size is None else list_size
        record.passes = 0 if passes is None else passes
        word.loose_fields = tuple(name for name, value in (("list_size", list_size), ("passes", passes))
                                  if value is None)
        self.sync_ext_valid(word)
        self._keep_bus_error(word)

    def bus_error_before_soft(self, word):
        """A bus error on the hard write ended the word before the soft path (path as reached: hard)."""
        self._handed(word, False)
        self._hard_slot_only(word)
        self._leave_fallback(word)
        word.outcome = "hard"
        word.record.path = PATH_HARD
        word.record.list_size = 0
        word.record.passes = 0
        self.sync_ext_valid(word)
        self._keep_bus_error(word)

    # Test-pattern fallback
    def tp_result(self, word):
        """The fallback's decoding of the word (a test_pattern.TpResult), computed once and kept in word.tp.

        It uses the word's LLR sums, its snapshot's TP_ETA and the
        SCREEN_THR that was set when the word entered decoding.
        """
        if word.tp is None:
            word.tp = test_pattern.tp_decode(word.profile, word.llrs, word.profile.tp_eta, word.screen_threshold)
        return word.tp

    @staticmethod
    def tp_routes(word):
        """The routes (a set of 1 bypass, 2 list size 0, 3 engine failure) by which the word can reach the
        fallback under some load.

        Empty for a profile with TP_ETA 0 and for a word that never
        escalates (final OK, incomplete, over ERASE_MAX, at f = n - k - 2,
        or poisoned outside the fallback). Route 1 needs OVERLOAD bypass, and route 3 an engine
        that ended the word without a candidate or a watchdog abort.
        """
        profile = word.profile
        result = word.result
        if profile.tp_eta < 1 or result is None or word.incomplete or not result.escalation:
            return set()
        if word.record.flags & FLAG_POISONED and not word.tp_route:
            return set()
        if profile.max_list == 0:
            return {ROUTE_LIST_ZERO}
        routes = set()
        if profile.fields.overload:
            routes.add(ROUTE_BYPASS)
        if word.timed_out or (word.soft is not None and word.soft.status != "OK"):
            routes.add(ROUTE_ENGINE_FAILURE)
        return routes

    @staticmethod
    def _tp_class(tp):
        if tp.status == STATUS_OK:
            return "TP_OK"
        return "TP_SCREENED" if tp.outcome == OUTCOME_SCREENED else "TP_FAILED"

    def mark_test_pattern(self, word, route, list_size=None, passes=None):
        """The fallback produced the word's result, reached by ``route`` (1 bypass, 2 list size 0, 3 engine
        failure).

        The word's outcome becomes "test-pattern" and word.tp holds the
        TpResult. Its record has PATH soft with TP_ROUTE and TP_FOUND, the
        request's flags (the hard path's screened, retried, combined) plus
        the fallback's screened, and no timeout. LIST and PASSES are the
        engine's on route 3 (by default those of the engine's soft result,
        or LIST 0 after a watchdog abort, with PASSES left to the bench when
        ``passes`` is None) and 0 on routes 1 and 2. The data slot is written
        twice: the hard path's speculative write, then the fallback's (the
        winner's message, or the hard decisions when no pattern decoded or
        the screen refused the winner). The word counts in TP_TAKEN and in
        one of TP_OK, TP_SCREENED and TP_FAILED, and in WORDS_ESCALATED only
        on route 3, where an engine had it.
        """
        if route not in (ROUTE_BYPASS, ROUTE_LIST_ZERO, ROUTE_ENGINE_FAILURE):
            raise ValueError(f"route {route} is not a fallback route")
        if word.profile.tp_eta < 1:
            raise ValueError(f"word {word.seq}: profile {word.profile.index} has TP_ETA 0")
        tp = self.tp_result(word)
        loose = ()
        if route == ROUTE_ENGINE_FAILURE:
            if word.timed_out:
                list_size = 0 if list_size is None else list_size
            elif word.soft is not None:
                list_size = word.soft.list_size if list_size is None else list_size
                passes = word.soft.passes if passes is None else passes
            loose = tuple(name for name, value in (("list_size", list_size), ("passes", passes)) if value is None)
        self._handed(word, route == ROUTE_ENGINE_FAILURE)
        base = replace(word.record, flags=self._request_flags(word))
        record = test_pattern.tp_record(tp, route, word.profile, base=base, list_size=list_size or 0,
                                        passes=passes or 0)
        for item in dataclass_fields(Record):
            setattr(word.record, item.name, getattr(record, item.name))
        word.outcome = "test-pattern"
        word.tp_route = route
        word.loose_fields = loose
        word.slot = list(tp.slot)
        word.writes = [word.writes[0], list(word.slot)]
        self._tp_counts(word, TP_TAKEN=1, **{self._tp_class(tp): 1})
        self.sync_ext_valid(word)
        self._keep_bus_error(word)

    def mark_turned_away(self, word, bypass=None):
        """The fallback queue was full when the word would have entered it, so it completes without the
        fallback and counts in TP_TURNED_AWAY.

        With ``bypass`` true (the default for a profile with MAX_LIST 0,
        whose request comes from the correction stream) the word completes
        FAILED with path bypass. Otherwise it completes as its engine ends
        it: FAILED with path soft and the hard decisions from the engine, or
        the timeout completion after a watchdog abort.
        """
        if word.profile.tp_eta < 1:
            raise ValueError(f"word {word.seq}: profile {word.profile.index} has TP_ETA 0")
        if bypass is None:
            bypass = word.profile.max_list == 0 or (word.soft is None and not word.timed_out)
        if bypass:
            self.mark_bypassed(word)
            return
        if word.timed_out:
            self.mark_timeout(word, turned_away=True)
            return
        if word.soft is None:
            raise ValueError(f"word {word.seq}: no engine result to complete with")
        self._soft_outcome(word)
        self._tp_counts(word, TP_TURNED_AWAY=1)

    def tp_parity_error(self, word, stage):
        """A parity error met by the fallback while it held the word (outcome "test-pattern").

        ``stage`` is one of TP_STAGES: the load's reads (TP_STAGE_LOAD), the
        collector's copy reads (TP_STAGE_COLLECT), the release check
        (TP_STAGE_CHECK) or the release stream (TP_STAGE_STREAM). Before the
        stream, a word that was not retried yet restarts from its retention
        slot: it gains the retried flag and its result stays, since a flipped
        parity bit leaves the data intact. A word already retried (by the
        correction stream, an engine or a restart here) completes FAILED with
        poisoned and retried, the hard decisions in its slot, and TP_FOUND 0
        when the error came before the selection (load or collector). An
        error in the release stream completes the word FAILED with poisoned
        alone, its slot holding the bytes the stream sent. A poisoned word
        counts in TP_FAILED. Returns "restarted" or "poisoned".
        """
        if stage not in TP_STAGES:
            raise ValueError(f"stage {stage!r} is not one of {TP_STAGES}")
        if word.outcome != "test-pattern":
            raise ValueError(f"word {word.seq} is not in the fallback (outcome {word.outcome!r})")
        record = word.record
        self.irq_status |= IRQ_PARITY
        if stage != TP_STAGE_STREAM and not record.flags & FLAG_RETRIED:
            record.flags |= FLAG_RETRIED
            return "restarted"
        tp = word.tp
        record.status = STATUS_FAILED
        record.corrected = 0
        record.flags |= FLAG_POISONED
        if stage != TP_STAGE_STREAM:
            record.flags |= FLAG_RETRIED
            word.slot = list(tp.positions.hard[:word.k])
            word.writes = [word.writes[0], list(word.slot)]
            if stage in (TP_STAGE_LOAD, TP_STAGE_COLLECT):
                record.tp_found = 0
        self._tp_counts(word, TP_TAKEN=1, TP_FAILED=1)
        self.sync_ext_valid(word)
        self._keep_bus_error(word)
        return "poisoned"

    # Outcomes that depend on the bus or on memory faults
    def mark_bus_error(self, word):
        word.bus_error = True
        word.record.status = STATUS_FAILED
        word.record.flags |= FLAG_BUS_ERROR
        word.record.corrected = 0
        word.record.ext_valid = 0

    def mark_poisoned(self, word, retried=False, in_soft_pass=False):
        if word.escalated and not in_soft_pass:
            # poisoned before the escalation: a poisoned word is not escalated
            self._handed(word, False)
            self._hard_slot_only(word)
            self._leave_fallback(word)
            word.escalated = False
            word.outcome = "hard"
            word.loose_fields = ()
            word.record.path = PATH_HARD
            word.record.flags &= ~FLAG_TIMEOUT
            word.record.list_size = 0
            word.record.passes = 0
        elif in_soft_pass and word.outcome == "test-pattern" and word.soft is not None:
            # the engine poisoned the word, so it never asked the fallback
            self._soft_outcome(word)
        word.record.status = STATUS_FAILED
        word.record.flags |= FLAG_POISONED | (FLAG_RETRIED if retried else 0)
        word.record.corrected = 0
        word.record.ext_valid = 0
        self.irq_status |= IRQ_PARITY

    def mark_retried(self, word):
        word.record.flags |= FLAG_RETRIED
        self.irq_status |= IRQ_PARITY

    # Records answered on the bus
    def record_answered(self, record, okay=True):
        if not okay:
            self.irq_status |= IRQ_DMA_ERROR
            return
        self.irq_status |= IRQ_RECORD
        if record.status == STATUS_OK:
            self.stats["WORDS_OK"] += 1
        elif record.status == STATUS_FAILED:
            self.stats["WORDS_FAILED"] += 1
            self.irq_status |= IRQ_FAILED
        else:
            self.stats["WORDS_ABORTED"] += 1
            self.stats["FLUSH_WORDS"] += 1
        if record.flags & FLAG_POISONED:
            self.stats["WORDS_POISONED"] += 1

    # Encoder port
    def encoder_message(self, index, data):
        """Codeword for one tlast-terminated message, or None if it is dropped."""
        from .encoder import encode
        profile = self.table.snapshot(index)
        if profile is None:
            self.stats["ENC_INVALID"] += 1
            self.irq_status |= IRQ_DROP
            return None
        data = [int(byte) for byte in data]
        if len(data) != profile.k:
            self.stats["ENC_LENGTH_ERRORS"] += 1
        return encode(profile, (data + [0] * profile.k)[:profile.k])

    # Software view
    def commit(self, index):
        state, reason = self.table.commit(index)
        self.irq_status |= IRQ_COMPILE_DONE
        return state, reason

    def slot_address(self, slot_base, seq, ring_log2):
        return slot_base + 256 * (seq % (1 << ring_log2))

    def record_address(self, ring_base, seq, ring_log2):
        return ring_base + 16 * (seq % (1 << ring_log2))


def slot_beats(message):
    """(data, strobe) beats of a data slot burst for the k message bytes."""
    beats = []
    for start in range(0, len(message), 16):
        chunk = message[start:start + 16]
        data = sum(int(byte) << (8 * i) for i, byte in enumerate(chunk))
        beats.append((data, (1 << len(chunk)) - 1))
    return beats
