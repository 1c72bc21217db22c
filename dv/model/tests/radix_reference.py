# =============================================================================
# radix_reference.py : MPFR references for the radix conversions
# =============================================================================
# The format parameters are written out here from IEEE 754-2008, and binary
# words are decoded and encoded here, so the references share only the
# decimal codec with the model.
from dataclasses import dataclass
from fractions import Fraction

import gmpy2
from gmpy2 import mpfr

from rdq_model import defs
from rdq_model.decfmt import DEC32, DEC64, DEC128, FINITE, INF, canonical, decode

RNE, RTZ, RUP, RDN, RNA = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN,
                           defs.RM_RNA)
ALL_RM = (RNE, RTZ, RUP, RDN, RNA)
RM_NAMES = {RNE: "RNE", RTZ: "RTZ", RUP: "RUP", RDN: "RDN", RNA: "RNA"}

MPFR_ROUNDING = {
    RNE: gmpy2.RoundToNearest,
    RTZ: gmpy2.RoundToZero,
    RUP: gmpy2.RoundUp,
    RDN: gmpy2.RoundDown,
}

# Working precision for exact binary sources and their decimal digits
WIDE = 512


# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class BinaryFormat:
    name:      str
    code:      int
    bits:      int
    precision: int
    emax:      int

    @property
    def emin(self):
        return 1 - self.emax

    @property
    def fraction_bits(self):
        return self.precision - 1

    @property
    def exponent_field(self):
        return self.bits - self.precision

    @property
    def all_ones(self):
        return (1 << self.exponent_field) - 1


@dataclass(frozen=True)
class DecimalFormat:
    name:   str
    code:   int
    bits:   int
    digits: int
    emax:   int
    qmax:   int
    qmin:   int
    model:  object

    @property
    def emin(self):
        return 1 - self.emax

    @property
    def largest(self):
        return 10 ** self.digits - 1


B64 = BinaryFormat("B64", defs.FMT_B64, 64, 53, 1023)
B128 = BinaryFormat("B128", defs.FMT_B128, 128, 113, 16383)
D32 = DecimalFormat("D32", defs.FMT_D32, 32, 7, 96, 90, -101, DEC32)
D64 = DecimalFormat("D64", defs.FMT_D64, 64, 16, 384, 369, -398, DEC64)
D128 = DecimalFormat("D128", defs.FMT_D128, 128, 34, 6144, 6111, -6176, DEC128)

BINARIES = (B64, B128)
DECIMALS = (D32, D64, D128)
TO_DECIMAL_OP = {D32: defs.OP_CVTD32, D64: defs.OP_CVTD64, D128: defs.OP_CVTD128}
TO_BINARY_OP = {B64: defs.OP_CVTB64, B128: defs.OP_CVTB128}


def overflow_is_infinite(sign, rm):
    """RNE and RNA overflow to infinity, RTZ to the largest finite value, and
    RUP and RDN to infinity only in their own direction."""
    if rm in (RNE, RNA):
        return True
    if rm == RUP:
        return sign == 0
    if rm == RDN:
        return sign == 1
    return False


# -----------------------------------------------------------------------------
# Binary words
# -----------------------------------------------------------------------------
def binary_fields(fmt, word):
    word &= (1 << fmt.bits) - 1
    sign = word >> (fmt.bits - 1)
    biased = (word >> fmt.fraction_bits) & fmt.all_ones
    fraction = word & ((1 << fmt.fraction_bits) - 1)
    return sign, biased, fraction


def binary_class(fmt, word):
    _, biased, fraction = binary_fields(fmt, word)
    if biased == fmt.all_ones:
        if fraction == 0:
            return "inf"
        return "qnan" if fraction >> (fmt.fraction_bits - 1) else "snan"
    if biased == 0 and fraction == 0:
        return "zero"
    return "finite"


def binary_magnitude(fmt, word):
    """Exact magnitude of a finite word as an integer significand and a power
    of two."""
    _, biased, fraction = binary_fields(fmt, word)
    if biased == 0:
        return fraction, fmt.emin - fmt.fraction_bits
    return fraction | (1 << fmt.fraction_bits), biased - fmt.emax - fmt.fraction_bits


def binary_value(fmt, word):
    """Signed exact value of a finite word as a Fraction."""
    sign = binary_fields(fmt, word)[0]
    significand, power = binary_magnitude(fmt, word)
    value = Fraction(significand) * Fraction(2) ** power
    return -value if sign else value


def binary_word_of(fmt, sign, magnitude):
    """Encoding of an exactly representable magnitude, None for infinity."""
    sign_bits = sign << (fmt.bits - 1)
    if magnitude is None:
        return sign_bits | (fmt.all_ones << fmt.fraction_bits)
    if magnitude == 0:
        return sign_bits
    numerator, denominator = magnitude.numerator, magnitude.denominator
    leading = numerator.bit_length() - denominator.bit_length()
    if Fraction(2) ** leading > magnitude:
        leading -= 1
    leading = max(leading, fmt.emin)
    significand = magnitude / Fraction(2) ** (leading - fmt.fraction_bits)
    assert significand.denominator == 1, "not representable"
    significand = significand.numerator
    if significand < 1 << fmt.fraction_bits:
        return sign_bits | significand
    biased = leading + fmt.emax
    return sign_bits | (biased << fmt.fraction_bits) | (significand - (1 << fmt.fraction_bits))


def largest_binary(fmt):
    return (Fraction(2) - Fraction(2) ** -fmt.fraction_bits) * Fraction(2) ** fmt.emax


# -----------------------------------------------------------------------------
# Decimal source to binary
# -----------------------------------------------------------------------------
def mpfr_context(fmt, rounding):
    """IEEE emulation: MPFR exponents are one above IEEE ones."""
    return gmpy2.context(precision=fmt.precision, emin=fmt.emin - fmt.precision + 2,
                         emax=fmt.emax + 1, subnormalize=True, round=rounding)


def mpfr_round_string(fmt, text, rounding):
    """Round a decimal string to fmt. Returns (signed Fraction or None for
    infinity, sign, flags)."""
    with gmpy2.context(mpfr_context(fmt, rounding)) as context:
        value = mpfr(text)
        flags = ((defs.NX if context.inexact else 0) | (defs.UF if context.underflow else 0)
                 | (defs.OF if context.overflow else 0))
    sign = 1 if gmpy2.is_signed(value) else 0
    if gmpy2.is_infinite(value):
        return None, sign, flags
    return Fraction(*value.as_integer_ratio()), sign, flags


def to_binary_reference(fmt, sign, coefficient, exponent, rm):
    """Expected (word, flags) of a finite decimal c x 10^q converted to fmt.
    RNA is built from MPFR's directed results by an explicit tie check."""
    text = f"{'-' if sign else ''}{coefficient}E{exponent}"
    if rm != RNA:
        value, _, flags = mpfr_round_string(fmt, text, MPFR_ROUNDING[rm])
    else:
        toward, _, flags_toward = mpfr_round_string(fmt, text, gmpy2.RoundToZero)
        away, _, flags_away = mpfr_round_string(fmt, text, gmpy2.RoundAwayZero)
        exact = Fraction(coefficient) * Fraction(10) ** exponent
        if toward is not None and abs(toward) == exact:
            value, flags = toward, flags_toward
        else:
            far = abs(away) if away is not None else Fraction(2) ** (fmt.emax + 1)
            if 2 * exact == abs(toward) + far:
                value, flags = away, flags_away
            else:
                value, _, flags = mpfr_round_string(fmt, text, gmpy2.RoundToNearest)
    if value is None:
        return binary_word_of(fmt, sign, None), flags
    return binary_word_of(fmt, sign, abs(value)), flags


# -----------------------------------------------------------------------------
# Binary source to decimal
# -----------------------------------------------------------------------------
def exact_mpfr(fmt, word):
    sign = binary_fields(fmt, word)[0]
    significand, power = binary_magnitude(fmt, word)
    with gmpy2.context(precision=WIDE):
        value = gmpy2.mul_2exp(mpfr(-significand if sign else significand), power)
    return value


def mpfr_digits(value, count, rounding):
    """MPFR's correctly rounded decimal digits of value: (integer, exponent
    of the last digit)."""
    with gmpy2.context(precision=WIDE, round=rounding):
        mantissa, exponent, _ = value.digits(10, count)
    mantissa = mantissa.lstrip("-")
    return int(mantissa), exponent - len(mantissa)


def round_short(value, sign, count, rm):
    """Round to 1 digit or to none above 10^qmin, where MPFR gives at least
    two: from the two leading digits and whether anything lies beyond."""
    toward = mpfr_digits(value, 2, gmpy2.RoundToZero)
    away = mpfr_digits(value, 2, gmpy2.RoundAwayZero)
    first, second = divmod(toward[0], 10)
    beyond = toward != away
    if count == 1:
        kept, guard, rest = first, second, beyond
    elif count == 0:
        kept, guard, rest = 0, first, second != 0 or beyond
    else:
        kept, guard, rest = 0, 0, True
    if guard == 0 and not rest:
        return kept
    if rm == RTZ:
        up = False
    elif rm == RUP:
        up = sign == 0
    elif rm == RDN:
        up = sign == 1
    elif guard != 5 or rest:
        up = guard >= 5
    else:
        up = rm == RNA or kept % 2 == 1
    return kept + int(up)


@dataclass
class DecimalExpect:
    kind:        str          # finite, inf or largest
    sign:        int
    value:       Fraction     # magnitude of a finite result
    inexact:     bool
    flags:       int
    coefficient: int = None
    exponent:    int = None


def to_decimal_reference(fmt, word, source, rm):
    """Expected result of a finite non-zero binary word converted to the
    decimal format fmt, from MPFR's decimal output."""
    value = exact_mpfr(source, word)
    sign = binary_fields(source, word)[0]
    exact = abs(binary_value(source, word))

    leading_digits = mpfr_digits(value, 2, gmpy2.RoundToZero)
    leading = leading_digits[1] + 1
    count = min(fmt.digits, leading - fmt.qmin + 1)

    if count >= 2:
        rounding = MPFR_ROUNDING.get(rm)
        if rm == RNA:
            toward = mpfr_digits(value, count + 1, gmpy2.RoundToZero)
            away = mpfr_digits(value, count + 1, gmpy2.RoundAwayZero)
            tie = toward == away and toward[0] % 10 == 5
            rounding = gmpy2.RoundAwayZero if tie else gmpy2.RoundToNearest
        coefficient, low = mpfr_digits(value, count, rounding)
    else:
        coefficient, low = round_short(value, sign, count, rm), fmt.qmin
    rounded = Fraction(coefficient) * Fraction(10) ** low
    inexact = rounded != exact

    if rounded > fmt.largest * Fraction(10) ** fmt.qmax:
        kind = "inf" if overflow_is_infinite(sign, rm) else "largest"
        return DecimalExpect(kind, sign, None, True, defs.OF | defs.NX)
    flags = 0
    if inexact:
        flags = defs.NX
        if leading < fmt.emin:
            flags |= defs.UF
    return DecimalExpect("finite", sign, rounded, inexact, flags, coefficient, low)


def decimal_mismatch(fmt, result, expect, flags):
    """Text of the first disagreement of a decimal result word with the
    expectation, or None."""
    record = decode(fmt.model, result)
    if result >> fmt.bits:
        return "bits above the format are set"
    if flags != expect.flags:
        return f"flags {flags:#x}, expected {expect.flags:#x}"
    if record.sign != expect.sign:
        return f"sign {record.sign}, expected {expect.sign}"
    if expect.kind == "inf":
        return None if record.kind == INF and result == infinity_word(fmt, expect.sign) \
            else f"{record}, expected infinity"
    if record.kind != FINITE:
        return f"{record}, expected a finite result"
    if canonical(fmt.model, result) != result:
        return "non-canonical encoding"
    if expect.kind == "largest":
        if (record.coefficient, record.exponent) != (fmt.largest, fmt.qmax):
            return f"{record}, expected the largest finite value"
        return None
    value = Fraction(record.coefficient) * Fraction(10) ** record.exponent
    if value != expect.value:
        return f"{record}, expected {expect.coefficient}E{expect.exponent}"
    return exponent_mismatch(fmt, record, expect.inexact)


def exponent_mismatch(fmt, record, inexact):
    """An inexact result has P digits or exponent qmin, an exact
    one the representable exponent closest to 0."""
    coefficient, exponent = record.coefficient, record.exponent
    if inexact:
        if exponent == fmt.qmin or len(str(coefficient)) == fmt.digits and coefficient:
            return None
        return f"inexact result {coefficient}E{exponent} has neither P digits nor qmin"
    if coefficient == 0:
        return None if exponent == 0 else f"zero result with exponent {exponent}"
    if exponent > 0 and exponent - 1 >= fmt.qmin and coefficient * 10 <= fmt.largest:
        return f"exact result {coefficient}E{exponent} has a representable exponent nearer 0"
    if exponent < 0 and exponent + 1 <= fmt.qmax and coefficient % 10 == 0:
        return f"exact result {coefficient}E{exponent} has a representable exponent nearer 0"
    return None


def infinity_word(fmt, sign):
    return (sign << (fmt.bits - 1)) | (0b11110 << (fmt.bits - 6))


def decimal_nan_word(fmt):
    """Quiet NaN with sign 0 and payload 0."""
    return 0b11111 << (fmt.bits - 6)


def decimal_zero_word(fmt, sign):
    """Zero with exponent 0: combination and continuation hold the bias."""
    bias = -fmt.qmin
    continuation_bits = fmt.bits - 6 - 10 * (fmt.digits // 3)
    high, continuation = divmod(bias, 1 << continuation_bits)
    return ((sign << (fmt.bits - 1)) | (high << (fmt.bits - 3))
            | (continuation << (10 * (fmt.digits // 3))))


def binary_nan_word(fmt):
    return (fmt.all_ones << fmt.fraction_bits) | (1 << (fmt.fraction_bits - 1))

