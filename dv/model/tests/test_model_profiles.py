"""Profile compile rules and the record layout."""

import galois
import pytest

from model import profiles, records
from model.profiles import ProfileFields, reject_reason

BASE = ProfileFields(poly=0x1D, fcr=0, n=255, k=223, depth=8, max_list=1)


@pytest.mark.parametrize("changes,reason", [
    ({}, 0),
    ({"n": 1, "k": 0}, 1),
    ({"n": 0, "k": 0, "depth": 0, "poly": 0}, 1),
    ({"n": 40, "k": 33}, 2),
    ({"n": 40, "k": 40}, 3),
    ({"n": 100, "k": 64}, 3),
    ({"n": 10, "k": 12}, 3),
    ({"n": 2, "k": 0}, 4),
    ({"n": 32, "k": 0}, 4),
    ({"depth": 0}, 5),
    ({"depth": 9}, 5),
    ({"poly": 0x1C}, 6),
    ({"poly": 0x1B}, 6),
    ({"max_list": 5}, 7),
    ({"n": 3, "k": 1}, 0),
    ({"n": 33, "k": 1}, 0),
])
def test_reject_reasons(changes, reason):
    assert reject_reason(BASE.with_(**changes)) == reason


def test_primitive_rule_matches_galois():
    for poly in range(256):
        expected = bool(poly & 1) and galois.Poly.Int(0x100 | poly).is_primitive()
        assert profiles.is_primitive(poly) == expected


def test_generator_matches_galois():
    for poly, fcr in ((0x1D, 0), (0x2B, 1), (0x87, 120)):
        code = profiles.CompiledProfile(BASE.with_(poly=poly, fcr=fcr))
        gf = galois.GF(2**8, irreducible_poly=0x100 | poly)
        rs = galois.ReedSolomon(255, 223, field=gf, c=fcr)
        assert code.generator == [int(c) for c in rs.generator_poly.coeffs]


def test_register_images_round_trip():
    fields = ProfileFields(poly=0x2B, fcr=0x70, n=0xFF, k=0xDF, depth=8, budget=0x5A5, max_list=4,
                           stop_rule=1, overload=1)
    assert fields.pcode == 0xDFFF702B
    assert fields.psoft == 0x034_5A5_08 | 0 or fields.psoft == (8 | 0x5A5 << 8 | 4 << 20 | 1 << 24 | 1 << 25)
    assert ProfileFields.from_registers(fields.pcode, fields.psoft) == fields


def test_record_layout_by_hand():
    record = records.Record(seq=0x12345678, tag=0xBEEF, cw=5, profile=0xA, status=1, path=3, copies=4,
                            flags=0x55, corrected=0x21, list_size=4, passes=9, k=223)
    image = record.to_bytes()
    assert image[0:4] == bytes([0x78, 0x56, 0x34, 0x12])
    assert image[4:6] == bytes([0xEF, 0xBE])
    assert image[6] == 0x05 | 0xA << 4
    assert image[7] == 1 | 3 << 2 | 4 << 4
    assert image[8] == 0x55
    assert image[9] == 0x21
    assert image[10] == 4 | 9 << 4
    assert image[11] == 223
    assert image[12:] == bytes(4)
    assert records.Record.unpack(image) == record
    assert records.reserved_bits(1 << 51) == 1 << 51
    assert records.reserved_bits(image) == 0
