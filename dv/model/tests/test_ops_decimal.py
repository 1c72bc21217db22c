# =============================================================================
# test_ops_decimal.py : decimal operation and flag checks
# =============================================================================
import decimal
import itertools
from decimal import Decimal

import pytest

from rdq_model import defs
from rdq_model.decfmt import DEC32, DEC64, DEC128, from_decimal, to_decimal
from rdq_model.ops import execute, decimal_flags

NX, UF, OF, DZ, NV = defs.NX, defs.UF, defs.OF, defs.DZ, defs.NV
D64, D128 = defs.FMT_D64, defs.FMT_D128
FORMAT = {D64: DEC64, D128: DEC128, defs.FMT_D32: DEC32}


def word(fmt_code, text):
    return from_decimal(FORMAT[fmt_code], Decimal(text))


def run(opcode, fmt_code, *texts, rm=defs.RM_RNE, host=0, result_fmt=None):
    words = [word(fmt_code, text) for text in texts] + [0] * (3 - len(texts))
    outcome = execute(opcode, fmt_code, rm, *words, host=host)
    value = None
    if outcome.result is not None:
        target = fmt_code if result_fmt is None else result_fmt
        value = to_decimal(FORMAT[target], outcome.result)
    return value, outcome.host, outcome.flags


def same(value, text):
    """Equal in value, sign and exponent (NaNs by their text)."""
    return str(value) == str(Decimal(text)) and value.as_tuple() == Decimal(text).as_tuple()


# -----------------------------------------------------------------------------
# Flags written from the standard
# -----------------------------------------------------------------------------
def test_overflow_decimal128():
    largest = "9999999999999999999999999999999999E6111"
    value, _, flags = run(defs.OP_ADD, D128, largest, "1E6111")
    assert flags == OF | NX
    assert value == Decimal("Infinity")

    value, _, flags = run(defs.OP_ADD, D128, largest, "1E6111", rm=defs.RM_RTZ)
    assert flags == OF | NX
    assert same(value, largest)

    value, _, flags = run(defs.OP_SUB, D128, "-" + largest, "1E6111", rm=defs.RM_RUP)
    assert flags == OF | NX
    assert same(value, "-" + largest)


def test_underflow_to_zero():
    value, _, flags = run(defs.OP_DIV, D128, "1E-6176", "2")
    assert flags == UF | NX
    assert value == 0 and value.as_tuple().exponent == -6176


def test_exact_subnormal_raises_nothing():
    value, _, flags = run(defs.OP_DIV, D128, "2E-6176", "2")
    assert flags == 0
    assert same(value, "1E-6176")
    value, _, flags = run(defs.OP_MUL, D64, "3E-390", "1E-5")
    assert flags == 0
    assert same(value, "3E-395")


def test_tininess_before_rounding():
    # The exact product 999999999999999999E-401 is below 1E-383 and rounds up
    # to it. Tiny before rounding, so underflow is raised with inexact.
    value, _, flags = run(defs.OP_MUL, D64, "999999999E-200", "1000000001E-201")
    assert flags == UF | NX
    assert value == Decimal("1E-383")


def test_python_underflow_matches_tininess_before_rounding():
    context = DEC64.context()
    context.multiply(Decimal("999999999E-200"), Decimal("1000000001E-201"))
    assert context.flags[decimal.Underflow]
    assert context.flags[decimal.Subnormal]
    context = DEC64.context()
    context.multiply(Decimal("3E-390"), Decimal("1E-5"))
    assert not context.flags[decimal.Underflow]
    assert context.flags[decimal.Subnormal]


def test_flag_mapping_ignores_clamped_rounded_subnormal():
    context = DEC64.context()
    context.create_decimal(Decimal("1E384"))
    context.create_decimal(Decimal("1E-390"))
    context.create_decimal(Decimal("12345678901234560"))
    assert context.flags[decimal.Clamped]
    assert context.flags[decimal.Subnormal]
    assert context.flags[decimal.Rounded]
    assert decimal_flags(context) == 0


def test_divide_by_zero_and_invalid():
    value, _, flags = run(defs.OP_DIV, D64, "-5", "0")
    assert flags == DZ
    assert value == Decimal("-Infinity")
    value, _, flags = run(defs.OP_DIV, D64, "0", "0")
    assert flags == NV
    assert same(value, "NaN")
    value, _, flags = run(defs.OP_SUB, D64, "Infinity", "Infinity")
    assert flags == NV
    assert same(value, "NaN")
    value, _, flags = run(defs.OP_MUL, D128, "-0", "Infinity")
    assert flags == NV
    assert same(value, "NaN")


def test_inexact_and_rounding_modes():
    cases = [
        (defs.RM_RNE, "0.6666666666666667"),
        (defs.RM_RTZ, "0.6666666666666666"),
        (defs.RM_RUP, "0.6666666666666667"),
        (defs.RM_RDN, "0.6666666666666666"),
        (defs.RM_RNA, "0.6666666666666667"),
    ]
    for rm, expected in cases:
        value, _, flags = run(defs.OP_DIV, D64, "2", "3", rm=rm)
        assert flags == NX
        assert same(value, expected), rm
    value, _, _ = run(defs.OP_ADD, D64, "1234567890123456", "0.5", rm=defs.RM_RNE)
    assert value == Decimal("1234567890123456")
    value, _, _ = run(defs.OP_ADD, D64, "1234567890123456", "0.5", rm=defs.RM_RNA)
    assert value == Decimal("1234567890123457")


def test_division_by_infinity_gives_qmin():
    value, _, flags = run(defs.OP_DIV, D64, "7", "-Infinity")
    assert flags == 0
    assert same(value, "-0E-398")


# -----------------------------------------------------------------------------
# Exponents and zeros
# -----------------------------------------------------------------------------
def test_preferred_exponents():
    assert same(run(defs.OP_ADD, D64, "1.00", "2.0")[0], "3.00")
    assert same(run(defs.OP_MUL, D64, "1.5", "2.0")[0], "3.00")
    assert same(run(defs.OP_DIV, D64, "6.00", "2")[0], "3.00")
    assert same(run(defs.OP_DIV, D64, "1", "4")[0], "0.25")


def test_clamp_fold_down():
    value, _, flags = run(defs.OP_MUL, D64, "1E200", "1E169")
    assert flags == 0
    assert value.as_tuple().exponent == 369 and value == Decimal("1E369")
    value, _, flags = run(defs.OP_MUL, D64, "1E200", "1E180")
    assert flags == 0
    assert value.as_tuple() == Decimal("100000000000E369").as_tuple()
    value, _, flags = run(defs.OP_MUL, D64, "1E200", "1E185")
    assert flags == OF | NX


def test_exact_zero_signs():
    assert same(run(defs.OP_ADD, D64, "1", "-1")[0], "0")
    assert same(run(defs.OP_ADD, D64, "1", "-1", rm=defs.RM_RDN)[0], "-0")
    assert same(run(defs.OP_ADD, D64, "-0", "-0")[0], "-0")
    assert same(run(defs.OP_SUB, D64, "0", "0", rm=defs.RM_RDN)[0], "-0")


# -----------------------------------------------------------------------------
# NaNs
# -----------------------------------------------------------------------------
NANS = ["NaN", "-NaN7", "sNaN", "-sNaN12", "sNaN99", "NaN3", "1", "-Infinity"]


def _expected_nan(first, second):
    for text in (first, second):
        if "sNaN" in text:
            return text.replace("sNaN", "NaN"), NV
    for text in (first, second):
        if "NaN" in text:
            return text, 0
    return None


@pytest.mark.parametrize("opcode", [defs.OP_ADD, defs.OP_SUB, defs.OP_MUL,
                                    defs.OP_DIV, defs.OP_QUANT])
def test_nan_propagation(opcode):
    for first, second in itertools.product(NANS, repeat=2):
        expected = _expected_nan(first, second)
        if expected is None:
            continue
        value, _, flags = run(opcode, D128, first, second)
        assert same(value, expected[0]), (first, second)
        assert flags == expected[1]


def test_python_nan_rule_agrees():
    # The spec rule is coded in the model; Python's own results match it for
    # the arithmetic operations.
    context = DEC128.context()
    for first, second in itertools.product(NANS, repeat=2):
        expected = _expected_nan(first, second)
        if expected is None:
            continue
        for function in (context.add, context.multiply, context.divide):
            assert same(function(Decimal(first), Decimal(second)), expected[0])


def test_nan_result_is_canonical():
    source = 0x7E00_0000_0000_0000 | (0x3F << 50) | 0x3FF
    outcome = execute(defs.OP_ADD, D64, 0, source, word(D64, "1"))
    assert outcome.result == 0x7C00_0000_0000_0000 | 0x0FF
    assert outcome.flags == NV


# -----------------------------------------------------------------------------
# Compare, min, max, class, sameQuantum
# -----------------------------------------------------------------------------
def test_compare_codes():
    assert run(defs.OP_CMPQ, D64, "1.0", "1")[1] == defs.CMP_EQ
    assert run(defs.OP_CMPQ, D64, "-0", "0")[1] == defs.CMP_EQ
    assert run(defs.OP_CMPQ, D64, "1", "2")[1] == defs.CMP_LT
    assert run(defs.OP_CMPQ, D64, "Infinity", "2")[1] == defs.CMP_GT
    assert run(defs.OP_CMPQ, D64, "NaN", "2")[1:] == (defs.CMP_UN, 0)
    assert run(defs.OP_CMPQ, D64, "1", "sNaN")[1:] == (defs.CMP_UN, NV)
    assert run(defs.OP_CMPS, D64, "NaN", "2")[1:] == (defs.CMP_UN, NV)
    assert run(defs.OP_CMPS, D64, "1", "2")[1:] == (defs.CMP_LT, 0)


def test_min_max():
    assert same(run(defs.OP_MIN, D64, "NaN", "3")[0], "3")
    assert same(run(defs.OP_MAX, D64, "3", "-NaN5")[0], "3")
    assert run(defs.OP_MIN, D64, "NaN", "3")[2] == 0
    value, _, flags = run(defs.OP_MIN, D64, "3", "-sNaN5")
    assert same(value, "-NaN5") and flags == NV
    assert same(run(defs.OP_MAX, D64, "NaN1", "NaN2")[0], "NaN1")
    assert same(run(defs.OP_MIN, D64, "0", "-0")[0], "-0")
    assert same(run(defs.OP_MAX, D64, "-0", "0")[0], "0")
    assert same(run(defs.OP_MIN, D64, "1.0", "1")[0], "1.0")
    assert same(run(defs.OP_MAX, D64, "1.0", "1")[0], "1")
    assert same(run(defs.OP_MIN, D64, "-1.0", "-1")[0], "-1")
    assert same(run(defs.OP_MAX, D64, "-1.0", "-1")[0], "-1.0")
    assert same(run(defs.OP_MIN, D64, "-2", "1")[0], "-2")


def test_class_codes():
    cases = [("sNaN", defs.CLS_SNAN), ("-NaN", defs.CLS_QNAN),
             ("-Infinity", defs.CLS_NINF), ("-1", defs.CLS_NNORM),
             ("-1E-390", defs.CLS_NSUB), ("-0", defs.CLS_NZERO),
             ("0E-398", defs.CLS_PZERO), ("1E-398", defs.CLS_PSUB),
             ("1E-383", defs.CLS_PNORM), ("9999999999999999E-398", defs.CLS_PNORM),
             ("999999999999999E-398", defs.CLS_PSUB),
             ("Infinity", defs.CLS_PINF)]
    for text, code in cases:
        assert run(defs.OP_CLASS, D64, text)[1:] == (code, 0), text


def test_same_quantum():
    assert run(defs.OP_SAMEQ, D64, "1.0", "2.5")[1] == 1
    assert run(defs.OP_SAMEQ, D64, "1.0", "2.50")[1] == 0
    assert run(defs.OP_SAMEQ, D64, "NaN", "sNaN")[1:] == (1, 0)
    assert run(defs.OP_SAMEQ, D64, "Infinity", "-Infinity")[1] == 1
    assert run(defs.OP_SAMEQ, D64, "Infinity", "NaN")[1] == 0
    assert run(defs.OP_SAMEQ, D64, "1", "NaN")[1] == 0


# -----------------------------------------------------------------------------
# Quantize, round to integral, scaleB, logB
# -----------------------------------------------------------------------------
def test_quantize():
    assert run(defs.OP_QUANT, D64, "1.2345", "0.01")[0::2] == (Decimal("1.23"), NX)
    assert same(run(defs.OP_QUANT, D64, "1.2", "0.001")[0], "1.200")
    value, _, flags = run(defs.OP_QUANT, D64, "1234567890123456", "0.1")
    assert same(value, "NaN") and flags == NV
    value, _, flags = run(defs.OP_QUANT, D64, "Infinity", "1")
    assert same(value, "NaN") and flags == NV
    assert run(defs.OP_QUANT, D64, "-Infinity", "Infinity")[0::2] == (Decimal("-Infinity"), 0)
    value, _, flags = run(defs.OP_QUANT, D64, "1.5E-397", "1E-398")
    assert flags == 0 and same(value, "15E-398")
    value, _, flags = run(defs.OP_QUANT, D64, "1.56E-396", "1E-397")
    assert flags == NX and same(value, "16E-397")


def test_round_to_integral():
    assert run(defs.OP_RINT, D64, "2.5")[0::2] == (Decimal(2), 0)
    assert run(defs.OP_RINTX, D64, "2.5")[0::2] == (Decimal(2), NX)
    assert run(defs.OP_RINT, D64, "2.5", rm=defs.RM_RNA)[0] == Decimal(3)
    assert same(run(defs.OP_RINT, D64, "-0.4")[0], "-0")
    assert same(run(defs.OP_RINTX, D64, "1.00E+3")[0], "1.00E+3")
    assert run(defs.OP_RINTX, D64, "3.0")[0::2] == (Decimal(3), 0)
    assert run(defs.OP_RINT, D64, "sNaN4")[2] == NV


def test_scaleb():
    assert same(run(defs.OP_SCALEB, D64, "1.5", host=3)[0], "1.5E3")
    value, _, flags = run(defs.OP_SCALEB, D64, "1", host=(1 << 63) - 1)
    assert value == Decimal("Infinity") and flags == OF | NX
    value, _, flags = run(defs.OP_SCALEB, D64, "1", host=1 << 63)
    assert value == 0 and flags == UF | NX
    value, _, flags = run(defs.OP_SCALEB, D128, "-1", host=(-12357) & ((1 << 64) - 1))
    assert same(value, "-0E-6176") and flags == UF | NX
    value, _, flags = run(defs.OP_SCALEB, D64, "0", host=(-1000) & ((1 << 64) - 1))
    assert same(value, "0E-398") and flags == 0
    assert run(defs.OP_SCALEB, D64, "-Infinity", host=5)[0] == Decimal("-Infinity")
    value, _, flags = run(defs.OP_SCALEB, D64, "1E-398", host=782)
    assert flags == 0 and value == Decimal("1E384")
    assert run(defs.OP_SCALEB, D64, "1E-398", host=783)[2] == OF | NX


def test_logb():
    assert same(run(defs.OP_LOGB, D64, "1234.5")[0], "3")
    assert same(run(defs.OP_LOGB, D64, "-0.001")[0], "-3")
    assert same(run(defs.OP_LOGB, D128, "1E-6176")[0], "-6176")
    value, _, flags = run(defs.OP_LOGB, D64, "-0")
    assert value == Decimal("-Infinity") and flags == DZ
    value, _, flags = run(defs.OP_LOGB, D64, "-Infinity")
    assert value == Decimal("Infinity") and flags == 0


# -----------------------------------------------------------------------------
# Sign operations
# -----------------------------------------------------------------------------
def test_sign_operations_keep_bits():
    snan = 0x7E00_0000_0000_03FF | (0x3F << 50)
    assert execute(defs.OP_NEG, D64, 0, snan).result == snan | (1 << 63)
    assert execute(defs.OP_NEG, D64, 0, snan).flags == 0
    upper = 0xABCD << 80
    assert execute(defs.OP_ABS, D64, 0, upper | snan | (1 << 63)).result == snan
    assert execute(defs.OP_CPSGN, D128, 0, 0x3FF, 1 << 127).result == (1 << 127) | 0x3FF
    assert execute(defs.OP_CPSGN, D64, 0, 0x3FF, 1 << 127).result == 0x3FF


# -----------------------------------------------------------------------------
# Conversions
# -----------------------------------------------------------------------------
def test_widen_and_narrow():
    value, _, flags = run(defs.OP_CVTW, defs.FMT_D32, "-1.234567E-95", result_fmt=D64)
    assert flags == 0 and same(value, "-1.234567E-95")
    value, _, flags = run(defs.OP_CVTN, D64, "1234567890123456", result_fmt=defs.FMT_D32)
    assert flags == NX and same(value, "1.234568E+15")
    value, _, flags = run(defs.OP_CVTN, D64, "1000000000000000", result_fmt=defs.FMT_D32)
    assert flags == 0 and same(value, "1.000000E+15")
    value, _, flags = run(defs.OP_CVTN, D128, "1E385", result_fmt=D64)
    assert flags == OF | NX and value == Decimal("Infinity")
    value, _, flags = run(defs.OP_CVTN, D128, "1.5E-398", result_fmt=D64)
    assert flags == UF | NX and same(value, "2E-398")
    value, _, flags = run(defs.OP_CVTW, D64, "-sNaN123", result_fmt=D128)
    assert flags == NV and same(value, "-NaN123")


def test_narrow_nan_payload():
    value, _, flags = run(defs.OP_CVTN, D64, "NaN999999", result_fmt=defs.FMT_D32)
    assert flags == 0 and same(value, "NaN999999")
    value, _, flags = run(defs.OP_CVTN, D64, "-sNaN1000001", result_fmt=defs.FMT_D32)
    assert flags == NV and same(value, "-NaN")
    value, _, flags = run(defs.OP_CVTN, D128, "NaN" + "1" * 16, result_fmt=D64)
    assert flags == 0 and same(value, "NaN")
    value, _, flags = run(defs.OP_CVTN, D128, "NaN" + "1" * 15, result_fmt=D64)
    assert flags == 0 and same(value, "NaN" + "1" * 15)


def test_integer_to_decimal():
    assert same(run(defs.OP_CVTSF, D64, host=(-42) & ((1 << 64) - 1))[0], "-42")
    assert same(run(defs.OP_CVTSF, D64, host=0)[0], "0")
    value, _, flags = run(defs.OP_CVTSF, D64, host=(1 << 63) - 1)
    assert flags == NX and same(value, "9.223372036854776E+18")
    value, _, flags = run(defs.OP_CVTUF, D128, host=(1 << 64) - 1)
    assert flags == 0 and same(value, str((1 << 64) - 1))
    value, _, flags = run(defs.OP_CVTUF, D64, host=10 ** 19, rm=defs.RM_RTZ)
    assert flags == 0 and same(value, "1.000000000000000E+19")


def test_decimal_to_integer():
    top = (1 << 63) - 1
    cases = [
        (defs.OP_CVTFS, "2.5", defs.RM_RNE, 2, NX),
        (defs.OP_CVTFS, "2.5", defs.RM_RNA, 3, NX),
        (defs.OP_CVTFS, "-2.5", defs.RM_RDN, (-3) & ((1 << 64) - 1), NX),
        (defs.OP_CVTFS, "-2.5", defs.RM_RTZ, (-2) & ((1 << 64) - 1), NX),
        (defs.OP_CVTFS, "-2.5", defs.RM_RUP, (-2) & ((1 << 64) - 1), NX),
        (defs.OP_CVTFS, "7E2", defs.RM_RNE, 700, 0),
        (defs.OP_CVTFS, "9223372036854775807", defs.RM_RNE, top, 0),
        (defs.OP_CVTFS, "9223372036854775808", defs.RM_RNE, top, NV),
        (defs.OP_CVTFS, "-9223372036854775808", defs.RM_RNE, 1 << 63, 0),
        (defs.OP_CVTFS, "-9223372036854775809", defs.RM_RNE, 1 << 63, NV),
        (defs.OP_CVTFS, "NaN", defs.RM_RNE, top, NV),
        (defs.OP_CVTFS, "-sNaN", defs.RM_RNE, top, NV),
        (defs.OP_CVTFS, "-Infinity", defs.RM_RNE, 1 << 63, NV),
        (defs.OP_CVTFU, "-0.3", defs.RM_RNE, 0, NX),
        (defs.OP_CVTFU, "-0.7", defs.RM_RNE, 0, NV),
        (defs.OP_CVTFU, "-0.7", defs.RM_RUP, 0, NX),
        (defs.OP_CVTFU, "-0", defs.RM_RNE, 0, 0),
        (defs.OP_CVTFU, "18446744073709551615.4", defs.RM_RNE, (1 << 64) - 1, NX),
        (defs.OP_CVTFU, "18446744073709551615.5", defs.RM_RNE, (1 << 64) - 1, NV),
        (defs.OP_CVTFU, "-NaN", defs.RM_RNE, (1 << 64) - 1, NV),
        (defs.OP_CVTFU, "Infinity", defs.RM_RNE, (1 << 64) - 1, NV),
    ]
    for opcode, text, rm, host, flags in cases:
        assert run(opcode, D128, text, rm=rm)[1:] == (host, flags), (opcode, text, rm)
