"""Flush outcomes: which words complete ABORTED and which may keep their normal outcome."""

from dataclasses import replace

from .hard import PATH_NONE, STATUS_ABORTED
from .top_model import IRQ_FLUSH_DONE

# word.flush values
ABORTED = "aborted"
EITHER = "either"


def aborted_record(record):
    """ABORTED record of a word: its own identity fields, the rest zero."""
    return replace(record, status=STATUS_ABORTED, path=PATH_NONE, flags=0, ext_valid=0, corrected=0, list_size=0,
                   passes=0, erased=0, erase_limit=0, tp_route=0, tp_found=0)


def _abort(word):
    word.flush = ABORTED
    word.record = aborted_record(word.normal_record)
    word.slot_undefined = True
    word.outcome = "aborted"
    word.could_escalate = word.escalated or word.handed
    word.escalated = False
    # the fallback may have taken the word, or turned it away, before the flush reached it
    word.tp_could = dict(word.tp_counts)


class FlushModel:
    """Flush start and end on top of a TopModel.

    Words are released when their frame closes in the model, which can be
    before the block gives them a sequence number. A word released before the
    flush write may therefore have been final at the flush start or not, and
    both outcomes are admitted for it. Words released by the flush itself (the
    partly received frame, and then every slot still resident in the order the
    slots were opened) are always ABORTED.
    """

    def __init__(self, model):
        self.model = model
        self.active = False
        self.flushes = 0
        self.start_words = 0

    def start(self, issued):
        """CTRL.FLUSH written. ``issued`` records were issued before the write and keep their outcome."""
        if self.active:
            return False
        self.active = True
        self.flushes += 1
        model = self.model
        for word in model.words[issued:]:
            if getattr(word, "flush", None) is None:
                word.flush = EITHER
                word.normal_record = word.record
        self.start_words = len(model.words)
        if model.open is not None:
            self._close_open()
        self._released_by_flush(lambda: model.combining.release_all(model))
        return True

    def _close_open(self):
        # Closed as if its last beat had carried tlast, without counting it short
        model = self.model
        short = model.stats["FRAMES_SHORT"]
        self._released_by_flush(lambda: model._close(short=True))
        model.stats["FRAMES_SHORT"] = short

    def _released_by_flush(self, release):
        # Words released here are never decoded, so the soft pass is skipped for them
        model = self.model
        before = len(model.words)
        escalate = model.on_escalate
        model.on_escalate = lambda word: "bypass"
        try:
            release()
        finally:
            model.on_escalate = escalate
        for word in model.words[before:]:
            self.release_aborted(word)

    def release_aborted(self, word):
        """A word released during the flush: ABORTED, data slot undefined."""
        word.normal_record = word.record
        _abort(word)
        word.tp_could = {}

    def end(self):
        self.active = False
        self.model.irq_status |= IRQ_FLUSH_DONE

    @staticmethod
    def expected(word, seen):
        """The model record a seen record is compared with.

        A word that may complete either way takes ABORTED when the block wrote
        ABORTED, and its normal record otherwise; any other field then has to
        match that record.
        """
        if getattr(word, "flush", None) == EITHER and seen.status == STATUS_ABORTED:
            _abort(word)
        return word.record


def counter_bounds(words):
    """(lowest, highest) of WORDS_SCREENED, WORDS_ESCALATED, TP_TAKEN and TP_TURNED_AWAY over the words
    given, and of TP_OK, TP_SCREENED and TP_FAILED.

    An ABORTED word may have been screened, handed to an engine, taken by
    the fallback or turned away from it before the flush reached it, or not,
    so it adds to the highest value only. It never counts in TP_OK,
    TP_SCREENED or TP_FAILED.
    """
    loose = ("TP_TAKEN", "TP_TURNED_AWAY")
    names = ("WORDS_SCREENED", "WORDS_ESCALATED") + loose + ("TP_OK", "TP_SCREENED", "TP_FAILED")
    low = {name: 0 for name in names}
    high = dict(low)
    for word in words:
        screened = int(word.result is not None and word.result.screened)
        if getattr(word, "flush", None) == ABORTED:
            high["WORDS_SCREENED"] += screened
            high["WORDS_ESCALATED"] += int(word.could_escalate)
            could = getattr(word, "tp_could", {})
            for name in loose:
                high[name] += could.get(name, 0)
            continue
        low["WORDS_SCREENED"] += screened
        high["WORDS_SCREENED"] += screened
        low["WORDS_ESCALATED"] += int(word.handed)
        high["WORDS_ESCALATED"] += int(word.handed)
        for name in names[2:]:
            low[name] += word.tp_counts.get(name, 0)
            high[name] += word.tp_counts.get(name, 0)
    return {name: (low[name], high[name]) for name in low}
