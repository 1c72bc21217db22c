# =============================================================================
# test_radix_random.py : random conversions between the radixes against MPFR
# =============================================================================
import math
import random
from fractions import Fraction

import gmpy2
import pytest
from gmpy2 import mpfr

from radix_reference import (ALL_RM, BINARIES, DECIMALS, RM_NAMES, TO_BINARY_OP,
                             TO_DECIMAL_OP, binary_class, binary_nan_word, binary_word_of,
                             decimal_mismatch, decimal_nan_word, decimal_zero_word,
                             infinity_word, to_binary_reference, to_decimal_reference)
from rdq_model import defs
from rdq_model.decfmt import FINITE, INF, SNAN, DecRecord, decode, encode
from rdq_model.ops import execute

CASES_PER_PAIR = 4000
LOG2_10 = math.log2(10)
FREE_DECLETS = [declet for declet in range(256)
                if (declet >> 1) & 7 == 7 and (declet >> 5) & 3 == 3]


# -----------------------------------------------------------------------------
# Binary sources
# -----------------------------------------------------------------------------
def binary_at(rng, fmt, exponent, sign=None):
    """A word with its leading bit at 2^exponent, subnormal below emin."""
    sign = rng.getrandbits(1) if sign is None else sign
    fraction = rng.getrandbits(fmt.fraction_bits)
    if exponent < fmt.emin:
        width = exponent - (fmt.emin - fmt.fraction_bits) + 1
        if width < 1:
            return (sign << (fmt.bits - 1)) | 1
        fraction >>= fmt.fraction_bits - width + 1
        return (sign << (fmt.bits - 1)) | (1 << (width - 1)) | fraction
    exponent = min(exponent, fmt.emax)
    return (sign << (fmt.bits - 1)) | ((exponent + fmt.emax) << fmt.fraction_bits) | fraction


def nearest_binary(fmt, sign, text):
    """Word nearest to a decimal string, in the normal range, or None."""
    with gmpy2.context(precision=fmt.precision, round=gmpy2.RoundToNearest):
        value = mpfr(text)
    magnitude = Fraction(*value.as_integer_ratio())
    if not Fraction(2) ** fmt.emin <= magnitude < Fraction(2) ** fmt.emax:
        return None
    return binary_word_of(fmt, sign, magnitude)


def decimal_tie(rng, source, target):
    """A binary value whose decimal expansion has P + 1 digits ending in 5,
    a tie of the destination, or None when the draw has none."""
    digits = target.digits + 1
    power = rng.randrange(-90, 20)
    if power >= 0:
        middle = rng.randrange(10 ** (digits - 2), 10 ** (digits - 1)) * 10 + 5
        value = Fraction(middle * 10 ** power)
        significand = middle * 5 ** power
    else:
        # odd x 2^power has the digits of odd x 5^-power
        scale = 5 ** -power
        low = -(-10 ** (digits - 1) // scale)
        high = 10 ** digits // scale
        if high - low < 2:
            return None
        significand = rng.randrange(low, high) | 1
        if significand * scale >= 10 ** digits:
            return None
        value = Fraction(significand) * Fraction(2) ** power
    if significand >> source.precision:
        return None
    return value


def random_binary(rng, source, target):
    sign = rng.getrandbits(1)
    sign_bits = sign << (source.bits - 1)
    roll = rng.random()
    if roll < 0.04:
        top = source.all_ones << source.fraction_bits
        payload = rng.getrandbits(source.fraction_bits - 1) or 1
        return sign_bits | rng.choice((0, top, top | payload,
                                       top | (1 << (source.fraction_bits - 1)) | payload))
    if roll < 0.24:
        biased = rng.randrange(source.all_ones)
        return sign_bits | (biased << source.fraction_bits) | rng.getrandbits(source.fraction_bits)
    if roll < 0.42:
        # Near the destination's overflow, normal and underflow limits
        edge = rng.choice((target.digits + target.qmax, target.emin, target.qmin,
                           target.qmin - 1))
        return binary_at(rng, source, int(edge * LOG2_10) + rng.randrange(-3, 4), sign)
    if roll < 0.67:
        # Near a destination midpoint
        digits = target.digits + 1
        middle = rng.randrange(10 ** (digits - 2), 10 ** (digits - 1)) * 10 + 5
        low = max(source.emin // 3, -300)
        high = min(source.emax // 4, 300)
        text = f"{middle}E{rng.randrange(low, high)}"
        word = nearest_binary(source, sign, text)
        if word is None:
            return binary_at(rng, source, rng.randrange(-200, 200), sign)
        return word + rng.randrange(-2, 3)
    if roll < 0.74:
        tie = decimal_tie(rng, source, target)
        if tie is not None:
            return binary_word_of(source, sign, tie)
    if roll < 0.82:
        # Exact decimal values, small dyadic fractions and integers
        bits = rng.randrange(1, source.precision + 1)
        significand = rng.getrandbits(bits) | 1
        shift = rng.randrange(-60, 120)
        return binary_word_of(source, sign, Fraction(significand) * Fraction(2) ** shift)
    if roll < 0.92:
        width = rng.randrange(1, source.fraction_bits + 1)
        return sign_bits | (1 << (width - 1)) | rng.getrandbits(width - 1)
    return binary_at(rng, source, rng.randrange(-200, 200), sign)


# -----------------------------------------------------------------------------
# Decimal sources
# -----------------------------------------------------------------------------
def decimal_word(fmt, sign, coefficient, exponent):
    exponent = max(fmt.qmin, min(fmt.qmax, exponent))
    return encode(fmt.model, DecRecord(FINITE, sign, coefficient, exponent))


def p_digit(rng, fmt):
    return rng.randrange(10 ** (fmt.digits - 1), 10 ** fmt.digits)


def non_canonical(rng, fmt, word):
    """Replace one declet by a free declet with bits 9:8 set."""
    position = 10 * rng.randrange(fmt.digits // 3)
    declet = rng.choice(FREE_DECLETS) | (rng.randrange(1, 4) << 8)
    return (word & ~(0x3FF << position)) | (declet << position)


def random_decimal(rng, source, target):
    sign = rng.getrandbits(1)
    roll = rng.random()
    if roll < 0.05:
        shift = source.bits - 6
        junk = rng.getrandbits(shift)
        kind = rng.choice((0b11110, 0b11111, 0b11111, None))
        if kind is None:
            return decimal_word(source, sign, 0, rng.randrange(source.qmin, source.qmax + 1))
        return (sign << (source.bits - 1)) | (kind << shift) | junk
    if roll < 0.25:
        length = rng.randrange(1, source.digits + 1)
        return decimal_word(source, sign, rng.randrange(10 ** (length - 1), 10 ** length),
                            rng.randrange(source.qmin, source.qmax + 1))
    if roll < 0.45:
        # Near the destination's overflow, normal and subnormal limits
        edge = rng.choice((target.emax + 1, target.emin, target.emin - target.precision + 1,
                           target.emin - target.precision))
        exponent = math.floor(edge / LOG2_10) - source.digits + 1 + rng.randrange(-1, 2)
        return decimal_word(source, sign, p_digit(rng, source), exponent)
    if roll < 0.7:
        # Near or at a destination midpoint
        middle = rng.getrandbits(target.precision) | (1 << target.precision) | 1
        power = rng.randrange(-80, 40)
        if power >= 0:
            coefficient, exponent = middle << power, 0
        else:
            coefficient, exponent = middle * 5 ** -power, power
        length = len(str(coefficient))
        if length > source.digits:
            cut = length - source.digits
            coefficient = (coefficient + 10 ** cut // 2) // 10 ** cut
            exponent += cut
        coefficient = min(max(coefficient + rng.randrange(-1, 2), 1), 10 ** source.digits - 1)
        return decimal_word(source, sign, coefficient, exponent)
    if roll < 0.8:
        word = decimal_word(source, sign, p_digit(rng, source), rng.randrange(-40, 40))
        return non_canonical(rng, source, word)
    length = rng.randrange(1, source.digits + 1)
    return decimal_word(source, sign, rng.randrange(10 ** length), rng.randrange(-40, 40))


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def mismatch(got, expected):
    if got == expected:
        return None
    return f"got ({got[0]:#x}, {got[1]:#x}), expected ({expected[0]:#x}, {expected[1]:#x})"


def check_to_decimal(source, target, rm, word):
    outcome = execute(TO_DECIMAL_OP[target], source.code, rm, word)
    result, flags = outcome.result, outcome.flags
    kind = binary_class(source, word)
    sign = word >> (source.bits - 1) & 1
    if kind == "finite":
        expect = to_decimal_reference(target, word, source, rm)
        return decimal_mismatch(target, result, expect, flags), flags
    expected = {"zero": (decimal_zero_word(target, sign), 0),
                "inf": (infinity_word(target, sign), 0),
                "qnan": (decimal_nan_word(target), 0),
                "snan": (decimal_nan_word(target), defs.NV)}[kind]
    return mismatch((result, flags), expected), flags


def check_to_binary(source, target, rm, word):
    outcome = execute(TO_BINARY_OP[target], source.code, rm, word)
    got = (outcome.result, outcome.flags)
    record = decode(source.model, word)
    if record.kind == FINITE and record.coefficient:
        expected = to_binary_reference(target, record.sign, record.coefficient,
                                       record.exponent, rm)
    elif record.kind == FINITE:
        expected = (record.sign << (target.bits - 1), 0)
    elif record.kind == INF:
        expected = (binary_word_of(target, record.sign, None), 0)
    else:
        expected = (binary_nan_word(target), defs.NV if record.kind == SNAN else 0)
    return mismatch(got, expected), got[1]


# Pairs whose ranges allow overflow and underflow
RANGED = {("B128", "D32"), ("B128", "D64"), ("B64", "D32"), ("D64", "B64"), ("D128", "B64"),
          ("D128", "B128")}


def run_pair(source, target, cases, check):
    """Checks every case, and that the stream raised every flag the pair can
    raise, so that a generator that misses its edges is noticed."""
    failures = []
    raised = 0
    for rm, word in cases:
        problem, flags = check(source, target, rm, word)
        raised |= flags
        if problem:
            failures.append(f"{source.name} {word:#x} to {target.name} {RM_NAMES[rm]}: "
                            f"{problem}")
    name = f"{source.name} to {target.name}"
    assert not failures, f"{name}: {len(failures)} of {len(cases)} differ\n" + \
        "\n".join(failures[:10])
    wanted = defs.NX | defs.NV
    if (source.name, target.name) in RANGED:
        wanted |= defs.OF | defs.UF
    assert raised & wanted == wanted, f"{name}: flags raised {raised:#x}, wanted {wanted:#x}"


PAIRS_TO_DECIMAL = [(source, target) for source in BINARIES for target in DECIMALS]
PAIRS_TO_BINARY = [(source, target) for source in DECIMALS for target in BINARIES]


@pytest.mark.parametrize("source,target", PAIRS_TO_DECIMAL, ids=lambda f: f.name)
def test_random_to_decimal(source, target):
    rng = random.Random(f"radix-{source.name}-{target.name}")
    cases = [(rng.choice(ALL_RM), random_binary(rng, source, target))
             for _ in range(CASES_PER_PAIR)]
    run_pair(source, target, cases, check_to_decimal)


@pytest.mark.parametrize("source,target", PAIRS_TO_BINARY, ids=lambda f: f.name)
def test_random_to_binary(source, target):
    rng = random.Random(f"radix-{source.name}-{target.name}")
    cases = [(rng.choice(ALL_RM), random_decimal(rng, source, target))
             for _ in range(CASES_PER_PAIR)]
    run_pair(source, target, cases, check_to_binary)
