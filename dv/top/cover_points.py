"""Cover points of the top-level plan, sampled by the checker."""

import atexit

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model.hard import STATUS_OK
from model.records import FLAG_NAMES, FLAG_POISONED, FLAG_SCREENED


def _nk_bin(word, record):
    return word.profile.nk


# The erasure points take f and the limit from the model's word entry and the
# stimulus, never from the record the block wrote
def _erased_bin(word, record):
    profile = word.profile
    f = len(word.erased)
    if profile.erase_en and f > profile.erase_max:
        return "over"
    if f == 0:
        return "none"
    if f == profile.erase_max:
        return "at_max"
    return "one" if f == 1 else "some"


def _n_bin(word, record):
    n = word.profile.n
    return "full" if n == 255 else "long" if n > 64 else "short"


@CoverPoint("top.word.nk", xf=_nk_bin, bins=list(range(2, 33, 2)))
@CoverPoint("top.word.n", xf=_n_bin, bins=["short", "long", "full"])
@CoverPoint("top.word.depth", xf=lambda word, record: word.profile.depth, bins=list(range(1, 9)))
@CoverPoint("top.word.k_one", xf=lambda word, record: word.profile.k == 1, bins=[True, False])
@CoverPoint("top.word.status", xf=lambda word, record: record.status, bins=[0, 1, 2])
@CoverPoint("top.word.path", xf=lambda word, record: record.path, bins=[0, 1, 2, 3])
@CoverPoint("top.word.corrected", xf=lambda word, record: min(record.corrected, 17),
            bins=list(range(0, 18)))
@CoverPoint("top.word.erased", xf=_erased_bin, bins=["none", "one", "some", "at_max", "over"])
@CoverPoint("top.word.tp_route", xf=lambda word, record: record.tp_route, bins=[0, 1, 2, 3])
@CoverCross("top.word.n_x_status", items=["top.word.n", "top.word.status"])
def sample_record(word, record):
    for bit, name in enumerate(FLAG_NAMES):
        if record.flags >> bit & 1:
            sample_flag(name)
    if record.tp_route:
        sample_tp_outcome(record.tp_route, tp_outcome(record))
        sample_tp_word(word, record)


# Test-pattern fallback

TP_OUTCOMES = ["ok", "failed", "screened", "poisoned", "aborted"]


def tp_outcome(record):
    """Outcome of a record with TP_ROUTE set. A word that the fallback held at a flush is sampled by the
    bench instead, since its ABORTED record carries TP_ROUTE 0."""
    if record.status == STATUS_OK:
        return "ok"
    if record.flags & FLAG_POISONED:
        return "poisoned"
    if record.tp_found and record.flags & FLAG_SCREENED:
        return "screened"
    return "failed"


@CoverPoint("top.tp.route", xf=lambda route, outcome: route, bins=[1, 2, 3])
@CoverPoint("top.tp.outcome", xf=lambda route, outcome: outcome, bins=TP_OUTCOMES)
@CoverCross("top.tp.route_x_outcome", items=["top.tp.route", "top.tp.outcome"])
def sample_tp_outcome(route, outcome):
    pass


def _winner_bin(word, record):
    # released words only; pattern 0 never wins a released word, because the hard path
    # escalates its codeword only when the screen refused it
    if record.status != STATUS_OK or word.tp is None or word.tp.winner is None:
        return None
    return word.tp.winner.pattern


@CoverPoint("top.tp.eta", xf=lambda word, record: word.profile.tp_eta, bins=[1, 2, 3, 4])
@CoverPoint("top.tp.found", xf=lambda word, record: record.tp_found, bins=list(range(17)))
@CoverPoint("top.tp.winner", xf=_winner_bin, bins=list(range(1, 16)))
def sample_tp_word(word, record):
    pass


# A word that met four words in the fallback queue: turned away on a bypass
# profile, or a request of the correction stream waiting on a stall profile
@CoverPoint("top.tp.queue_full", xf=lambda policy: policy, bins=["stall", "bypass"])
def sample_tp_queue_full(policy):
    pass


def errata_weight(word, sent):
    """2e + f of a decoded word with 1 <= f <= ERASE_MAX, e counted against the codeword sent, or None."""
    profile = word.profile
    f = len(word.erased)
    if (sent is None or len(sent) != profile.n or word.result is None or word.incomplete
            or not profile.erase_en or not 1 <= f <= profile.erase_max
            or word.record.flags & FLAG_POISONED):
        return None
    erased = set(word.erased)
    errors = sum(1 for s in range(profile.n) if s not in erased and word.hard[s] != sent[s])
    return 2 * errors + f


def _errata_bin(word, sent):
    weight = errata_weight(word, sent)
    if weight is None:
        return None
    nk = word.profile.nk
    if weight < nk:
        return "below"
    return {nk: "at_limit", nk + 1: "one_past"}.get(weight, "further")


def _screen_bin(word, sent):
    profile = word.profile
    if word.result is None or not 1 <= len(word.erased) <= profile.erase_max:
        return None
    return "fired" if word.result.screened else "quiet"


def _soft_rule_bin(word, sent):
    # reached an engine in the model, not bypassed or timed out
    if not word.erased or word.outcome != "soft":
        return None
    return "B" if word.profile.fields.stop_rule else "A"


# The "further" bin (2e + f two or more past n - k) is sampled but need not be hit
@CoverPoint("top.erase.errata", xf=_errata_bin, bins=["below", "at_limit", "one_past"])
@CoverPoint("top.erase.screen", xf=_screen_bin, bins=["fired", "quiet"])
@CoverPoint("top.erase.soft_rule", xf=_soft_rule_bin, bins=["A", "B"])
def sample_erasure(word, sent):
    """Erasure points of a checked word; ``sent`` is the codeword the stimulus sent, or None."""
    counts = word.flagged_copies
    copies = word.record.copies
    if counts is None or copies < 2 or not word.profile.erase_en:
        return
    if ((counts > 0) & (counts < copies)).any():
        sample_copy_flags("some_copies")
    if (counts == copies).any():
        sample_copy_flags("every_copy")


# A combined word with a symbol flagged in some of its copies (not an erasure)
# or in every copy (an erasure)
@CoverPoint("top.erase.copy_flags", xf=lambda kind: kind, bins=["some_copies", "every_copy"])
def sample_copy_flags(kind):
    pass


@CoverPoint("top.word.flag", xf=lambda name: name, bins=list(FLAG_NAMES))
def sample_flag(name):
    pass


@CoverPoint("top.compile.reason", xf=lambda reason: reason, bins=list(range(10)))
def sample_compile(reason):
    pass


@CoverPoint("top.stall.kind", xf=lambda kind: kind,
            bins=["aw_long", "w_long", "b_long", "random", "ring_window", "soft_pause", "sink_pause"])
def sample_stall(kind):
    pass


def _ext_kind(word, record, values):
    beta = word.profile.beta
    competed = (abs(values) != beta).any() if beta else (values != 0).any()
    return ("soft" if record.path == 1 else "hard") + ("_competed" if competed else "_beta")


def _ext_extreme(word, record, values):
    if (values == 127).any() and (values == -127).any():
        return "both"
    if (values == 127).any() or (values == -127).any():
        return "one"
    return "none"


def _beta_bin(word, record, values):
    beta = word.profile.beta
    return beta if beta in (0, 1, 64, 127) else "other"


# The hard path's candidate set holds its own word alone, so its values are
# always plus or minus BETA and it has no competed bin
@CoverPoint("top.ext.kind", xf=_ext_kind, bins=["hard_beta", "soft_beta", "soft_competed"])
# A word that reaches one end alone is rare, because most words hold both
# values of every bit, so it is sampled but not a bin that must be hit
@CoverPoint("top.ext.saturated", xf=_ext_extreme, bins=["none", "both"])
@CoverPoint("top.ext.beta", xf=_beta_bin, bins=[0, 1, 64, 127, "other"])
@CoverPoint("top.ext.n_odd", xf=lambda word, record, values: word.profile.n % 2 == 1, bins=[True, False])
def sample_ext(word, record, values):
    pass


# Candidate sets from the model's extrinsic computation. The hard path's set
# is d alone, so its words land in bin 0.
@CoverPoint("top.ext.competitors", xf=lambda competitors, ties: competitors, bins=[0, 1, 2, 3, 4])
@CoverPoint("top.ext.tie", xf=lambda competitors, ties: ties > 0, bins=[True, False])
def sample_competition(competitors, ties):
    pass


# A data burst whose AW handshake came while the burst before it on AW was an
# extrinsic burst with W beats still to send, seen at the block's AXI ports
@CoverPoint("top.ext.meet", xf=lambda kind: kind, bins=["data_behind_ext"])
def sample_meet(kind):
    pass


def export():
    coverage_db.export_to_yaml(filename="coverage_top.yml")


# Tests that check without finish() still write the database when the
# simulator ends
atexit.register(export)
