# ============================================================================
# xcvstim.py : source operands of the radix conversion bench
# ============================================================================

import math
from fractions import Fraction
from pathlib import Path

from rdq_model import defs
from rdq_model.decfmt import FINITE, INF, QNAN, SNAN, DecRecord, encode
from rdq_model.radix import round_to_binary

from xcvbench import (ALL_RM, BINARY, CONVERT_TO, DECIMAL, DESTINATION, FORMAT_NAMES, WIDTH,
                      convert_op)

CASE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases"
FORMAT_CODES = {name: code for code, name in FORMAT_NAMES.items()}
LOG2_10 = math.log2(10)

# Declets with bits 3:1 = 111 and bits 6:5 = 11 ignore bits 9:8
FREE_DECLETS = [declet for declet in range(256)
                if (declet >> 1) & 7 == 7 and (declet >> 5) & 3 == 3]


# ----------------------------------------------------------------------------
# Binary words
# ----------------------------------------------------------------------------
def precision(fmt):
    return BINARY[fmt].fraction_bits + 1


def emin(fmt):
    return 1 - BINARY[fmt].bias


def binary_word(fmt, sign, biased, fraction):
    spec = BINARY[fmt]
    return (sign << (spec.bits - 1)) | (biased << spec.fraction_bits) | fraction


def binary_near(fmt, sign, value):
    """The word nearest to a positive value, rounded once to nearest even."""
    return round_to_binary(BINARY[fmt], sign, Fraction(value), defs.RM_RNE)[0]


def binary_largest(fmt, sign=0):
    spec = BINARY[fmt]
    return binary_word(fmt, sign, spec.exponent_max - 1, (1 << spec.fraction_bits) - 1)


def binary_subnormal(fmt, sign, width, pattern):
    """A subnormal whose significand is exactly width bits wide."""
    return binary_word(fmt, sign, 0, (1 << (width - 1)) | (pattern & ((1 << (width - 1)) - 1)))


def binary_at(rng, fmt, exponent, sign):
    """Random significand with its leading bit at 2^exponent."""
    spec = BINARY[fmt]
    fraction = rng.getrandbits(spec.fraction_bits)
    if exponent < emin(fmt):
        width = exponent - emin(fmt) + spec.fraction_bits + 1
        if width < 1:
            return binary_word(fmt, sign, 0, 1)
        return binary_subnormal(fmt, sign, width, fraction)
    return binary_word(fmt, sign, min(exponent, spec.bias) + spec.bias, fraction)


def binary_specials(fmt):
    spec = BINARY[fmt]
    top = spec.exponent_max
    payload = spec.quiet_bit - 1
    words = []
    for sign in (0, 1):
        words += [binary_word(fmt, sign, 0, 0), binary_word(fmt, sign, top, 0),
                  binary_word(fmt, sign, top, spec.quiet_bit),
                  binary_word(fmt, sign, top, spec.quiet_bit | 0x2B),
                  binary_word(fmt, sign, top, 1), binary_word(fmt, sign, top, payload)]
    return words


# ----------------------------------------------------------------------------
# Decimal words
# ----------------------------------------------------------------------------
def decimal_word(fmt, sign, coefficient, exponent):
    spec = DECIMAL[fmt]
    exponent = max(spec.qmin, min(spec.qmax, exponent))
    return encode(spec, DecRecord(FINITE, sign, coefficient, exponent))


def with_free_declet(fmt, word, index, declet, high):
    """The word with declet index replaced by a free declet whose bits 9:8
    are high, an encoding that decodes like the one with bits 9:8 clear."""
    position = 10 * index
    return (word & ~(0x3FF << position)) | ((declet | (high << 8)) << position)


def decimal_specials(fmt):
    spec = DECIMAL[fmt]
    shift = spec.bits - 6
    junk = (1 << (shift - 1)) - 1
    words = []
    for sign in (0, 1):
        top = sign << (spec.bits - 1)
        words += [decimal_word(fmt, sign, 0, 0), decimal_word(fmt, sign, 0, spec.qmin),
                  decimal_word(fmt, sign, 0, spec.qmax),
                  encode(spec, DecRecord(INF, sign)), top | (0b11110 << shift) | junk,
                  encode(spec, DecRecord(QNAN, sign, payload=123)),
                  encode(spec, DecRecord(SNAN, sign, payload=7)),
                  top | (0b11111 << shift) | junk,
                  top | (0b11111 << shift) | (1 << (shift - 1)) | junk]
    return words


def p_digit(rng, fmt):
    digits = DECIMAL[fmt].digits
    return rng.randrange(10 ** (digits - 1), 10 ** digits)


def of_length(rng, length):
    return rng.randrange(10 ** (length - 1), 10 ** length)


# ----------------------------------------------------------------------------
# Random sources
# ----------------------------------------------------------------------------
def random_binary(rng, fmt, target):
    """Binary source for a decimal destination: specials, every field value,
    the destination's range limits, values next to its rounding ties, exact
    decimal values and subnormals."""
    spec = BINARY[fmt]
    dest = DECIMAL[target]
    sign = rng.getrandbits(1)
    roll = rng.random()
    if roll < 0.05:
        return rng.choice(binary_specials(fmt))
    if roll < 0.25:
        return binary_word(fmt, sign, rng.randrange(spec.exponent_max),
                           rng.getrandbits(spec.fraction_bits))
    if roll < 0.45:
        edge = rng.choice((dest.digits + dest.qmax, dest.emin, dest.qmin, dest.qmin - 1))
        return binary_at(rng, fmt, int(edge * LOG2_10) + rng.randrange(-3, 4), sign)
    if roll < 0.7:
        middle = p_digit(rng, target) * 10 + 5
        low = max(-300, int(emin(fmt) / LOG2_10) - dest.digits + 2)
        high = min(290, int(spec.bias / LOG2_10) - dest.digits - 1)
        exponent = rng.randrange(low, high)
        word = binary_near(fmt, sign, Fraction(middle) * Fraction(10) ** (exponent - 1))
        return word + rng.randrange(-2, 3)
    if roll < 0.85:
        bits = rng.randrange(1, precision(fmt) + 1)
        return binary_near(fmt, sign, Fraction(rng.getrandbits(bits) | 1) *
                           Fraction(2) ** rng.randrange(-60, 120))
    if roll < 0.95:
        width = rng.randrange(1, spec.fraction_bits + 1)
        return binary_subnormal(fmt, sign, width, rng.getrandbits(width))
    return binary_at(rng, fmt, rng.randrange(-200, 200), sign)


def random_decimal(rng, fmt, target):
    """Decimal source for a binary destination: specials, every exponent,
    the destination's range limits, values next to its rounding ties and
    non-canonical declets."""
    spec = DECIMAL[fmt]
    sign = rng.getrandbits(1)
    roll = rng.random()
    if roll < 0.05:
        return rng.choice(decimal_specials(fmt))
    if roll < 0.25:
        return decimal_word(fmt, sign, of_length(rng, rng.randrange(1, spec.digits + 1)),
                            rng.randrange(spec.qmin, spec.qmax + 1))
    if roll < 0.45:
        bias = BINARY[target].bias
        edge = rng.choice((bias + 1, emin(target), emin(target) - precision(target) + 1,
                           emin(target) - precision(target)))
        exponent = math.floor(edge / LOG2_10) - spec.digits + 1 + rng.randrange(-1, 2)
        return decimal_word(fmt, sign, p_digit(rng, fmt), exponent)
    if roll < 0.7:
        middle = rng.getrandbits(precision(target)) | (1 << precision(target)) | 1
        power = rng.randrange(-80, 40)
        coefficient, exponent = (middle << power, 0) if power >= 0 else \
            (middle * 5 ** -power, power)
        cut = max(len(str(coefficient)) - spec.digits, 0)
        coefficient = (coefficient + 10 ** cut // 2) // 10 ** cut + rng.randrange(-1, 2)
        coefficient = min(max(coefficient, 1), 10 ** spec.digits - 1)
        return decimal_word(fmt, sign, coefficient, exponent + cut)
    if roll < 0.8:
        word = decimal_word(fmt, sign, p_digit(rng, fmt), rng.randrange(-40, 40))
        return with_free_declet(fmt, word, rng.randrange(spec.declets),
                                rng.choice(FREE_DECLETS), rng.randrange(1, 4))
    return decimal_word(fmt, sign, of_length(rng, rng.randrange(1, spec.digits + 1)),
                        rng.randrange(-40, 40))


def random_pair(rng):
    """A legal (opcode, source format) of the twelve, with a source word."""
    target = rng.choice(list(CONVERT_TO))
    if target in DECIMAL:
        fmt = rng.choice(list(BINARY))
        return CONVERT_TO[target], fmt, random_binary(rng, fmt, target)
    fmt = rng.choice(list(DECIMAL))
    return CONVERT_TO[target], fmt, random_decimal(rng, fmt, target)


# ----------------------------------------------------------------------------
# Case tables
# ----------------------------------------------------------------------------
def read_case_table(file_name):
    """Lines of <source format> <destination format> <source hex> <tag> and
    key=value notes. A missing table or a line that cannot be read fails the
    test, so that a table cannot drop out unseen."""
    path = CASE_DIR / file_name
    if not path.is_file():
        raise FileNotFoundError(f"{path.name} is missing from dv/tests/cases, "
                                f"so its cases cannot run")
    cases = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].split()
        if not text:
            continue
        where = f"{path.name}:{number}"
        if len(text) < 4 or text[0] not in FORMAT_CODES or text[1] not in FORMAT_CODES:
            raise ValueError(f"{where}: cannot read {line!r}")
        fmt, target = FORMAT_CODES[text[0]], FORMAT_CODES[text[1]]
        opcode = CONVERT_TO.get(target)
        legal = opcode is not None and (fmt in BINARY) == (DESTINATION[opcode] in DECIMAL)
        if not legal:
            raise ValueError(f"{where}: {text[0]} to {text[1]} is no conversion")
        cases.append((opcode, fmt, int(text[2], 16), f"{where} {' '.join(text[3:])}"))
    if not cases:
        raise ValueError(f"{path.name} holds no case")
    return cases


def table_ops(file_name):
    """Every line of a table in every attribute, as given and with its sign
    inverted, as the tables ask."""
    ops = []
    for opcode, fmt, word, _ in read_case_table(file_name):
        for source in (word, word ^ (1 << (WIDTH[fmt] - 1))):
            ops += [convert_op(opcode, fmt, rm, source) for rm in ALL_RM]
    return ops
