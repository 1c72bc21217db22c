# =============================================================================
# radix.py : conversions between the decimal and binary formats
# =============================================================================
# Every finite source is taken as an exact Fraction and rounded once to the
# destination with integer arithmetic. The decimal contexts of ops.py are not
# used here, because a decimal context would round a binary value that it was
# given as a string of more digits than it holds.
from fractions import Fraction

from . import binfmt
from . import defs
from .binfmt import BIN64, BIN128
from .decfmt import DEC32, DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, decode, encode

TO_DECIMAL = {defs.OP_CVTD32: DEC32, defs.OP_CVTD64: DEC64, defs.OP_CVTD128: DEC128}
TO_BINARY = {defs.OP_CVTB64: BIN64, defs.OP_CVTB128: BIN128}
OPCODES = frozenset(TO_DECIMAL) | frozenset(TO_BINARY)

BINARY_SOURCES = {defs.FMT_B64: BIN64, defs.FMT_B128: BIN128}
DECIMAL_SOURCES = {defs.FMT_D32: DEC32, defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}

LOG10_2 = 0.30102999566398120


# -----------------------------------------------------------------------------
# Rounding
# -----------------------------------------------------------------------------
def round_quotient(numerator, denominator, sign, rm):
    """Round the non-negative numerator / denominator to an integer, for a
    value of the given sign. Returns the integer and whether it is exact."""
    quotient, remainder = divmod(numerator, denominator)
    if remainder == 0:
        return quotient, True
    if rm == defs.RM_RTZ:
        up = False
    elif rm == defs.RM_RUP:
        up = sign == 0
    elif rm == defs.RM_RDN:
        up = sign == 1
    else:
        twice = 2 * remainder
        if twice != denominator:
            up = twice > denominator
        elif rm == defs.RM_RNE:
            up = quotient % 2 == 1
        else:
            up = True
    return quotient + int(up), False


def overflow_to_infinity(sign, rm):
    """True when an overflow of this sign returns infinity, else the largest
    finite value."""
    if rm in (defs.RM_RNE, defs.RM_RNA):
        return True
    if rm == defs.RM_RUP:
        return sign == 0
    if rm == defs.RM_RDN:
        return sign == 1
    return False


def scaled(magnitude, power, radix):
    """numerator and denominator of magnitude / radix^power."""
    numerator, denominator = magnitude.numerator, magnitude.denominator
    if power >= 0:
        return numerator, denominator * radix ** power
    return numerator * radix ** -power, denominator


def floor_log(magnitude, radix):
    """floor(log_radix(magnitude)) of a positive Fraction."""
    bits = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    guess = int(bits * (LOG10_2 if radix == 10 else 1.0))
    while True:
        numerator, denominator = scaled(magnitude, guess, radix)
        if numerator < denominator:
            guess -= 1
        elif numerator >= radix * denominator:
            guess += 1
        else:
            return guess


# -----------------------------------------------------------------------------
# Binary destination
# -----------------------------------------------------------------------------
def binary_limits(fmt):
    precision = fmt.fraction_bits + 1
    emax = fmt.bias
    emin = 1 - fmt.bias
    return precision, emin, emax


def binary_word(fmt, sign, significand, exponent):
    """Encoding of significand x 2^exponent, the significand below 2^p."""
    precision, emin, _ = binary_limits(fmt)
    sign_bits = sign << (fmt.bits - 1)
    if significand < 1 << (precision - 1):
        return sign_bits | significand
    biased = exponent + precision - 1 + fmt.bias
    return (sign_bits | (biased << fmt.fraction_bits)
            | (significand - (1 << (precision - 1))))


def binary_overflow(fmt, sign, rm):
    sign_bits = sign << (fmt.bits - 1)
    if overflow_to_infinity(sign, rm):
        return sign_bits | (fmt.exponent_max << fmt.fraction_bits)
    return sign_bits | ((fmt.exponent_max << fmt.fraction_bits) - 1)


def round_to_binary(fmt, sign, magnitude, rm):
    """Round a positive exact magnitude once. Tininess after rounding."""
    precision, emin, emax = binary_limits(fmt)
    leading = floor_log(magnitude, 2)

    # Unbounded exponent, for overflow and tininess
    free_exponent = leading - precision + 1
    free, _ = round_quotient(*scaled(magnitude, free_exponent, 2), sign, rm)
    if free == 1 << precision:
        free >>= 1
        free_exponent += 1
    if free_exponent + precision - 1 > emax:
        return binary_overflow(fmt, sign, rm), defs.OF | defs.NX
    tiny = free_exponent + precision - 1 < emin

    # Bounded exponent, the delivered result
    exponent = max(leading, emin) - precision + 1
    significand, exact = round_quotient(*scaled(magnitude, exponent, 2), sign, rm)
    if significand == 1 << precision:
        significand >>= 1
        exponent += 1
    flags = 0 if exact else defs.NX
    if tiny and not exact:
        flags |= defs.UF
    return binary_word(fmt, sign, significand, exponent), flags


# -----------------------------------------------------------------------------
# Decimal destination
# -----------------------------------------------------------------------------
def decimal_overflow(fmt, sign, rm):
    if overflow_to_infinity(sign, rm):
        return encode(fmt, DecRecord(INF, sign))
    return encode(fmt, DecRecord(FINITE, sign, 10 ** fmt.digits - 1, fmt.qmax))


def trailing_zeros(number):
    count = 0
    while number and number % 10 == 0:
        number //= 10
        count += 1
    return count


def exact_decimal(fmt, magnitude):
    """(coefficient, exponent) of the exact representation whose exponent is
    closest to 0, or None when the value has none in the format."""
    numerator, denominator = magnitude.numerator, magnitude.denominator
    power = denominator.bit_length() - 1
    if denominator != 1 << power:
        return None
    coefficient, exponent = numerator * 5 ** power, -power
    zeros = trailing_zeros(coefficient)
    coefficient //= 10 ** zeros
    exponent += zeros
    if coefficient >= 10 ** fmt.digits:
        return None
    spare = fmt.digits - len(str(coefficient))
    low = max(exponent - spare, fmt.qmin)
    high = min(exponent, fmt.qmax)
    if low > high:
        return None
    chosen = min(max(0, low), high)
    return coefficient * 10 ** (exponent - chosen), chosen


def round_to_decimal(fmt, sign, magnitude, rm):
    """Round a positive exact magnitude once. Tininess before rounding."""
    exact = exact_decimal(fmt, magnitude)
    if exact is not None:
        coefficient, exponent = exact
        return encode(fmt, DecRecord(FINITE, sign, coefficient, exponent)), 0

    leading = floor_log(magnitude, 10)
    exponent = max(leading - fmt.digits + 1, fmt.qmin)
    coefficient, _ = round_quotient(*scaled(magnitude, exponent, 10), sign, rm)
    if coefficient == 10 ** fmt.digits:
        coefficient //= 10
        exponent += 1
    if exponent > fmt.qmax:
        return decimal_overflow(fmt, sign, rm), defs.OF | defs.NX
    flags = defs.NX
    if leading < fmt.emin:
        flags |= defs.UF
    return encode(fmt, DecRecord(FINITE, sign, coefficient, exponent)), flags


# -----------------------------------------------------------------------------
# Conversions
# -----------------------------------------------------------------------------
def binary_to_decimal(target, source, rm, word):
    word &= (1 << source.bits) - 1
    sign, exponent, fraction = binfmt.fields(source, word)
    if exponent == source.exponent_max:
        if fraction == 0:
            return encode(target, DecRecord(INF, sign)), 0
        flags = 0 if fraction & source.quiet_bit else defs.NV
        return encode(target, DecRecord(QNAN, 0)), flags
    if exponent == 0 and fraction == 0:
        return encode(target, DecRecord(FINITE, sign, 0, 0)), 0
    magnitude = abs(binfmt.to_fraction(source, word))
    return round_to_decimal(target, sign, magnitude, rm)


def decimal_to_binary(target, source, rm, word):
    record = decode(source, word)
    sign = record.sign
    if record.kind in (QNAN, SNAN):
        return target.default_nan, defs.NV if record.kind == SNAN else 0
    if record.kind == INF:
        return (sign << (target.bits - 1)) | (target.exponent_max << target.fraction_bits), 0
    if record.coefficient == 0:
        return sign << (target.bits - 1), 0
    magnitude = Fraction(record.coefficient) * Fraction(10) ** record.exponent
    return round_to_binary(target, sign, magnitude, rm)


def convert(opcode, fmt_code, rm, word):
    """Result word and flags of a conversion between the radixes."""
    if opcode in TO_DECIMAL:
        if fmt_code not in BINARY_SOURCES:
            raise ValueError(f"format {fmt_code} is not a source of opcode {opcode:#04x}")
        return binary_to_decimal(TO_DECIMAL[opcode], BINARY_SOURCES[fmt_code], rm, word)
    if opcode in TO_BINARY:
        if fmt_code not in DECIMAL_SOURCES:
            raise ValueError(f"format {fmt_code} is not a source of opcode {opcode:#04x}")
        return decimal_to_binary(TO_BINARY[opcode], DECIMAL_SOURCES[fmt_code], rm, word)
    raise ValueError(f"opcode {opcode:#04x} is not a conversion between the radixes")
