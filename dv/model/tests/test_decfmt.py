# =============================================================================
# test_decfmt.py : decimal encode and decode checks
# =============================================================================
import random
from decimal import Decimal

import pytest

from rdq_model.decfmt import (DEC32, DEC64, DEC128, DecRecord, FINITE, INF,
                              QNAN, SNAN, decode, encode, canonical,
                              to_decimal, from_decimal, record_to_decimal,
                              decimal_to_record)

FORMATS = [DEC32, DEC64, DEC128]


def _random_record(fmt, rng):
    kind = rng.choice([FINITE, FINITE, FINITE, INF, QNAN, SNAN])
    sign = rng.randrange(2)
    if kind == FINITE:
        digits = rng.randrange(0, fmt.digits + 1)
        coefficient = rng.randrange(10 ** digits) if digits else 0
        return DecRecord(FINITE, sign, coefficient,
                         rng.randrange(fmt.qmin, fmt.qmax + 1))
    if kind == INF:
        return DecRecord(INF, sign)
    return DecRecord(kind, sign, payload=rng.randrange(10 ** (fmt.digits - 1)))


# -----------------------------------------------------------------------------
# Known encodings
# -----------------------------------------------------------------------------
def test_known_decimal64():
    assert from_decimal(DEC64, Decimal("1")) == 0x2238000000000001
    assert from_decimal(DEC64, Decimal("-1.234")) == 0xA22C000000000534
    assert from_decimal(DEC64, Decimal("-0")) == 0xA238000000000000
    assert from_decimal(DEC64, Decimal("Infinity")) == 0x7800000000000000
    assert from_decimal(DEC64, Decimal("NaN")) == 0x7C00000000000000
    assert from_decimal(DEC64, Decimal("-sNaN")) == 0xFE00000000000000


def test_known_decimal128():
    largest = Decimal("9999999999999999999999999999999999E6111")
    assert from_decimal(DEC128, largest) == 0x77FFCFF3FCFF3FCFF3FCFF3FCFF3FCFF
    assert from_decimal(DEC128, Decimal("1E-6176")) == 1
    assert from_decimal(DEC128, Decimal("1")) == 0x2208 << 112 | 1


def test_exponent_limits():
    assert (DEC32.qmin, DEC32.qmax) == (-101, 90)
    assert (DEC64.qmin, DEC64.qmax) == (-398, 369)
    assert (DEC128.qmin, DEC128.qmax) == (-6176, 6111)


# -----------------------------------------------------------------------------
# Round trips
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("fmt", FORMATS, ids=lambda f: f.name)
def test_record_round_trip(fmt):
    rng = random.Random(f"roundtrip-{fmt.name}")
    kinds = set()
    for _ in range(4000):
        record = _random_record(fmt, rng)
        kinds.add(record.kind)
        word = encode(fmt, record)
        assert word >> fmt.bits == 0
        assert decode(fmt, word) == record
        value = record_to_decimal(record)
        assert decimal_to_record(value) == record
        assert from_decimal(fmt, value) == word
    assert kinds == {FINITE, INF, QNAN, SNAN}


@pytest.mark.parametrize("fmt", FORMATS, ids=lambda f: f.name)
def test_canonical_words_are_fixed_points(fmt):
    rng = random.Random(f"canonical-{fmt.name}")
    for _ in range(4000):
        word = encode(fmt, _random_record(fmt, rng))
        assert canonical(fmt, word) == word


@pytest.mark.parametrize("fmt", FORMATS, ids=lambda f: f.name)
def test_random_words_decode(fmt):
    # Every bit pattern decodes, and re-decoding its canonical form gives the
    # same record.
    rng = random.Random(f"words-{fmt.name}")
    for _ in range(4000):
        word = rng.getrandbits(fmt.bits)
        record = decode(fmt, word)
        assert decode(fmt, canonical(fmt, word)) == record


# -----------------------------------------------------------------------------
# Non-canonical inputs
# -----------------------------------------------------------------------------
def test_infinity_ignores_trailing_bits():
    word = 0xF800000000000000 | 0x00FF_FFFF_FFFF_FFFF & ~(1 << 57)
    assert decode(DEC64, word) == DecRecord(INF, 1)
    assert canonical(DEC64, word) == 0xF800000000000000


def test_nan_continuation_cleared():
    # qNaN with exponent continuation bits set below the signaling bit
    word = 0x7C00000000000000 | (0x7F << 50) | 0x005
    assert decode(DEC64, word) == DecRecord(QNAN, 0, payload=5)
    assert canonical(DEC64, word) == 0x7C00000000000005


def test_non_canonical_declet_in_coefficient():
    # 0x3FF reads as 999, canonical 0x0FF
    word = 0x2238000000000000 | 0x3FF
    assert decode(DEC64, word).coefficient == 999
    assert canonical(DEC64, word) == 0x2238000000000000 | 0x0FF


def test_non_canonical_declet_in_payload():
    word = 0x7C00000000000000 | (0x3FF << 10)
    assert decode(DEC64, word).payload == 999000
    assert canonical(DEC64, word) == 0x7C00000000000000 | (0x0FF << 10)


@pytest.mark.parametrize("fmt", FORMATS, ids=lambda f: f.name)
def test_largest_field_values_stay_in_range(fmt):
    # With DPD the largest leading digit is 9 and every declet reads at most
    # 999, so no coefficient or payload field can exceed its limit.
    trailing = (1 << (10 * fmt.declets)) - 1
    top = fmt.bits - 6
    largest = (0b11001 << top) | trailing
    assert decode(fmt, largest).coefficient == 10 ** fmt.digits - 1
    nan = (0b11111 << top) | trailing
    assert decode(fmt, nan).payload == 10 ** (fmt.digits - 1) - 1


@pytest.mark.parametrize("fmt", FORMATS, ids=lambda f: f.name)
def test_every_biased_exponent_is_valid(fmt):
    for high in range(3):
        for continuation in (0, (1 << fmt.cont_bits) - 1):
            word = ((high << 3) << (fmt.bits - 6)) | (continuation << (10 * fmt.declets))
            exponent = decode(fmt, word).exponent
            assert fmt.qmin <= exponent <= fmt.qmax


def test_encode_rejects_out_of_range():
    with pytest.raises(ValueError):
        encode(DEC64, DecRecord(FINITE, 0, 10 ** 16, 0))
    with pytest.raises(ValueError):
        encode(DEC64, DecRecord(FINITE, 0, 1, 370))
    with pytest.raises(ValueError):
        encode(DEC64, DecRecord(QNAN, 0, payload=10 ** 15))


def test_to_decimal_values():
    assert to_decimal(DEC64, 0x2238000000000001) == Decimal(1)
    assert str(to_decimal(DEC64, 0xA22C000000000534)) == "-1.234"
    assert to_decimal(DEC128, 0x77FFCFF3FCFF3FCFF3FCFF3FCFF3FCFF) == \
        Decimal("9999999999999999999999999999999999E6111")
