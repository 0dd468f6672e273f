"""Encoder and hard decoder models against galois and reedsolo."""

import sys
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np
import pytest
import reedsolo

from model import channel, encoder, hard
from model.profiles import CompiledProfile, ProfileFields

PRIMITIVE = [0x1D, 0x2B, 0x2D, 0x4D, 0x5F, 0x63, 0x65, 0x69, 0x71, 0x87, 0x8D, 0xA9, 0xC3, 0xCF, 0xE7, 0xF5]

SHAPES = [
    (255, 223, 0x1D, 0), (255, 223, 0x1D, 1), (255, 239, 0x2B, 112), (64, 48, 0x2D, 1),
    (40, 32, 0x4D, 0), (24, 22, 0x5F, 7), (33, 1, 0x63, 200), (3, 1, 0x65, 254),
    (96, 64, 0x69, 11), (200, 168, 0x71, 120), (255, 253, 0x87, 0), (17, 1, 0x8D, 5),
]


def profile(n, k, poly, fcr, depth=1):
    return CompiledProfile(ProfileFields(poly=poly, fcr=fcr, n=n, k=k, depth=depth))


# modes the fields had before this module switched them
FIELD_MODES = {}


@pytest.fixture(scope="module", autouse=True)
def restore_field_modes():
    yield
    for field, mode in FIELD_MODES.items():
        field.compile(mode)


@lru_cache(maxsize=None)
def galois_field(poly):
    """The field in galois's pure-Python mode, put back to its own mode when the module ends.

    Compiling the JIT ufuncs costs about ten seconds a field, far more than
    these few words take in Python. galois keeps one class per field, so the
    old mode is restored for the test files that use the same field later.
    """
    field = galois.GF(2**8, irreducible_poly=0x100 | poly)
    FIELD_MODES.setdefault(field, field.ufunc_mode)
    field.compile("python-calculate")
    return field


@lru_cache(maxsize=None)
def galois_code(n, k, poly, fcr):
    """Length-255 code, shortened by passing k-symbol messages."""
    gf = galois_field(poly)
    return galois.ReedSolomon(255, 255 - (n - k), field=gf, c=fcr, alpha=gf(2)), gf


def test_primitive_list_matches_galois():
    found = [poly for poly in range(0x100) if galois.Poly.Int(0x100 | poly).is_primitive()]
    assert found[:len(PRIMITIVE)] == PRIMITIVE or set(PRIMITIVE) <= set(found)
    from model.profiles import is_primitive
    assert [poly for poly in range(0x100) if is_primitive(poly)] == found


@pytest.mark.parametrize("n,k,poly,fcr", SHAPES)
def test_encoder_matches_galois_and_reedsolo(n, k, poly, fcr):
    rng = np.random.default_rng(n * 1000 + k)
    code = profile(n, k, poly, fcr)
    rs, gf = galois_code(n, k, poly, fcr)
    codec = reedsolo.RSCodec(nsym=n - k, nsize=255, fcr=fcr, prim=0x100 | poly, generator=2)
    for _ in range(5):
        message = rng.integers(0, 256, k)
        ours = encoder.encode(code, message)
        assert ours == [int(v) for v in rs.encode(gf(message))]
        assert ours == list(codec.encode(bytes(int(v) for v in message)))


@pytest.mark.parametrize("n,k,poly,fcr", SHAPES)
def test_hard_decoder_matches_galois(n, k, poly, fcr):
    rng = np.random.default_rng(n + 7 * k)
    code = profile(n, k, poly, fcr)
    rs, gf = galois_code(n, k, poly, fcr)
    t = (n - k) // 2
    for errors in list(range(t + 1)) + [t + 1, t + 2, 2 * t]:
        if errors > n:
            continue
        message = rng.integers(0, 256, k)
        sent = encoder.encode(code, message)
        llrs = channel.clean_llrs(sent, 20)
        positions = rng.choice(n, errors, replace=False)
        llrs = channel.plant_errors(llrs, sent, positions, rng, magnitude=2)
        received = hard.hard_decisions(llrs)
        result = hard.decode(code, received, hard.reliabilities(llrs), 0x18)
        decoded, corrections = rs.decode(gf(received), errors=True)
        if errors <= t:
            assert result.status == hard.STATUS_OK
            assert result.word[:k] == [int(v) for v in decoded]
            assert result.corrected == errors == int(corrections)
        else:
            # galois reports -1 for a word it cannot decode; we must never pass a wrong word as OK
            if result.status == hard.STATUS_OK:
                assert int(corrections) == result.corrected
                assert result.word[:k] == [int(v) for v in decoded]
            else:
                assert int(corrections) == -1 or result.screened or result.recheck_failed


def test_syndromes_match_galois_and_reedsolo():
    n, k, poly, fcr = 64, 48, 0x2D, 3
    code = profile(n, k, poly, fcr)
    rng = np.random.default_rng(5)
    word = rng.integers(0, 256, n)
    gf = galois_field(poly)
    expected = [int(galois.Poly(gf(word)) (gf(2) ** (fcr + i))) for i in range(n - k)]
    assert hard.syndromes(code, word) == expected
    reedsolo.init_tables(prim=0x100 | poly, generator=2, c_exp=8)
    assert hard.syndromes(code, word) == list(reedsolo.rs_calc_syndromes(bytearray(int(v) for v in word), n - k, fcr=fcr))[1:]


def test_screen_fires_only_on_reliable_corrections():
    n, k, poly, fcr = 40, 32, 0x1D, 0
    code = profile(n, k, poly, fcr)
    rng = np.random.default_rng(9)
    sent = encoder.encode(code, rng.integers(0, 256, k))
    strong = channel.plant_errors(channel.clean_llrs(sent, 20), sent, [3, 17], rng, magnitude=30)
    result = hard.decode(code, hard.hard_decisions(strong), hard.reliabilities(strong), 0x18)
    assert result.screened and result.status == hard.STATUS_FAILED and result.word[:k] == sent[:k]
    weak = channel.plant_errors(channel.clean_llrs(sent, 20), sent, [3, 17], rng, magnitude=30)
    weak[17][0] = 1 if weak[17][0] >= 0 else -1
    result = hard.decode(code, hard.hard_decisions(weak), hard.reliabilities(weak), 0x18)
    assert result.status == hard.STATUS_OK and result.corrected == 2
    clean = channel.clean_llrs(sent, 30)
    result = hard.decode(code, hard.hard_decisions(clean), hard.reliabilities(clean), 0)
    assert result.status == hard.STATUS_OK and not result.screened and result.corrected == 0


def test_awgn_quantizer_scale():
    # 0.5 nat per LSB: y = 1 at sigma^2 = 1 gives LLR 2 nat, so q = 4
    assert list(channel.quantize(np.array([4.0, 4.49, 4.5, -4.5, 70.0, -70.0]))) == [4, 4, 5, -5, 31, -32]
    rng = np.random.default_rng(1)
    llrs = channel.awgn_llrs([0x00] * 2000, 1.0, rng)
    assert abs(np.mean(llrs) - 4.0) < 0.3


sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "top"))
from codes import ENCODER_SHAPES  # noqa: E402


@pytest.mark.parametrize("poly,fcr,n,k", ENCODER_SHAPES)
def test_encoder_profiles_of_the_top_test_match_galois(poly, fcr, n, k):
    rng = np.random.default_rng(poly)
    code = profile(n, k, poly, fcr)
    rs, gf = galois_code(n, k, poly, fcr)
    message = rng.integers(0, 256, k)
    assert encoder.encode(code, message) == [int(v) for v in rs.encode(gf(message))]


def shortest_lfsrs(gf, sequence):
    """Linear complexity and every shortest connection polynomial, by exhaustive search over GF(2^8)."""
    sequence = gf(sequence)
    size = len(sequence)
    for length in range(size + 1):
        if length == 0:
            if not np.any(sequence):
                return 0, [[1]]
            continue
        if length > 2:
            raise ValueError("search limited to L <= 2")
        # every (c_1 .. c_L) with S_j = sum c_i S_(j-i) for L <= j < size
        grids = np.meshgrid(*[np.arange(256)] * length, indexing="ij")
        taps = [gf(grid.ravel()) for grid in grids]
        fits = np.ones(256 ** length, dtype=bool)
        for j in range(length, size):
            predicted = gf(np.zeros(256 ** length, dtype=int))
            for i in range(1, length + 1):
                predicted += taps[i - 1] * sequence[j - i]
            fits &= predicted == sequence[j]
        if fits.any():
            return length, [[1] + [int(tap[index]) for tap in taps] for index in np.flatnonzero(fits)]
    raise AssertionError("no connection polynomial found")


def test_locator_degree_below_linear_complexity_is_rejected():
    # RS(39,35), POLY 0xCF, FCR 18: t = 2, syndromes (0, a, a c, a c^2)
    n, k, poly, fcr = 39, 35, 0xCF, 18
    code = profile(n, k, poly, fcr)
    rs, gf = galois_code(n, k, poly, fcr)
    alpha = gf(2)
    a, c = gf(0x5A), alpha ** 5
    target = gf([0, int(a), int(a * c), int(a * c * c)])

    # error values on four positions that give those syndromes
    degrees = [38, 21, 9, 2]
    matrix = gf([[int(alpha ** ((fcr + i) * d)) for d in degrees] for i in range(n - k)])
    values = np.linalg.solve(matrix, target)
    rng = np.random.default_rng(39)
    sent = encoder.encode(code, rng.integers(0, 256, k))
    received = list(sent)
    for d, value in zip(degrees, values):
        received[n - 1 - d] ^= int(value)

    # independent syndromes, linear complexity and connection polynomial
    syndrome = [int(galois.Poly(gf(received))(alpha ** (fcr + i))) for i in range(n - k)]
    assert syndrome == [int(v) for v in target]
    length, polynomials = shortest_lfsrs(gf, syndrome)
    assert len(polynomials) == 1
    connection = polynomials[0]
    while connection[-1] == 0:
        connection.pop()
    assert (length, len(connection) - 1) == (2, 1)
    assert len(galois.berlekamp_massey(gf(syndrome)).coeffs) - 1 == length
    # its one root lies at a position below n, so a root count alone would accept it
    assert int(galois.Poly(connection[::-1], field=gf)(alpha ** -5)) == 0
    # no codeword within t: galois reports the word as not decodable
    _, corrections = rs.decode(gf(received), errors=True)
    assert int(corrections) == -1

    llrs = channel.clean_llrs(received, 20)
    result = hard.decode(code, hard.hard_decisions(llrs), hard.reliabilities(llrs), 0x18)
    assert hard.syndromes(code, received) == syndrome
    assert (result.linear_complexity, result.locator_degree) == (length, 1)
    assert result.locator_rejected and not result.recheck_failed
    assert result.status == hard.STATUS_FAILED and result.corrected == 0
    # the data slot holds the hard decisions when the locator is rejected
    assert result.word == received
