# =============================================================================
# test_dpd.py : exhaustive declet codec checks
# =============================================================================
from collections import Counter

import pytest

from rdq_model.dpd import (decode_declet, encode_declet, declet_value,
                           value_declet, is_canonical, declets_to_int,
                           int_to_declets)


def _bits(text):
    return int(text.replace(" ", ""), 2)


# Spot values worked out by hand from the decode rules, written as
# pqr stu v wxy so each can be read against the bit fields.
KNOWN = [
    ("000 000 0 000", 0),
    ("000 000 0 101", 5),
    ("000 000 1 001", 9),
    ("000 101 0 101", 55),
    ("000 111 1 001", 79),
    ("000 000 1 010", 80),
    ("000 101 1 111", 99),
    ("101 101 0 101", 555),
    ("001 111 1 111", 999),
    ("111 111 0 111", 777),
    ("000 110 1 110", 888),
    ("010 011 1 111", 839),
    ("010 010 1 111", 829),
    ("100 010 1 111", 849),
    ("100 001 1 110", 894),
    ("011 000 1 100", 902),
]

# Declets with pq != 00 in the st = 11 form, and what they decode to.
NON_CANONICAL = [
    ("111 111 1 111", 999),
    ("010 111 1 110", 898),
    ("100 111 1 111", 899),
    ("011 110 1 111", 989),
    ("110 110 1 110", 888),
]


def test_known_encodings():
    for bits, value in KNOWN:
        assert declet_value(_bits(bits)) == value, bits
        assert value_declet(value) == _bits(bits), value


def test_known_non_canonical():
    for bits, value in NON_CANONICAL:
        assert declet_value(_bits(bits)) == value, bits
        assert not is_canonical(_bits(bits))
        assert value_declet(value) != _bits(bits)


def test_round_trip_all_values():
    for value in range(1000):
        declet = value_declet(value)
        assert 0 <= declet < 1024
        assert declet_value(declet) == value


def test_all_declets_decode_to_digits():
    for declet in range(1024):
        digits = decode_declet(declet)
        assert all(0 <= digit <= 9 for digit in digits)


def test_non_canonical_count():
    non_canonical = [d for d in range(1024) if not is_canonical(d)]
    assert len(non_canonical) == 24
    for declet in non_canonical:
        assert value_declet(declet_value(declet)) != declet
        # all sit in the v=1, wx=11, st=11 form with pq not 00
        assert declet & 0b0001101110 == 0b0001101110
        assert declet >> 8 != 0


def test_one_canonical_declet_per_value():
    canonical = Counter(declet_value(d) for d in range(1024) if is_canonical(d))
    assert sorted(canonical) == list(range(1000))
    assert set(canonical.values()) == {1}


def test_decode_is_onto_with_expected_multiplicity():
    counts = Counter(declet_value(d) for d in range(1024))
    assert len(counts) == 1000
    heavy = {value for value, count in counts.items() if count == 4}
    assert heavy == {100 * h + 10 * t + u for h in (8, 9) for t in (8, 9)
                     for u in (8, 9)}
    assert sum(counts.values()) == 1024


def test_small_digits_are_plain_bcd():
    for value in range(800):
        hundreds, tens, units = value // 100, value // 10 % 10, value % 10
        if max(hundreds, tens, units) < 8:
            expected = (hundreds << 7) | (tens << 4) | units
            assert encode_declet(hundreds, tens, units) == expected


def test_multi_declet_fields():
    value = 1234567890123456789012345678901234
    field = int_to_declets(value, 12)
    assert declets_to_int(field, 12) == value
    assert field >> 120 == 0


def test_out_of_range_inputs():
    with pytest.raises(ValueError):
        decode_declet(1024)
    with pytest.raises(ValueError):
        encode_declet(10, 0, 0)
