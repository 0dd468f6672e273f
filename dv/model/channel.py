"""BPSK over AWGN with 6-bit LLRs in the port's units, and planted-error words."""

import numpy as np

LLR_MIN = -32
LLR_MAX = 31
LLR_LSB_NATS = 0.5


def symbol_bits(symbols):
    symbols = np.asarray(symbols, dtype=np.int64)
    return (symbols[:, None] >> np.arange(8)) & 1


def quantize(u):
    q = np.sign(u) * np.floor(np.abs(u) + 0.5)
    return np.clip(q, LLR_MIN, LLR_MAX).astype(np.int64)


def awgn_llrs(symbols, sigma, rng):
    """n x 8 LLRs of BPSK (bit 0 sent as +1) over AWGN of standard deviation sigma."""
    sent = 1.0 - 2.0 * symbol_bits(symbols)
    received = sent + rng.normal(0.0, sigma, sent.shape)
    return quantize((2.0 * received / sigma**2) / LLR_LSB_NATS)


def clean_llrs(symbols, magnitude=20):
    """Noise-free LLRs of one magnitude (1 to 31)."""
    return np.where(symbol_bits(symbols) == 1, -magnitude, magnitude).astype(np.int64)


def plant_errors(llrs, symbols, positions, rng, magnitude=None):
    """Replace the symbols at ``positions`` by other values, returning the new LLRs.

    The new symbol's bits get ``magnitude`` (a random 1 to 31 when None), so the
    position's reliability is under the caller's control.
    """
    llrs = np.array(llrs, dtype=np.int64)
    for position in positions:
        value = int(symbols[position]) ^ int(rng.integers(1, 256))
        size = int(rng.integers(1, 32)) if magnitude is None else magnitude
        llrs[position] = np.where(symbol_bits([value])[0] == 1, -size, size)
    return llrs


def pack_beat(llr_octet):
    """48-bit tdata of one symbol, bit b's LLR in [6b+5:6b]."""
    value = 0
    for bit, llr in enumerate(llr_octet):
        value |= (int(llr) & 0x3F) << (6 * bit)
    return value


def unpack_beat(tdata):
    out = []
    for bit in range(8):
        field = tdata >> (6 * bit) & 0x3F
        out.append(field - 64 if field & 0x20 else field)
    return out
