# =============================================================================
# test_radix_directed.py : directed conversions between the radixes
# =============================================================================
from fractions import Fraction

import pytest

from radix_reference import (ALL_RM, B64, B128, BINARIES, D32, D64, D128, DECIMALS, RDN,
                             RM_NAMES, RNA, RNE, RTZ, RUP, TO_BINARY_OP, TO_DECIMAL_OP,
                             binary_nan_word, binary_value, binary_word_of,
                             decimal_mismatch, decimal_nan_word, decimal_zero_word,
                             infinity_word, largest_binary, overflow_is_infinite,
                             to_binary_reference, to_decimal_reference)
from rdq_model import Model, Op, Report, defs
from rdq_model.decfmt import FINITE, QNAN, SNAN, DecRecord, decode, encode
from rdq_model.dpd import decode_declet
from rdq_model.ops import execute

NX, UF, OF, NV = defs.NX, defs.UF, defs.OF, defs.NV
MASK128 = (1 << 128) - 1


def to_decimal(target, source, rm, word):
    outcome = execute(TO_DECIMAL_OP[target], source.code, rm, word)
    assert outcome.host is None
    return outcome.result, outcome.flags


def to_binary(target, source, rm, word):
    outcome = execute(TO_BINARY_OP[target], source.code, rm, word)
    assert outcome.host is None
    return outcome.result, outcome.flags


def dec(fmt, sign, coefficient, exponent):
    return encode(fmt.model, DecRecord(FINITE, sign, coefficient, exponent))


def finite(fmt, word):
    record = decode(fmt.model, word)
    assert record.kind == FINITE
    return record.sign, record.coefficient, record.exponent


def b64_of(text):
    return binary_word_of(B64, 0, abs(Fraction(float.fromhex(text))))


def binary_largest_word(fmt, sign=0):
    return (sign << (fmt.bits - 1)) | ((fmt.all_ones << fmt.fraction_bits) - 1)


def check_to_decimal(target, source, rm, word):
    """Model against the MPFR reference for one finite non-zero word."""
    result, flags = to_decimal(target, source, rm, word)
    expect = to_decimal_reference(target, word, source, rm)
    problem = decimal_mismatch(target, result, expect, flags)
    assert problem is None, (f"{source.name} {word:#x} to {target.name} {RM_NAMES[rm]}: "
                             f"{problem}")
    return result, flags


def check_to_binary(target, source, rm, sign, coefficient, exponent):
    word = dec(source, sign, coefficient, exponent)
    got = to_binary(target, source, rm, word)
    expect = to_binary_reference(target, sign, coefficient, exponent, rm)
    assert got == expect, (f"{source.name} {sign}:{coefficient}E{exponent} to {target.name} "
                           f"{RM_NAMES[rm]}: got ({got[0]:#x}, {got[1]:#x}), "
                           f"expected ({expect[0]:#x}, {expect[1]:#x})")
    return got


# -----------------------------------------------------------------------------
# Worked examples
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
@pytest.mark.parametrize("source", BINARIES, ids=lambda f: f.name)
def test_exact_results_take_exponent_nearest_zero(source, rm):
    cases = [(Fraction(1, 2), D64, (0, 5, -1)),
             (Fraction(1024), D64, (0, 1024, 0)),
             (Fraction(10) ** 22, D64, (0, 10 ** 15, 7)),
             (Fraction(10) ** 22, D32, (0, 10 ** 6, 16)),
             (Fraction(10) ** 22, D128, (0, 10 ** 22, 0)),
             (Fraction(15), D128, (0, 15, 0)),
             (Fraction(-3, 8), D32, (1, 375, -3)),
             (Fraction(1, 1 << 20), D64, (0, 95367431640625, -20))]
    for value, target, expected in cases:
        word = binary_word_of(source, int(value < 0), abs(value))
        result, flags = to_decimal(target, source, rm, word)
        assert (finite(target, result), flags) == (expected, 0), (value, target.name)


@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
@pytest.mark.parametrize("source", DECIMALS, ids=lambda f: f.name)
def test_fifteen_tenths_to_binary(source, rm):
    for coefficient, exponent in ((15, -1), (150, -2), (1500000, -6)):
        word = dec(source, 0, coefficient, exponent)
        assert to_binary(B128, source, rm, word) == (0x3FFF8 << 108, 0)
        assert to_binary(B64, source, rm, word) == (0x3FF8 << 48, 0)
        negative = dec(source, 1, coefficient, exponent)
        assert to_binary(B128, source, rm, negative) == ((1 << 127) | (0x3FFF8 << 108), 0)


def test_b128_fifteen_to_d128():
    fifteen = binary_word_of(B128, 0, Fraction(15))
    assert fifteen == 0x4002E << 108
    for rm in ALL_RM:
        result, flags = to_decimal(D128, B128, rm, fifteen)
        assert (finite(D128, result), flags) == ((0, 15, 0), 0)


# -----------------------------------------------------------------------------
# Single rounding
# -----------------------------------------------------------------------------
# 0x1.3c0c9d9d3458bp+0 is 1.23456749999999959..., just below a D32 tie, and
# 0x1.000008637bd06p+0 is 1.00000050000000006..., just above one. Rounding
# through 16 digits first would land on the ties and round both the wrong way
# under RNE.
@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
def test_b64_to_d32_rounds_once(rm):
    below = {RNE: 1234567, RTZ: 1234567, RUP: 1234568, RDN: 1234567, RNA: 1234567}
    above = {RNE: 1000001, RTZ: 1000000, RUP: 1000001, RDN: 1000000, RNA: 1000001}
    for text, expected in (("0x1.3c0c9d9d3458bp+0", below), ("0x1.000008637bd06p+0", above)):
        word = b64_of(text)
        result, flags = check_to_decimal(D32, B64, rm, word)
        assert (finite(D32, result), flags) == ((0, expected[rm], -6), NX), text


def test_decimal_ties_to_binary():
    # 2^53 + 1 lies halfway between two binary64 neighbours
    tie = (1 << 53) + 1
    expected = {RNE: 1 << 53, RTZ: 1 << 53, RUP: tie + 1, RDN: 1 << 53, RNA: tie + 1}
    for rm in ALL_RM:
        result, flags = check_to_binary(B64, D64, rm, 0, tie, 0)
        assert (binary_value(B64, result), flags) == (expected[rm], NX)
    negative = {RNE: -(1 << 53), RTZ: -(1 << 53), RUP: -(1 << 53), RDN: -(tie + 1),
                RNA: -(tie + 1)}
    for rm in ALL_RM:
        result, flags = check_to_binary(B64, D64, rm, 1, tie, 0)
        assert (binary_value(B64, result), flags) == (negative[rm], NX)


# -----------------------------------------------------------------------------
# Overflow and underflow per pair
# -----------------------------------------------------------------------------
TO_DECIMAL_BOTH = [(B128, D32), (B128, D64), (B64, D32)]
TO_DECIMAL_NEITHER = [(B64, D128), (B128, D128), (B64, D64)]
TO_BINARY_BOTH = [(D64, B64), (D128, B64), (D128, B128)]
TO_BINARY_NEITHER = [(D32, B64), (D32, B128), (D64, B128)]


def smallest_binary_word(fmt, sign=0):
    return (sign << (fmt.bits - 1)) | 1


@pytest.mark.parametrize("source,target", TO_DECIMAL_BOTH, ids=lambda f: f.name)
def test_to_decimal_overflow(source, target):
    for sign in (0, 1):
        word = binary_largest_word(source, sign)
        for rm in ALL_RM:
            result, flags = check_to_decimal(target, source, rm, word)
            assert flags == OF | NX
            if overflow_is_infinite(sign, rm):
                assert result == infinity_word(target, sign)
            else:
                assert finite(target, result) == (sign, target.largest, target.qmax)


@pytest.mark.parametrize("source,target", TO_DECIMAL_BOTH, ids=lambda f: f.name)
def test_to_decimal_underflow_to_zero(source, target):
    expected = {RNE: 0, RTZ: 0, RUP: 1, RDN: 0, RNA: 0}
    for sign in (0, 1):
        word = smallest_binary_word(source, sign)
        for rm in ALL_RM:
            result, flags = check_to_decimal(target, source, rm, word)
            away = expected[rm] if sign == 0 else int(rm == RDN)
            assert flags == UF | NX
            assert finite(target, result) == (sign, away, target.qmin)


def test_decimal_tininess_before_rounding():
    # The binary64 neighbours of 10^-95, the D32 normal limit
    low = 10 ** 95
    below = binary_word_of(B64, 0, Fraction(1e-95))
    below_value = binary_value(B64, below)
    if below_value >= Fraction(1, low):
        below -= 1
    above = below + 1
    result, flags = check_to_decimal(D32, B64, RNE, below)
    assert finite(D32, result) == (0, 1000000, -101) and flags == UF | NX
    result, flags = check_to_decimal(D32, B64, RNE, above)
    assert finite(D32, result) == (0, 1000000, -101) and flags == NX
    result, flags = check_to_decimal(D32, B64, RTZ, below)
    assert finite(D32, result) == (0, 999999, -101) and flags == UF | NX


def test_binary_tininess_after_rounding():
    # A D128 value within 2^-54 relative below 2^-1022 rounds to 2^-1022 with
    # an unbounded exponent, so it is not tiny under RNE.
    coefficient = (Fraction(2) ** -1022 * Fraction(10) ** 341).__floor__()
    exponent = -341
    assert len(str(coefficient)) == 34
    result, flags = check_to_binary(B64, D128, RNE, 0, coefficient, exponent)
    assert result == 1 << 52 and flags == NX
    result, flags = check_to_binary(B64, D128, RTZ, 0, coefficient, exponent)
    assert result == (1 << 52) - 1 and flags == UF | NX
    result, flags = check_to_binary(B64, D128, RUP, 0, coefficient, exponent)
    assert result == 1 << 52 and flags == NX


@pytest.mark.parametrize("source,target", TO_BINARY_BOTH, ids=lambda f: f.name)
def test_to_binary_overflow_and_underflow(source, target):
    for sign in (0, 1):
        for rm in ALL_RM:
            result, flags = check_to_binary(target, source, rm, sign, source.largest,
                                            source.qmax)
            assert flags == OF | NX
            if overflow_is_infinite(sign, rm):
                assert result == binary_word_of(target, sign, None)
            else:
                assert result == binary_largest_word(target, sign)
            result, flags = check_to_binary(target, source, rm, sign, 1, source.qmin)
            assert flags == UF | NX
            away = rm == (RDN if sign else RUP)
            assert result == (sign << (target.bits - 1)) | int(away)


@pytest.mark.parametrize("source,target", TO_DECIMAL_NEITHER, ids=lambda f: f.name)
def test_to_decimal_pairs_without_range_limits(source, target):
    for sign in (0, 1):
        for word in (binary_largest_word(source, sign), smallest_binary_word(source, sign)):
            for rm in ALL_RM:
                _, flags = check_to_decimal(target, source, rm, word)
                assert flags & (OF | UF) == 0


@pytest.mark.parametrize("source,target", TO_BINARY_NEITHER, ids=lambda f: f.name)
def test_to_binary_pairs_without_range_limits(source, target):
    for sign in (0, 1):
        for coefficient, exponent in ((source.largest, source.qmax), (1, source.qmin)):
            for rm in ALL_RM:
                _, flags = check_to_binary(target, source, rm, sign, coefficient, exponent)
                assert flags & (OF | UF) == 0


def test_to_decimal_just_below_overflow():
    # The binary64 value nearest below 9999999.5E90 rounds to the largest
    # D32 value under RNE without overflow.
    limit = Fraction(99999995) * Fraction(10) ** 89
    word = binary_word_of(B64, 0, Fraction(float(limit)))
    if binary_value(B64, word) >= limit:
        word -= 1
    result, flags = check_to_decimal(D32, B64, RNE, word)
    assert finite(D32, result) == (0, D32.largest, D32.qmax) and flags == NX
    result, flags = check_to_decimal(D32, B64, RNE, word + 1)
    assert result == infinity_word(D32, 0) and flags == OF | NX


def test_to_binary_just_below_overflow():
    largest = largest_binary(B64)
    half_step = Fraction(2) ** (B64.emax - B64.precision)
    # RTZ overflows only from 2^1024 on, a whole step above the largest value
    for offset, rm, overflow in ((-1, RNE, False), (1, RNE, True), (-1, RNA, False),
                                 (1, RNA, True), (1, RTZ, False), (1, RUP, True)):
        edge = largest + half_step
        text_value = edge + offset * Fraction(10) ** 275
        coefficient = text_value.__floor__() // 10 ** 275
        result, flags = check_to_binary(B64, D128, rm, 0, coefficient, 275)
        assert bool(flags & OF) == overflow, (offset, rm)


# -----------------------------------------------------------------------------
# Subnormal sources and results
# -----------------------------------------------------------------------------
PATTERN = 0x0B4B_4B4B_4B4B_4B4B_4B4B_4B4B_4B4B_4B4B


@pytest.mark.parametrize("target", DECIMALS, ids=lambda f: f.name)
@pytest.mark.parametrize("source", BINARIES, ids=lambda f: f.name)
def test_subnormal_sources_of_every_width(source, target):
    for width in range(1, source.fraction_bits + 1):
        fraction = (1 << (width - 1)) | (PATTERN & ((1 << (width - 1)) - 1))
        for sign in (0, 1):
            word = (sign << (source.bits - 1)) | fraction
            for rm in ALL_RM:
                check_to_decimal(target, source, rm, word)


@pytest.mark.parametrize("target", BINARIES, ids=lambda f: f.name)
@pytest.mark.parametrize("source", DECIMALS, ids=lambda f: f.name)
def test_decimal_subnormal_sources(source, target):
    for digits in range(1, source.digits + 1):
        coefficient = int("987654321" * 4) % 10 ** digits or 1
        coefficient = max(coefficient, 10 ** (digits - 1))
        for rm in ALL_RM:
            check_to_binary(target, source, rm, 0, coefficient, source.qmin)
            check_to_binary(target, source, rm, 1, coefficient, source.qmin)


def test_binary_subnormal_results():
    for coefficient, exponent in ((4940656458412465, -339), (2225073858507201, -323),
                                  (1, -323), (25, -325), (2470328229206232720882, -345)):
        for rm in ALL_RM:
            result, flags = check_to_binary(B64, D128, rm, 0, coefficient, exponent)
            assert flags & NX == 0 or flags & UF or result >= 1 << 52


# -----------------------------------------------------------------------------
# Zeros, infinities and NaNs
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
def test_zeros_keep_their_sign(rm):
    for source in BINARIES:
        for target in DECIMALS:
            for sign in (0, 1):
                word = sign << (source.bits - 1)
                assert to_decimal(target, source, rm, word) == (decimal_zero_word(target, sign), 0)
    for source in DECIMALS:
        for target in BINARIES:
            for sign in (0, 1):
                for exponent in (source.qmin, -1, 0, 5, source.qmax):
                    word = dec(source, sign, 0, exponent)
                    assert to_binary(target, source, rm, word) == (sign << (target.bits - 1), 0)


def test_decimal_zero_word_is_zero_with_exponent_zero():
    for fmt in DECIMALS:
        assert decode(fmt.model, decimal_zero_word(fmt, 1)) == DecRecord(FINITE, 1, 0, 0)


@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
def test_infinities_keep_their_sign(rm):
    for source in BINARIES:
        for target in DECIMALS:
            for sign in (0, 1):
                word = binary_word_of(source, sign, None)
                assert to_decimal(target, source, rm, word) == (infinity_word(target, sign), 0)
    for source in DECIMALS:
        for target in BINARIES:
            for sign in (0, 1):
                # Continuation and trailing bits of an infinity are ignored
                for junk in (0, 0x3FF, (1 << (source.bits - 6)) - 1):
                    word = infinity_word(source, sign) | junk
                    expected = binary_word_of(target, sign, None)
                    assert to_binary(target, source, rm, word) == (expected, 0)


def binary_nans(fmt):
    quiet = binary_nan_word(fmt)
    top = fmt.all_ones << fmt.fraction_bits
    sign = 1 << (fmt.bits - 1)
    ones = (1 << (fmt.fraction_bits - 1)) - 1
    return [(quiet, 0), (quiet | sign | 0x1234, 0), (quiet | ones, 0),
            (top | 1, NV), (top | sign | 0x55, NV), (top | ones, NV)]


def decimal_nans(fmt):
    shift = fmt.bits - 6
    sign = 1 << (fmt.bits - 1)
    quiet = 0b11111 << shift
    signaling = quiet | (1 << (shift - 1))
    junk = (1 << (shift - 1)) - 1
    return [(quiet, 0), (quiet | sign | 0x123, 0), (quiet | junk, 0),
            (signaling, NV), (signaling | sign | 0x3FF, NV), (signaling | junk, NV)]


@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
def test_nan_results_have_sign_0_and_payload_0(rm):
    for source in BINARIES:
        for target in DECIMALS:
            for word, flags in binary_nans(source):
                assert to_decimal(target, source, rm, word) == (decimal_nan_word(target), flags)
    for source in DECIMALS:
        for target in BINARIES:
            for word, flags in decimal_nans(source):
                assert decode(source.model, word).kind == (SNAN if flags else QNAN)
                assert to_binary(target, source, rm, word) == (binary_nan_word(target), flags)


def test_nan_words():
    assert binary_nan_word(B64) == 0x7FF8_0000_0000_0000
    assert binary_nan_word(B128) == 0x7FFF_8000 << 96
    assert decimal_nan_word(D64) == 0x7C00_0000_0000_0000
    assert decimal_nan_word(D32) == 0x7C00_0000
    assert decode(D128.model, decimal_nan_word(D128)) == DecRecord(QNAN, 0)


# -----------------------------------------------------------------------------
# Non-canonical decimal sources
# -----------------------------------------------------------------------------
# Declets with bits 3:1 = 111 and bits 6:5 = 11 ignore their bits 9:8.
FREE_DECLETS = [declet for declet in range(256)
                if (declet >> 1) & 7 == 7 and (declet >> 5) & 3 == 3]


def test_free_declets_decode_alike():
    assert len(FREE_DECLETS) == 8
    for declet in FREE_DECLETS:
        for high in (1, 2, 3):
            assert decode_declet(declet | (high << 8)) == decode_declet(declet)


@pytest.mark.parametrize("rm", ALL_RM, ids=RM_NAMES.get)
@pytest.mark.parametrize("source", DECIMALS, ids=lambda f: f.name)
def test_non_canonical_declets(source, rm):
    declets = source.digits // 3
    for index, declet in enumerate(FREE_DECLETS):
        position = 10 * (index % declets)
        base = dec(source, index & 1, 0, index - 20) | (declet << position)
        for high in (1, 2, 3):
            word = base | (high << (position + 8))
            assert decode(source.model, word) == decode(source.model, base)
            for target in BINARIES:
                assert to_binary(target, source, rm, word) == to_binary(target, source, rm, base)


# -----------------------------------------------------------------------------
# Model level
# -----------------------------------------------------------------------------
CONVERSIONS = [defs.OP_CVTD32, defs.OP_CVTD64, defs.OP_CVTD128, defs.OP_CVTB64,
               defs.OP_CVTB128]


def test_legal_formats_and_latency():
    model = Model()
    for opcode in CONVERSIONS:
        to_decimal_op = opcode in (defs.OP_CVTD32, defs.OP_CVTD64, defs.OP_CVTD128)
        sources = {defs.FMT_B64, defs.FMT_B128} if to_decimal_op else \
            {defs.FMT_D32, defs.FMT_D64, defs.FMT_D128}
        for fmt in range(8):
            op = Op(opcode, fmt)
            assert model.is_legal(op) == (fmt in sources), (opcode, fmt)
            if fmt in sources:
                assert model.latency(op) == (defs.LAT_CVBD if to_decimal_op else defs.LAT_CVDB)
                for rm in (5, 6):
                    assert not model.is_legal(Op(opcode, fmt, rm=rm))
    assert (defs.LAT_CVDB, defs.LAT_CVBD) == (42, 46)


@pytest.mark.parametrize("opcode", CONVERSIONS)
def test_illegal_format_traps(opcode):
    model = Model()
    legal = Model().is_legal
    for fmt in range(8):
        op = Op(opcode, fmt, dst=4, tag=9)
        if legal(op):
            continue
        model.reset()
        model.regs[4] = 0x1234
        assert model.issue(op) == Report(9, 0, 1, defs.CAUSE_ILL, 0)
        assert model.regs[4] == 0x1234


def test_register_widths():
    model = Model()
    one_b64 = 0x3FF0_0000_0000_0000
    model.regs[1] = (0xDEAD << 64) | one_b64
    model.issue(Op(defs.OP_CVTD32, defs.FMT_B64, src0=1, dst=2))
    assert model.regs[2] == dec(D32, 0, 1, 0)
    model.regs[3] = MASK128
    model.issue(Op(defs.OP_CVTB64, defs.FMT_D32, src0=2, dst=3))
    assert model.regs[3] == one_b64
    model.regs[5] = (0xBEEF << 64) | dec(D64, 1, 25, -1)
    report = model.issue(Op(defs.OP_CVTB128, defs.FMT_D64, src0=5, dst=6, tag=3))
    assert report == Report(3, 0, 0, defs.CAUSE_NONE, 0)
    assert model.regs[6] == binary_word_of(B128, 1, Fraction(5, 2))


def test_dynamic_rounding_and_flags():
    model = Model()
    model.issue(Op(defs.OP_WRCR, host=RUP << defs.CR_RM_LO))
    model.regs[1] = dec(D64, 0, 1, -1)
    report = model.issue(Op(defs.OP_CVTB64, defs.FMT_D64, rm=defs.RM_DYN, src0=1, dst=2))
    assert report.flags == NX
    assert model.regs[2] == 0x3FB9_9999_9999_999A
    model.issue(Op(defs.OP_WRCR, host=RTZ << defs.CR_RM_LO))
    model.issue(Op(defs.OP_CVTB64, defs.FMT_D64, rm=defs.RM_DYN, src0=1, dst=2))
    assert model.regs[2] == 0x3FB9_9999_9999_9999
    assert (model.cr >> defs.CR_FL_LO) & 0x1F == NX


def test_enabled_trap_on_overflow():
    model = Model()
    model.issue(Op(defs.OP_WRCR, host=OF))
    model.regs[1] = binary_largest_word(B128)
    model.regs[2] = 0x55
    report = model.issue(Op(defs.OP_CVTD32, defs.FMT_B128, src0=1, dst=2, tag=7))
    assert report == Report(7, OF | NX, 1, defs.CAUSE_OF, 0)
    assert model.regs[2] == 0x55
