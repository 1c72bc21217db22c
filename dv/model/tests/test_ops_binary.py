# =============================================================================
# test_ops_binary.py : binary128 operation and flag checks
# =============================================================================
import random
from fractions import Fraction

import softfloatpy as sf

from rdq_model import defs, binfmt
from rdq_model.binfmt import BIN64, BIN128
from rdq_model.ops import execute

NX, UF, OF, DZ, NV = defs.NX, defs.UF, defs.OF, defs.DZ, defs.NV
B128 = defs.FMT_B128

ONE       = 0x3FFF << 112
TWO       = 0x4000 << 112
HALF      = 0x3FFE << 112
INF       = 0x7FFF << 112
MAX       = (0x7FFE << 112) | ((1 << 112) - 1)
MIN_NORM  = 1 << 112
MAX_SUB   = (1 << 112) - 1
QNAN      = BIN128.default_nan
QNAN_PAY  = QNAN | 0x1234
SNAN      = INF | 0x55
SIGN      = 1 << 127


def run(opcode, *words, rm=defs.RM_RNE, host=0):
    words = list(words) + [0] * (3 - len(words))
    return execute(opcode, B128, rm, *words, host=host)


def test_library_gives_canonical_nan():
    # The reference library returns the default NaN whatever the operand NaNs
    pairs = [(SNAN, QNAN_PAY), (QNAN_PAY | SIGN, QNAN_PAY), (QNAN_PAY, ONE)]
    for a, b in pairs:
        value = sf.f128_add(binfmt.to_f128(a), binfmt.to_f128(b))
        assert binfmt.from_f128(value) == 0x7FFF8000000000000000000000000000
    zero_inf = sf.f128_mul_add(binfmt.to_f128(0), binfmt.to_f128(INF),
                               binfmt.to_f128(QNAN_PAY))
    assert binfmt.from_f128(zero_inf) == QNAN


def test_nan_results():
    assert run(defs.OP_ADD, SNAN, QNAN_PAY) == (QNAN, None, NV)
    assert run(defs.OP_MUL, QNAN_PAY | SIGN, ONE) == (QNAN, None, 0)
    assert run(defs.OP_FMA, 0, INF, QNAN_PAY) == (QNAN, None, NV)
    assert run(defs.OP_SQRT, ONE | SIGN) == (QNAN, None, NV)
    assert run(defs.OP_SUB, INF, INF) == (QNAN, None, NV)
    assert run(defs.OP_DIV, 0, 0) == (QNAN, None, NV)


def test_basic_arithmetic():
    assert run(defs.OP_ADD, ONE, ONE) == (TWO, None, 0)
    assert run(defs.OP_DIV, ONE, TWO) == (HALF, None, 0)
    assert run(defs.OP_SQRT, 0x4001 << 112) == (TWO, None, 0)
    assert run(defs.OP_DIV, ONE | SIGN, 0) == (INF | SIGN, None, DZ)
    assert run(defs.OP_FMA, TWO, TWO, ONE | SIGN).result == (0x4000 << 112) | (1 << 111)


def test_inexact_and_modes():
    tiny = (0x3FFF - 113) << 112
    assert run(defs.OP_ADD, ONE, tiny) == (ONE, None, NX)
    assert run(defs.OP_ADD, ONE, tiny, rm=defs.RM_RNA) == (ONE + 1, None, NX)
    assert run(defs.OP_ADD, ONE, tiny, rm=defs.RM_RUP) == (ONE + 1, None, NX)
    assert run(defs.OP_SUB, ONE, tiny, rm=defs.RM_RTZ).result == (0x3FFE << 112) | ((1 << 112) - 1)


def test_overflow_by_mode():
    assert run(defs.OP_ADD, MAX, MAX) == (INF, None, OF | NX)
    assert run(defs.OP_ADD, MAX, MAX, rm=defs.RM_RTZ) == (MAX, None, OF | NX)
    assert run(defs.OP_ADD, MAX, MAX, rm=defs.RM_RDN) == (MAX, None, OF | NX)
    assert run(defs.OP_ADD, MAX | SIGN, MAX | SIGN, rm=defs.RM_RUP) == (MAX | SIGN, None, OF | NX)


def test_tininess_after_rounding():
    # (1 + 2^-112) * largest subnormal = MIN_NORM * (1 - 2^-224): tiny before
    # rounding, not tiny after rounding to nearest
    factor = ONE | 1
    assert run(defs.OP_MUL, factor, MAX_SUB) == (MIN_NORM, None, NX)
    assert run(defs.OP_MUL, factor, MAX_SUB, rm=defs.RM_RTZ) == (MAX_SUB, None, UF | NX)
    assert run(defs.OP_DIV, 1, TWO) == (0, None, UF | NX)
    assert run(defs.OP_DIV, 2, TWO) == (1, None, 0)


def test_exact_zero_signs():
    assert run(defs.OP_SUB, ONE, ONE).result == 0
    assert run(defs.OP_SUB, ONE, ONE, rm=defs.RM_RDN).result == SIGN
    assert run(defs.OP_ADD, SIGN, SIGN).result == SIGN


def test_compare():
    assert run(defs.OP_CMPQ, ONE, TWO)[1:] == (defs.CMP_LT, 0)
    assert run(defs.OP_CMPQ, SIGN, 0)[1:] == (defs.CMP_EQ, 0)
    assert run(defs.OP_CMPQ, INF, MAX)[1:] == (defs.CMP_GT, 0)
    assert run(defs.OP_CMPQ, QNAN, ONE)[1:] == (defs.CMP_UN, 0)
    assert run(defs.OP_CMPQ, ONE, SNAN)[1:] == (defs.CMP_UN, NV)
    assert run(defs.OP_CMPS, QNAN, ONE)[1:] == (defs.CMP_UN, NV)


def test_min_max():
    assert run(defs.OP_MIN, QNAN_PAY, TWO) == (TWO, None, 0)
    assert run(defs.OP_MAX, ONE, QNAN_PAY) == (ONE, None, 0)
    assert run(defs.OP_MAX, QNAN_PAY, QNAN_PAY | SIGN) == (QNAN, None, 0)
    assert run(defs.OP_MIN, ONE, SNAN) == (QNAN, None, NV)
    assert run(defs.OP_MIN, 0, SIGN).result == SIGN
    assert run(defs.OP_MAX, SIGN, 0).result == 0
    assert run(defs.OP_MIN, ONE | SIGN, TWO).result == ONE | SIGN
    assert run(defs.OP_MAX, ONE | SIGN, TWO).result == TWO


def test_round_to_integral():
    two_and_half = (0x4000 << 112) | (1 << 110)
    assert run(defs.OP_RINT, two_and_half) == (TWO, None, 0)
    assert run(defs.OP_RINTX, two_and_half) == (TWO, None, NX)
    assert run(defs.OP_RINT, two_and_half, rm=defs.RM_RUP).result == (0x4000 << 112) | (1 << 111)
    assert run(defs.OP_RINT, SNAN) == (QNAN, None, NV)


def test_class_and_sign():
    cases = [(SNAN, defs.CLS_SNAN), (QNAN_PAY, defs.CLS_QNAN),
             (INF | SIGN, defs.CLS_NINF), (ONE | SIGN, defs.CLS_NNORM),
             (1 | SIGN, defs.CLS_NSUB), (SIGN, defs.CLS_NZERO), (0, defs.CLS_PZERO),
             (MAX_SUB, defs.CLS_PSUB), (MIN_NORM, defs.CLS_PNORM), (INF, defs.CLS_PINF)]
    for word, code in cases:
        assert run(defs.OP_CLASS, word)[1:] == (code, 0)
    assert run(defs.OP_NEG, SNAN) == (SNAN | SIGN, None, 0)
    assert run(defs.OP_ABS, SNAN | SIGN) == (SNAN, None, 0)
    assert run(defs.OP_CPSGN, QNAN_PAY, SIGN) == (QNAN_PAY | SIGN, None, 0)


def test_binary64_conversions():
    one64 = 0x3FF0000000000000
    assert execute(defs.OP_CVTW, defs.FMT_B64, 0, one64) == (ONE, None, 0)
    assert execute(defs.OP_CVTW, defs.FMT_B64, 0, 0x7FF0000000000001) == (QNAN, None, NV)
    assert execute(defs.OP_CVTW, defs.FMT_B64, 0, 0xFFF8000000000123) == (QNAN, None, 0)
    assert run(defs.OP_CVTN, ONE) == (one64, None, 0)
    assert run(defs.OP_CVTN, MAX) == (0x7FF0000000000000, None, OF | NX)
    assert run(defs.OP_CVTN, QNAN_PAY | SIGN) == (BIN64.default_nan, None, 0)
    assert run(defs.OP_CVTN, MIN_NORM) == (0, None, UF | NX)


def test_integer_conversions():
    assert run(defs.OP_CVTSF, host=(-1) & ((1 << 64) - 1)) == (ONE | SIGN, None, 0)
    assert run(defs.OP_CVTUF, host=(1 << 64) - 1).result == (0x403E << 112) | (((1 << 63) - 1) << 49)
    assert run(defs.OP_CVTSF, host=0) == (0, None, 0)
    assert run(defs.OP_CVTFS, QNAN) == (None, (1 << 63) - 1, NV)
    assert run(defs.OP_CVTFU, INF | SIGN) == (None, 0, NV)
    assert run(defs.OP_CVTFS, HALF | SIGN, rm=defs.RM_RDN) == (None, (1 << 64) - 1, NX)


def test_integer_conversion_matches_library():
    # the reference library's results for these cases match the specification
    rng = random.Random("binary-to-integer")
    values = [0, SIGN, ONE, HALF | SIGN, QNAN, SNAN, INF, INF | SIGN, MAX]
    for exponent in range(0x3FFE, 0x3FFF + 66):
        values.append((exponent << 112) | rng.getrandbits(112))
        values.append(SIGN | (exponent << 112) | rng.getrandbits(112))
    for word in values:
        for rm, mode in [(0, sf.RoundingMode.NEAR_EVEN), (1, sf.RoundingMode.MIN_MAG),
                         (2, sf.RoundingMode.MAX), (3, sf.RoundingMode.MIN),
                         (4, sf.RoundingMode.NEAR_MAX_MAG)]:
            for opcode, function in [(defs.OP_CVTFS, sf.f128_to_i64),
                                     (defs.OP_CVTFU, sf.f128_to_ui64)]:
                sf.set_exception_flags(0)
                expected = function(binfmt.to_f128(word), mode, True).to_int()
                status = sf.get_exception_flags()
                outcome = run(opcode, word, rm=rm)
                assert outcome.host == expected & ((1 << 64) - 1), (hex(word), rm)
                assert outcome.flags == status, (hex(word), rm)


def test_to_fraction():
    assert binfmt.to_fraction(BIN128, HALF | SIGN) == Fraction(-1, 2)
    assert binfmt.to_fraction(BIN128, 1) == Fraction(1, 2 ** 16494)
