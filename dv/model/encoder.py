"""Systematic encoder and the encoder port's message rules."""

from dataclasses import dataclass, field


def parity(profile, message):
    """Remainder of m(x) x^(n-k) by g(x), highest degree first."""
    gf = profile.gf
    gen = profile.generator[1:]
    remainder = [0] * profile.nk
    for symbol in message:
        feedback = int(symbol) ^ remainder[0]
        remainder = remainder[1:] + [0]
        if feedback:
            for i, coefficient in enumerate(gen):
                remainder[i] ^= int(gf.mul(feedback, coefficient))
    return remainder


def encode(profile, message):
    message = [int(symbol) for symbol in message]
    if len(message) != profile.k:
        raise ValueError(f"message of {len(message)} bytes for k = {profile.k}")
    return message + parity(profile, message)


@dataclass
class EncoderResult:
    codewords: list = field(default_factory=list)
    length_errors: int = 0
    invalid: int = 0


def encoder_port(table, messages):
    """Codewords the port sends for messages given as (profile index, bytes, tlast on the final byte).

    Each message is one tlast-terminated run of input bytes. Profiles are taken from
    ``table`` as they are when the message starts.
    """
    result = EncoderResult()
    for index, data in messages:
        profile = table.snapshot(index)
        if profile is None:
            result.invalid += 1
            continue
        data = [int(byte) for byte in data]
        if len(data) != profile.k:
            result.length_errors += 1
        message = (data + [0] * profile.k)[:profile.k]
        result.codewords.append(encode(profile, message))
    return result
