# =============================================================================
# binfmt.py : binary64 and binary128 encoding helpers
# =============================================================================
from dataclasses import dataclass
from fractions import Fraction

import softfloatpy as sf


@dataclass(frozen=True)
class BinFormat:
    name:          str
    bits:          int
    exponent_bits: int
    fraction_bits: int

    @property
    def sign_bit(self):
        return 1 << (self.bits - 1)

    @property
    def exponent_max(self):
        return (1 << self.exponent_bits) - 1

    @property
    def bias(self):
        return (1 << (self.exponent_bits - 1)) - 1

    @property
    def quiet_bit(self):
        return 1 << (self.fraction_bits - 1)

    @property
    def default_nan(self):
        return (self.exponent_max << self.fraction_bits) | self.quiet_bit


# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
BIN64  = BinFormat("binary64",  64,  11, 52)
BIN128 = BinFormat("binary128", 128, 15, 112)

FLAG_INEXACT   = 1
FLAG_UNDERFLOW = 2
FLAG_OVERFLOW  = 4
FLAG_INFINITE  = 8
FLAG_INVALID   = 16


# -----------------------------------------------------------------------------
# Fields and classes
# -----------------------------------------------------------------------------
def fields(fmt, word):
    word &= (1 << fmt.bits) - 1
    sign = word >> (fmt.bits - 1)
    exponent = (word >> fmt.fraction_bits) & fmt.exponent_max
    fraction = word & ((1 << fmt.fraction_bits) - 1)
    return sign, exponent, fraction


def is_nan(fmt, word):
    _, exponent, fraction = fields(fmt, word)
    return exponent == fmt.exponent_max and fraction != 0


def is_snan(fmt, word):
    return is_nan(fmt, word) and not word & fmt.quiet_bit


def is_inf(fmt, word):
    _, exponent, fraction = fields(fmt, word)
    return exponent == fmt.exponent_max and fraction == 0


def is_zero(fmt, word):
    _, exponent, fraction = fields(fmt, word)
    return exponent == 0 and fraction == 0


def is_subnormal(fmt, word):
    _, exponent, fraction = fields(fmt, word)
    return exponent == 0 and fraction != 0


def to_fraction(fmt, word):
    """Exact value of a finite encoding."""
    sign, exponent, fraction = fields(fmt, word)
    if exponent == fmt.exponent_max:
        raise ValueError(f"{fmt.name} not finite: {word:#x}")
    if exponent == 0:
        value = Fraction(fraction, 1 << fmt.fraction_bits) * Fraction(2) ** (1 - fmt.bias)
    else:
        significand = (1 << fmt.fraction_bits) | fraction
        value = Fraction(significand, 1 << fmt.fraction_bits) * Fraction(2) ** (exponent - fmt.bias)
    return -value if sign else value


# -----------------------------------------------------------------------------
# Reference library objects
# -----------------------------------------------------------------------------
def to_f128(word):
    return sf.Float128.from_bytes((word & ((1 << 128) - 1)).to_bytes(16, "big"))


def from_f128(value):
    return int.from_bytes(value.to_bytes(), "big")


def to_f64(word):
    return sf.Float64.from_bytes((word & ((1 << 64) - 1)).to_bytes(8, "big"))


def from_f64(value):
    return int.from_bytes(value.to_bytes(), "big")
