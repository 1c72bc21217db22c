# =============================================================================
# decfmt.py : decimal32/64/128 DPD encode and decode
# =============================================================================
import decimal
from dataclasses import dataclass
from decimal import Decimal

from .dpd import declets_to_int, int_to_declets

FINITE = "finite"
INF = "inf"
QNAN = "qnan"
SNAN = "snan"


@dataclass(frozen=True)
class DecFormat:
    name:      str
    bits:      int
    digits:    int
    cont_bits: int
    declets:   int
    bias:      int
    emax:      int

    @property
    def qmin(self):
        return -self.bias

    @property
    def qmax(self):
        return 3 * (1 << self.cont_bits) - 1 - self.bias

    @property
    def emin(self):
        return 1 - self.emax

    def context(self, rounding=decimal.ROUND_HALF_EVEN):
        return decimal.Context(prec=self.digits, Emax=self.emax,
                               Emin=self.emin, clamp=1, rounding=rounding,
                               traps=[], flags=[])


# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
DEC32  = DecFormat("decimal32",  32,  7,  6,  2,  101,   96)
DEC64  = DecFormat("decimal64",  64,  16, 8,  5,  398,   384)
DEC128 = DecFormat("decimal128", 128, 34, 12, 11, 6176,  6144)


@dataclass(frozen=True)
class DecRecord:
    kind:        str
    sign:        int = 0
    coefficient: int = 0
    exponent:    int = 0
    payload:     int = 0


# -----------------------------------------------------------------------------
# Bit level
# -----------------------------------------------------------------------------
def decode(fmt, word):
    """Split an encoding into a record. Non-canonical declets read as the
    standard's decode rules give them."""
    word &= (1 << fmt.bits) - 1
    trailing_bits = 10 * fmt.declets
    sign = word >> (fmt.bits - 1)
    combination = (word >> (fmt.bits - 6)) & 0x1F
    continuation = (word >> trailing_bits) & ((1 << fmt.cont_bits) - 1)
    trailing = declets_to_int(word & ((1 << trailing_bits) - 1), fmt.declets)

    if combination >> 1 == 0b1111:
        if combination & 1 == 0:
            return DecRecord(INF, sign)
        signaling = continuation >> (fmt.cont_bits - 1)
        return DecRecord(SNAN if signaling else QNAN, sign, payload=trailing)

    if combination >> 3 == 0b11:
        exponent_high = (combination >> 1) & 0b11
        leading = 8 + (combination & 1)
    else:
        exponent_high = combination >> 3
        leading = combination & 0b111
    biased = (exponent_high << fmt.cont_bits) | continuation
    # DPD cannot hold a coefficient above 10^P - 1 or a payload above
    # 10^(P-1) - 1, so neither needs the read-as-zero rule of BID.
    coefficient = leading * 10 ** (3 * fmt.declets) + trailing
    return DecRecord(FINITE, sign, coefficient, biased - fmt.bias)


def encode(fmt, record):
    """Canonical encoding of a record that fits the format."""
    trailing_bits = 10 * fmt.declets
    sign = record.sign << (fmt.bits - 1)
    combination_shift = fmt.bits - 6

    if record.kind == INF:
        return sign | (0b11110 << combination_shift)
    if record.kind in (QNAN, SNAN):
        if not 0 <= record.payload < 10 ** (fmt.digits - 1):
            raise ValueError(f"{fmt.name} payload too long: {record.payload}")
        signaling = 1 if record.kind == SNAN else 0
        return (sign | (0b11111 << combination_shift)
                | (signaling << (combination_shift - 1))
                | int_to_declets(record.payload, fmt.declets))

    if not 0 <= record.coefficient < 10 ** fmt.digits:
        raise ValueError(f"{fmt.name} coefficient too long: {record.coefficient}")
    if not fmt.qmin <= record.exponent <= fmt.qmax:
        raise ValueError(f"{fmt.name} exponent out of range: {record.exponent}")
    biased = record.exponent + fmt.bias
    exponent_high = biased >> fmt.cont_bits
    continuation = biased & ((1 << fmt.cont_bits) - 1)
    leading, trailing = divmod(record.coefficient, 10 ** (3 * fmt.declets))
    if leading < 8:
        combination = (exponent_high << 3) | leading
    else:
        combination = 0b11000 | (exponent_high << 1) | (leading & 1)
    return (sign | (combination << combination_shift)
            | (continuation << trailing_bits)
            | int_to_declets(trailing, fmt.declets))


def canonical(fmt, word):
    return encode(fmt, decode(fmt, word))


# -----------------------------------------------------------------------------
# Python Decimal
# -----------------------------------------------------------------------------
def record_to_decimal(record):
    if record.kind == INF:
        return Decimal((record.sign, (0,), "F"))
    if record.kind in (QNAN, SNAN):
        marker = "N" if record.kind == SNAN else "n"
        digits = tuple(int(c) for c in str(record.payload)) if record.payload else ()
        return Decimal((record.sign, digits, marker))
    digits = tuple(int(c) for c in str(record.coefficient))
    return Decimal((record.sign, digits, record.exponent))


def decimal_to_record(value):
    sign, digits, exponent = value.as_tuple()
    number = int("".join(map(str, digits))) if digits else 0
    if exponent == "F":
        return DecRecord(INF, sign)
    if exponent == "n":
        return DecRecord(QNAN, sign, payload=number)
    if exponent == "N":
        return DecRecord(SNAN, sign, payload=number)
    return DecRecord(FINITE, sign, number, exponent)


def to_decimal(fmt, word):
    return record_to_decimal(decode(fmt, word))


def from_decimal(fmt, value):
    return encode(fmt, decimal_to_record(value))


# -----------------------------------------------------------------------------
# Classes
# -----------------------------------------------------------------------------
def is_nan(record):
    return record.kind in (QNAN, SNAN)


def is_subnormal(fmt, record):
    if record.kind != FINITE or record.coefficient == 0:
        return False
    adjusted = record.exponent + len(str(record.coefficient)) - 1
    return adjusted < fmt.emin
