# ============================================================================
# test_xcv_cases.py : directed conversions, special operands and hard cases
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model import defs
from rdq_model.seeding import seeded

from xcvbench import (ALL_RM, BINARY, CONVERT_TO, DECIMAL, PAIRS, convert_op, run_conversions,
                      start, to_format)
from xcvstim import (FREE_DECLETS, binary_largest, binary_near, binary_specials, binary_word,
                     decimal_specials, decimal_word, table_ops, with_free_declet)

D32, D64, D128 = defs.FMT_D32, defs.FMT_D64, defs.FMT_D128
B64, B128 = defs.FMT_B64, defs.FMT_B128


def every_rm(opcode, fmt, words):
    return [convert_op(opcode, fmt, rm, word) for word in words for rm in ALL_RM]


def b64_hex(text):
    return binary_near(B64, 0, Fraction(float.fromhex(text)))


# ----------------------------------------------------------------------------
# Worked examples
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_spec_examples(dut):
    """0.5, 1024 and 10^22 to every decimal format, 15E-1 to both binary
    formats, and the binary64 values next to D32 ties that a double rounding
    would get wrong, in every attribute."""
    await start(dut)
    ops = []
    for fmt in (B64, B128):
        words = [binary_near(fmt, 0, value) for value in
                 (Fraction(1, 2), Fraction(1024), Fraction(10) ** 22, Fraction(15),
                  Fraction(3, 8))]
        words.append(words[0] | (1 << (BINARY[fmt].bits - 1)))
        for target in (D32, D64, D128):
            ops += every_rm(CONVERT_TO[target], fmt, words)
    for text in ("0x1.3c0c9d9d3458bp+0", "0x1.000008637bd06p+0"):
        value = Fraction(float.fromhex(text))
        ops += every_rm(defs.OP_CVTD32, B64, [b64_hex(text)])
        ops += every_rm(defs.OP_CVTD32, B128, [binary_near(B128, 0, value)])
    for fmt in (D32, D64, D128):
        words = [decimal_word(fmt, 0, 15, -1), decimal_word(fmt, 1, 150, -2),
                 decimal_word(fmt, 0, 1, -1)]
        for target in (B64, B128):
            ops += every_rm(CONVERT_TO[target], fmt, words)
    # 2^53 + 1 lies halfway between two binary64 values
    ops += every_rm(defs.OP_CVTB64, D64, [decimal_word(D64, sign, (1 << 53) + 1, 0)
                                          for sign in (0, 1)])
    await run_conversions(dut, ops, "worked examples")


# ----------------------------------------------------------------------------
# Special operands
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_special_operands(dut):
    """Zeros, infinities and NaNs of both signs, NaN payloads, and the bits
    that infinities and NaNs ignore, for the twelve pairs and every
    attribute."""
    await start(dut)
    ops = []
    for opcode, fmt in PAIRS:
        words = binary_specials(fmt) if fmt in BINARY else decimal_specials(fmt)
        ops += every_rm(opcode, fmt, words)
    await run_conversions(dut, ops, "special operands")


@cocotb.test()
async def test_non_canonical_declets(dut):
    """Every free declet, with each non-zero value of its bits 9:8, in each
    declet position of each decimal format."""
    rng = seeded("test_non_canonical_declets", dut._log)
    await start(dut)
    ops = []
    for fmt in (D32, D64, D128):
        spec = DECIMAL[fmt]
        for index in range(spec.declets):
            for declet in FREE_DECLETS:
                base = decimal_word(fmt, rng.getrandbits(1), rng.randrange(10 ** spec.digits),
                                    rng.randrange(-30, 30))
                for high in (1, 2, 3):
                    word = with_free_declet(fmt, base, index, declet, high)
                    target = rng.choice((B64, B128))
                    ops.append(to_format(target, fmt, rng.choice(ALL_RM), word))
    await run_conversions(dut, ops, "non-canonical declets")


# ----------------------------------------------------------------------------
# Range limits
# ----------------------------------------------------------------------------
def largest_decimal(fmt, sign):
    spec = DECIMAL[fmt]
    return decimal_word(fmt, sign, 10 ** spec.digits - 1, spec.qmax)


@cocotb.test()
async def test_range_limits(dut):
    """The largest and smallest magnitudes of each source into each
    destination, which overflow and underflow where the ranges allow it,
    and values next to each destination's overflow and tininess limits."""
    await start(dut)
    ops = []
    for opcode, fmt in PAIRS:
        for sign in (0, 1):
            if fmt in BINARY:
                words = [binary_largest(fmt, sign), binary_word(fmt, sign, 0, 1),
                         binary_word(fmt, sign, 1, 0)]
            else:
                words = [largest_decimal(fmt, sign), decimal_word(fmt, sign, 1, -10000)]
            ops += every_rm(opcode, fmt, words)

    # Next to 9999999.5E90, the D32 overflow limit under RNE
    limit = Fraction(99999995) * Fraction(10) ** 89
    for fmt in (B64, B128):
        word = binary_near(fmt, 0, limit)
        ops += every_rm(defs.OP_CVTD32, fmt, [word - 1, word, word + 1])

    # Next to 10^-95 and 10^-383, the D32 and D64 normal limits
    for fmt, target, power in ((B64, D32, 95), (B128, D32, 95), (B128, D64, 383)):
        word = binary_near(fmt, 0, Fraction(1, 10 ** power))
        ops += every_rm(CONVERT_TO[target], fmt, [word - 1, word, word + 1])

    # Next to 2^-1022 and to the binary64 overflow limit, from 34 digits
    below = (Fraction(2) ** -1022 * Fraction(10) ** 341).__floor__()
    ops += every_rm(defs.OP_CVTB64, D128, [decimal_word(D128, 0, below + step, -341)
                                           for step in (-1, 0, 1, 2)])
    edge = (Fraction(2) ** 1024 - Fraction(2) ** 970) * Fraction(10) ** -275
    for step in (-1, 0, 1):
        ops += every_rm(defs.OP_CVTB64, D128, [decimal_word(D128, 0, edge.__floor__() + step,
                                                            275)])
    await run_conversions(dut, ops, "range limits")


# ----------------------------------------------------------------------------
# Hard cases
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_hard_cases(dut):
    """Sources closest to a rounding boundary, from the worst-case search, in
    every attribute and with both signs."""
    await start(dut)
    ops = table_ops("xcv_hard.txt")
    await run_conversions(dut, ops, "xcv_hard.txt")
