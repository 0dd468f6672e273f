"""Extrinsic values, slot layout and bursts of the extrinsic output."""

import numpy as np

BETA_MAX = 127
EXT_LIMIT = 127
SLOT_BYTES = 2048
SLOT_SHIFT = 11
BASE_ALIGN = 4096
BEAT_BYTES = 16
CHUNK_BEATS = 8
CHUNK_SYMS = 16
CHUNK_BYTES = CHUNK_BEATS * BEAT_BYTES
CANDS = 5
METRIC_BITS = 18


def _check_llr(llr):
    llr = np.asarray(llr, dtype=np.int64)
    if llr.ndim != 2 or llr.shape[1] != 8:
        raise ValueError("llr must be (n, 8)")
    if llr.size and (llr.min() < -128 or llr.max() > 127):
        raise ValueError("llr outside the 8-bit range")
    return llr


def _check_beta(beta):
    beta = int(beta)
    if not 0 <= beta <= BETA_MAX:
        raise ValueError("beta outside 0..127")
    return beta


def saturate(value):
    return max(-EXT_LIMIT, min(EXT_LIMIT, int(value)))


def metric(llr, word):
    """M(c): sum of |lambda| over the bits where c differs from the hard decisions."""
    llr = _check_llr(llr)
    word = np.asarray(word, dtype=np.int64)
    if word.shape != (llr.shape[0],):
        raise ValueError("word length differs from llr")
    bits = (word[:, None] >> np.arange(8)) & 1
    hard_bits = (llr < 0).astype(np.int64)
    return int((np.abs(llr) * (bits != hard_bits)).sum())


def extrinsic_symbol(llr8, cand_syms, cand_valid, cand_metrics, best, beta):
    """Eight extrinsic values of one position, as the datapath sees it."""
    llr8 = [int(v) for v in llr8]
    if len(llr8) != 8 or min(llr8) < -128 or max(llr8) > 127:
        raise ValueError("llr8 must be 8 values in -128..127")
    count = len(cand_syms)
    if len(cand_valid) != count or len(cand_metrics) != count:
        raise ValueError("candidate lists differ in length")
    if not 0 <= best < count or not cand_valid[best]:
        raise ValueError("best must index a valid candidate")
    beta = _check_beta(beta)

    best_sym = int(cand_syms[best])
    best_metric = int(cand_metrics[best])
    values = []
    for b in range(8):
        bit = (best_sym >> b) & 1
        sign = 1 - 2 * bit

        # nearest competitor flipping this bit
        nearest = None
        for sym, valid, cand_metric in zip(cand_syms, cand_valid, cand_metrics):
            if not valid or ((int(sym) >> b) & 1) == bit:
                continue
            if int(cand_metric) < best_metric:
                raise ValueError("a valid candidate has a smaller metric than best")
            if nearest is None or int(cand_metric) < nearest:
                nearest = int(cand_metric)

        if nearest is None:
            values.append(sign * beta)
        else:
            values.append(saturate(sign * (nearest - best_metric) - llr8[b]))
    return values


def _nearest(llr, d, candidates):
    """C without repeats (d first), their metrics, and for every (j, b) the smallest metric of a word
    of C that differs from d there (-1 where none does)."""
    n = llr.shape[0]
    d = np.asarray(d, dtype=np.int64)
    if d.shape != (n,):
        raise ValueError("d length differs from llr")

    # C without repeats, d first
    words = [d]
    for cand in candidates:
        cand = np.asarray(cand, dtype=np.int64)
        if cand.shape != (n,):
            raise ValueError("candidate length differs from llr")
        if not any(np.array_equal(cand, w) for w in words):
            words.append(cand)
    metrics = [metric(llr, w) for w in words]
    if min(metrics) < metrics[0]:
        raise ValueError("d is not the best word of C")

    d_bits = (d[:, None] >> np.arange(8)) & 1
    nearest = np.full((n, 8), -1, dtype=np.int64)
    for word, word_metric in zip(words[1:], metrics[1:]):
        differs = ((word[:, None] >> np.arange(8)) & 1) != d_bits
        closer = differs & ((nearest < 0) | (word_metric < nearest))
        nearest[closer] = word_metric

    return words, metrics, nearest


def extrinsic_word(llr, d, candidates, beta):
    """(n, 8) extrinsic values of the released word d against C = {d} and candidates."""
    llr = _check_llr(llr)
    beta = _check_beta(beta)
    words, metrics, nearest = _nearest(llr, d, candidates)
    d_bits = (words[0][:, None] >> np.arange(8)) & 1
    sign = 1 - 2 * d_bits
    competed = sign * (nearest - metrics[0]) - llr
    values = np.where(nearest >= 0, np.clip(competed, -EXT_LIMIT, EXT_LIMIT), sign * beta)
    return values.astype(np.int64)


def competition(llr, d, candidates):
    """(competitors, ties): the words of C other than d, and the bits whose value has D = 0."""
    words, metrics, nearest = _nearest(_check_llr(llr), d, candidates)
    return len(words) - 1, int(((nearest >= 0) & (nearest == metrics[0])).sum())


def soft_competition(llr, result):
    """competition() of an OK SoftResult, with the candidate set of soft_extrinsic."""
    if result.status != "OK":
        raise ValueError("extrinsic is defined for OK words only")
    return competition(llr, result.word, result.trace[-1].candidates)


def hard_extrinsic(llr, d, beta):
    return extrinsic_word(llr, d, [], beta)


def soft_extrinsic(llr, result, beta):
    """Extrinsic of an OK SoftResult: d = result.word, C adds the last pass's kept candidates."""
    if result.status != "OK":
        raise ValueError("extrinsic is defined for OK words only")
    return extrinsic_word(llr, result.word, result.trace[-1].candidates, beta)


# layout

def slot_address(ext_base, seq, ring):
    return ext_base + SLOT_BYTES * (seq % ring)


def slot_bytes(values):
    """The n x 8 bytes of a slot, byte 8j + b holding e(j, b) in two's complement."""
    values = np.asarray(values, dtype=np.int64)
    if values.ndim != 2 or values.shape[1] != 8:
        raise ValueError("values must be (n, 8)")
    if values.size and (values.min() < -EXT_LIMIT or values.max() > EXT_LIMIT):
        raise ValueError("value outside -127..127")
    return bytes(int(v) & 0xFF for v in values.reshape(-1))


def slot_values(data):
    """Inverse of slot_bytes: signed (n, 8) array from n x 8 bytes."""
    raw = np.frombuffer(bytes(data), dtype=np.int8).astype(np.int64)
    if raw.size % 8:
        raise ValueError("slot content is not a whole number of symbols")
    return raw.reshape(-1, 8)


def word_beats(n):
    return (n + 1) // 2


def bursts(ext_base, seq, ring, n):
    """Expected bursts of one word: list of (address, awlen, strobes per beat)."""
    base = slot_address(ext_base, seq, ring)
    beats = word_beats(n)
    out = []
    for chunk, first in enumerate(range(0, beats, CHUNK_BEATS)):
        count = min(CHUNK_BEATS, beats - first)
        strobes = [0xFFFF] * count
        if n % 2 and first + count == beats:
            strobes[-1] = 0x00FF
        out.append((base + CHUNK_BYTES * chunk, count - 1, strobes))
    return out
