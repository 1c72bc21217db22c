# =============================================================================
# test_spec_cases.py : model against the cases the top-level tests rely on
# =============================================================================
from fractions import Fraction

from rdq_model import defs
from rdq_model.binfmt import BIN128, to_fraction
from rdq_model.decfmt import DEC64, DEC128, FINITE, DecRecord, decode, encode
from rdq_model.ops import execute

NX, UF, OF, DZ, NV = defs.NX, defs.UF, defs.OF, defs.DZ, defs.NV
D64, D128, B128 = defs.FMT_D64, defs.FMT_D128, defs.FMT_B128
MASK64 = (1 << 64) - 1


def dec(fmt, sign, coefficient, exponent):
    return encode(fmt, DecRecord(FINITE, sign, coefficient, exponent))


def b128(value):
    """Encoding of an exactly representable normal binary128 value."""
    value = Fraction(value)
    sign = 1 if value < 0 else 0
    value = abs(value)
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    significand = value / Fraction(2) ** (exponent - 112)
    assert significand.denominator == 1
    return (sign << 127) | ((exponent + 16383) << 112) | (significand.numerator & ((1 << 112) - 1))


# -----------------------------------------------------------------------------
# Decimal integer conversions
# -----------------------------------------------------------------------------
def test_125e_minus1_rne_is_12_inexact():
    for fmt, code in ((DEC64, D64), (DEC128, D128)):
        outcome = execute(defs.OP_CVTFS, code, defs.RM_RNE, dec(fmt, 0, 125, -1))
        assert (outcome.host, outcome.flags) == (12, NX)


def test_unsigned_negative_rounding_to_zero():
    minus_04 = dec(DEC64, 1, 4, -1)
    assert execute(defs.OP_CVTFU, D64, defs.RM_RNE, minus_04)[1:] == (0, NX)
    minus_06 = dec(DEC64, 1, 6, -1)
    assert execute(defs.OP_CVTFU, D64, defs.RM_RNE, minus_06)[1:] == (0, NV)
    assert execute(defs.OP_CVTFU, D64, defs.RM_RTZ, minus_06)[1:] == (0, NX)
    assert execute(defs.OP_CVTFU, D64, defs.RM_RNE, dec(DEC64, 1, 0, 3))[1:] == (0, 0)


def test_signed_boundaries():
    top = dec(DEC128, 0, (1 << 63) - 1, 0)
    assert execute(defs.OP_CVTFS, D128, defs.RM_RNE, top)[1:] == ((1 << 63) - 1, 0)
    over = dec(DEC128, 0, 1 << 63, 0)
    assert execute(defs.OP_CVTFS, D128, defs.RM_RNE, over)[1:] == ((1 << 63) - 1, NV)
    low = dec(DEC128, 1, 1 << 63, 0)
    assert execute(defs.OP_CVTFS, D128, defs.RM_RNE, low)[1:] == (1 << 63, 0)
    tie = dec(DEC128, 0, 10 * ((1 << 63) - 1) + 5, -1)
    assert execute(defs.OP_CVTFS, D128, defs.RM_RNE, tie)[1:] == ((1 << 63) - 1, NV)
    assert execute(defs.OP_CVTFS, D128, defs.RM_RTZ, tie)[1:] == ((1 << 63) - 1, NX)


def test_integer_to_decimal64_rounds_past_16_digits():
    outcome = execute(defs.OP_CVTSF, D64, defs.RM_RNE, 0, host=12345678901234567)
    record = decode(DEC64, outcome.result)
    assert (record.coefficient, record.exponent, outcome.flags) == (1234567890123457, 1, NX)
    outcome = execute(defs.OP_CVTSF, D64, defs.RM_RNE, 0, host=-5 & MASK64)
    assert decode(DEC64, outcome.result) == DecRecord(FINITE, 1, 5, 0)
    outcome = execute(defs.OP_CVTUF, D128, defs.RM_RNE, 0, host=MASK64)
    assert decode(DEC128, outcome.result) == DecRecord(FINITE, 0, MASK64, 0)


# -----------------------------------------------------------------------------
# FMA
# -----------------------------------------------------------------------------
def test_fma_low_carry_exact():
    one_ulp = b128(1 + Fraction(1, 2 ** 112))
    addend = b128(Fraction(1, 2 ** 112) - Fraction(1, 2 ** 224))
    outcome = execute(defs.OP_FMA, B128, defs.RM_RTZ, one_ulp, one_ulp, addend)
    assert outcome.result == b128(1 + Fraction(3, 2 ** 112))
    assert outcome.flags == 0


def test_fma_addend_far_above_is_exact():
    outcome = execute(defs.OP_FMA, B128, defs.RM_RNE, b128(1), b128(1), b128(2 ** 100))
    assert (outcome.result, outcome.flags) == (b128(2 ** 100 + 1), 0)


def test_fma_cancel_to_subnormal():
    low = Fraction(1, 2 ** 16382)
    outcome = execute(defs.OP_FMA, B128, defs.RM_RNE, b128(1 + Fraction(1, 2 ** 112)),
                      b128(low), b128(-low))
    assert (outcome.result, outcome.flags) == (1, 0)
    outcome = execute(defs.OP_FMA, B128, defs.RM_RTZ,
                      b128(1 + Fraction(1, 2 ** 60) + Fraction(1, 2 ** 112)),
                      b128(low * (1 + Fraction(1, 2 ** 112))), b128(-low))
    assert outcome.flags == UF | NX
    assert to_fraction(BIN128, outcome.result) < low


def test_fma_invalid_with_quiet_nan_addend():
    inf = 0x7FFF << 112
    outcome = execute(defs.OP_FMA, B128, defs.RM_RNE, 0, inf, BIN128.default_nan | 5)
    assert (outcome.result, outcome.flags) == (BIN128.default_nan, NV)


# -----------------------------------------------------------------------------
# Decimal multiply and divide
# -----------------------------------------------------------------------------
def test_decimal_multiply_fold_down_and_exponent():
    outcome = execute(defs.OP_MUL, D64, defs.RM_RNE, dec(DEC64, 0, 1, 369), dec(DEC64, 0, 1, 3))
    assert decode(DEC64, outcome.result) == DecRecord(FINITE, 0, 1000, 369)
    assert outcome.flags == 0
    outcome = execute(defs.OP_MUL, D64, defs.RM_RNE, dec(DEC64, 0, 12, -2), dec(DEC64, 1, 3, -5))
    assert decode(DEC64, outcome.result) == DecRecord(FINITE, 1, 36, -7)


def test_decimal_multiply_tie_in_every_mode():
    a = dec(DEC64, 0, 5000000000000001, -3)
    five = dec(DEC64, 0, 5, 0)
    expected = {defs.RM_RNE: 2500000000000000, defs.RM_RTZ: 2500000000000000,
                defs.RM_RUP: 2500000000000001, defs.RM_RDN: 2500000000000000,
                defs.RM_RNA: 2500000000000001}
    for rm, coefficient in expected.items():
        outcome = execute(defs.OP_MUL, D64, rm, a, five)
        assert decode(DEC64, outcome.result).coefficient == coefficient
        assert outcome.flags == NX


def test_decimal_divide_preferred_exponent():
    outcome = execute(defs.OP_DIV, D64, defs.RM_RNE, dec(DEC64, 0, 12, -2), dec(DEC64, 0, 4, -5))
    assert decode(DEC64, outcome.result) == DecRecord(FINITE, 0, 3, 3)
    outcome = execute(defs.OP_DIV, D128, defs.RM_RNE, dec(DEC128, 0, 100, 0), dec(DEC128, 0, 4, 0))
    assert decode(DEC128, outcome.result) == DecRecord(FINITE, 0, 25, 0)


def test_early_commit_table_examples_do_not_trap():
    # Refused by the table, yet exact: the enabled flag is not raised
    outcome = execute(defs.OP_DIV, B128, defs.RM_RNE, b128(2 ** 16383), b128(Fraction(3, 2)))
    assert outcome.flags & OF == 0
    outcome = execute(defs.OP_DIV, B128, defs.RM_RNE, b128(Fraction(1, 2 ** 16382)), b128(2))
    assert outcome.flags == 0
    outcome = execute(defs.OP_DIV, D128, defs.RM_RNE, dec(DEC128, 0, 1, 6111), dec(DEC128, 0, 1, -33))
    assert outcome.flags == 0
    assert execute(defs.OP_SQRT, B128, defs.RM_RNE, b128(4)).flags == 0
