# ============================================================================
# test_top_corner.py : named corner cases of add and subtract
# ============================================================================

import cocotb

from rdq_tb.bench import open_bench
from rdq_tb.encodings import FMT, OP, RM
from rdq_tb.operands import (B128, D64, D128, NONCANONICAL_DECLETS, binary_one,
                             binary_word, decimal_finite, decimal_infinity,
                             decimal_nan, decimal_with_declet)
from rdq_tb.program import ATTRIBUTES, Case, Instr, arith, case_program, move_in, read_out

DECIMAL_FORMS = ((FMT.D64, D64), (FMT.D128, D128))


async def run_cases(dut, name, cases, gap=0.1, ready=0.8):
    bench = await open_bench(dut, name, gap=gap, ready=ready)
    await bench.run(case_program(cases))
    await bench.finish()
    return bench


def every_attribute(opcode, fmt, a, b, name):
    return [Case(opcode, fmt, attribute, a, b, name) for attribute in ATTRIBUTES]


def negate(word, bits):
    return word ^ (1 << (bits - 1))


# ----------------------------------------------------------------------------
# Wrong swap prediction and exact zero sign
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_hc_full_length_sub_zero_sign(dut):
    """Full-length decimal128 subtraction where the operand placed as X is
    not the larger magnitude, and exact zeros whose sign follows the
    rounding attribute."""
    cases = []
    small = 1234567890123456789012345678901234
    large = 9876543210987654321098765432109876
    pairs = [
        ("equal exponents |a|<|b|", decimal_finite(D128, 0, small, 0),
         decimal_finite(D128, 0, large, 0)),
        ("equal exponents one apart", decimal_finite(D128, 0, large - 1, -7),
         decimal_finite(D128, 0, large, -7)),
        ("min vs max coefficient", decimal_finite(D128, 0, 10 ** 33, 5),
         decimal_finite(D128, 0, D128.max_coefficient, 5)),
    ]
    shorter = 123456789012345678901234567890123
    pairs.append(("larger exponent smaller magnitude",
                  decimal_finite(D128, 0, shorter, 1),
                  decimal_finite(D128, 0, 10 * shorter + 1, 0)))
    pairs.append(("larger exponent smaller magnitude, far",
                  decimal_finite(D128, 0, 1, 5),
                  decimal_finite(D128, 0, 999999, 0)))
    for label, a, b in pairs:
        cases += every_attribute(OP.SUB, FMT.D128, a, b, label)
        cases += every_attribute(OP.ADD, FMT.D128, a, negate(b, 128), label + " as add")
        cases += every_attribute(OP.SUB, FMT.D128, negate(a, 128), negate(b, 128),
                                 label + " negative")

    # Exact zeros in every format
    full = decimal_finite(D128, 0, large, -3)
    for fmt, a, bits in ((FMT.D128, full, 128),
                         (FMT.D64, decimal_finite(D64, 0, 9876543210987654, 2), 64),
                         (FMT.B128, binary_word(B128, 0, 16383 + 5, 0xABCDEF), 128)):
        cases += every_attribute(OP.SUB, fmt, a, a, "a-a")
        cases += every_attribute(OP.ADD, fmt, a, negate(a, bits), "a+(-a)")
        cases += every_attribute(OP.SUB, fmt, negate(a, bits), negate(a, bits), "(-a)-(-a)")
    for fmt, zero, bits in ((FMT.D128, decimal_finite(D128, 0, 0, 7), 128),
                            (FMT.D64, decimal_finite(D64, 0, 0, -3), 64),
                            (FMT.B128, 0, 128)):
        minus = negate(zero, bits)
        cases += every_attribute(OP.ADD, fmt, zero, minus, "+0 + -0")
        cases += every_attribute(OP.ADD, fmt, minus, minus, "-0 + -0")
        cases += every_attribute(OP.SUB, fmt, zero, zero, "+0 - +0")
        cases += every_attribute(OP.SUB, fmt, minus, zero, "-0 - +0")
    cases += every_attribute(OP.SUB, FMT.D128, decimal_finite(D128, 0, 0, 9),
                             decimal_finite(D128, 0, 0, -9), "zeros of different exponent")
    await run_cases(dut, "test_hc_full_length_sub_zero_sign", cases)


# ----------------------------------------------------------------------------
# Rounding carry at the top exponent
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_carry_top_exponent_vs_foldown(dut):
    """A rounding carry into digit P+1 at qmax must overflow, while the same
    carry one exponent lower, or an exact sum of P digits at qmax, stays
    finite and is not folded."""
    cases = []
    for fmt, form in DECIMAL_FORMS:
        top = form.max_coefficient
        qmax = form.qmax
        for sign in (0, 1):
            bits = form.bits
            def signed(word):
                return negate(word, bits) if sign else word
            cases += every_attribute(OP.ADD, fmt, signed(decimal_finite(form, 0, top, qmax)),
                                     signed(decimal_finite(form, 0, 5, qmax - 1)),
                                     "carry at qmax")
            cases += every_attribute(OP.ADD, fmt, signed(decimal_finite(form, 0, top, qmax)),
                                     signed(decimal_finite(form, 0, 4, qmax - 1)),
                                     "below half at qmax")
            cases += every_attribute(OP.ADD, fmt, signed(decimal_finite(form, 0, top, qmax)),
                                     signed(decimal_finite(form, 0, 1, qmax)),
                                     "exact P+1 digits at qmax")
            cases += every_attribute(OP.ADD, fmt, signed(decimal_finite(form, 0, top, qmax - 1)),
                                     signed(decimal_finite(form, 0, 5, qmax - 2)),
                                     "carry one below qmax")
            cases += every_attribute(OP.ADD, fmt, signed(decimal_finite(form, 0, top - 1, qmax)),
                                     signed(decimal_finite(form, 0, 1, qmax)),
                                     "exact max at qmax")
            cases += every_attribute(OP.ADD, fmt, signed(decimal_finite(form, 0, 1, qmax)),
                                     signed(decimal_finite(form, 0, 0, qmax)),
                                     "short coefficient at qmax")
            cases += every_attribute(OP.SUB, fmt, signed(decimal_finite(form, 0, top, qmax)),
                                     signed(decimal_finite(form, 1, 5, qmax - 1)),
                                     "carry at qmax by subtraction")
    await run_cases(dut, "test_carry_top_exponent_vs_foldown", cases)


# ----------------------------------------------------------------------------
# Non-canonical encodings
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_noncanonical_declets(dut):
    """Each of the 24 non-canonical declets in operands of both decimal
    formats, in coefficients and NaN payloads, plus infinities and NaNs with
    stray continuation or trailing bits. Results must be canonical."""
    cases = []
    attributes = ATTRIBUTES
    for fmt, form in DECIMAL_FORMS:
        zero = decimal_finite(form, 0, 0, 0)
        one = decimal_finite(form, 0, 1, -2)
        wide = decimal_finite(form, 0, form.max_coefficient // 3, -form.digits)
        for index, declet in enumerate(NONCANONICAL_DECLETS):
            position = index % form.declets
            operand = decimal_with_declet(form, decimal_finite(form, index % 2, 123456, -5),
                                          position, declet)
            attribute = attributes[index % len(attributes)]
            cases.append(Case(OP.ADD, fmt, attribute, operand, zero, f"declet {declet:#x} + 0"))
            cases.append(Case(OP.SUB, fmt, attribute, operand, operand, f"declet {declet:#x} self"))
            cases.append(Case(OP.ADD, fmt, attribute, one, operand, f"1 + declet {declet:#x}"))
            cases.append(Case(OP.SUB, fmt, attribute, wide, operand, f"wide - declet {declet:#x}"))
            quiet = decimal_nan(form, 0, raw_trailing=declet << (10 * position))
            signaling = decimal_nan(form, 1, signaling=True,
                                    raw_trailing=declet << (10 * ((index + 1) % form.declets)))
            cases.append(Case(OP.ADD, fmt, attribute, quiet, one, f"qnan payload {declet:#x}"))
            cases.append(Case(OP.SUB, fmt, attribute, one, signaling, f"snan payload {declet:#x}"))
        junk_inf = decimal_infinity(form, 1, trailing_junk=(1 << form.trailing_bits) - 1,
                                    continuation_junk=(1 << form.continuation) - 1)
        junk_nan = decimal_nan(form, 0, payload=77, continuation_junk=(1 << (form.continuation - 1)) - 1)
        for attribute in ATTRIBUTES[:5]:
            cases.append(Case(OP.ADD, fmt, attribute, junk_inf, one, "inf with stray bits"))
            cases.append(Case(OP.SUB, fmt, attribute, one, junk_nan, "qnan with stray bits"))
            cases.append(Case(OP.ADD, fmt, attribute, junk_inf, junk_inf, "inf + inf stray"))
    await run_cases(dut, "test_noncanonical_declets", cases)


# ----------------------------------------------------------------------------
# Subnormal results
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_subnormal_results(dut):
    """Sums and differences that land in, leave or cross the subnormal
    range in every format."""
    cases = []
    for fmt, form in DECIMAL_FORMS:
        qmin = form.qmin
        digits = form.digits
        pairs = [
            ("sub + sub", decimal_finite(form, 0, 12345, qmin), decimal_finite(form, 0, 678, qmin)),
            ("min_norm - min_sub", decimal_finite(form, 0, 10 ** (digits - 1), qmin),
             decimal_finite(form, 0, 1, qmin)),
            ("max_sub + min_sub", decimal_finite(form, 0, 10 ** (digits - 1) - 1, qmin),
             decimal_finite(form, 0, 1, qmin)),
            ("cancel to sub", decimal_finite(form, 0, 10 ** (digits - 1) + 5, qmin + 1),
             decimal_finite(form, 0, 10 ** digits - 3, qmin)),
            ("min_sub - min_sub", decimal_finite(form, 0, 1, qmin), decimal_finite(form, 0, 1, qmin)),
            ("normal - near", decimal_finite(form, 0, 3 * 10 ** (digits - 1), qmin + 2),
             decimal_finite(form, 0, 3 * 10 ** (digits - 1) - 1, qmin + 2)),
            ("sub + normal", decimal_finite(form, 1, 7, qmin),
             decimal_finite(form, 0, 10 ** (digits - 1), qmin + digits)),
        ]
        for label, a, b in pairs:
            cases += every_attribute(OP.SUB, fmt, a, b, label)
            cases += every_attribute(OP.ADD, fmt, a, negate(b, form.bits), label + " as add")
    top_fraction = (1 << 112) - 1
    binary_pairs = [
        ("min_norm - min_sub", binary_word(B128, 0, 1, 0), binary_word(B128, 0, 0, 1)),
        ("max_sub + min_sub", binary_word(B128, 0, 0, top_fraction), binary_word(B128, 0, 0, 1)),
        ("sub - sub", binary_word(B128, 0, 0, 0x123456789), binary_word(B128, 0, 0, 0x23456789A)),
        ("normal - near", binary_word(B128, 0, 3, 0x5), binary_word(B128, 0, 3, 0x4)),
        ("cancel across", binary_word(B128, 0, 2, 0), binary_word(B128, 0, 1, top_fraction)),
        ("sub + tiny normal", binary_word(B128, 1, 0, 77), binary_word(B128, 0, 1, 3)),
        ("one - near one", binary_one(B128), binary_word(B128, 0, 16382, top_fraction)),
    ]
    for label, a, b in binary_pairs:
        cases += every_attribute(OP.SUB, FMT.B128, a, b, label)
        cases += every_attribute(OP.ADD, FMT.B128, a, negate(b, 128), label + " as add")
    await run_cases(dut, "test_subnormal_results", cases)


# ----------------------------------------------------------------------------
# Overflow
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_overflow_every_attribute(dut):
    """Overflow of both signs in every format under every attribute, by
    addition and subtraction, and results just short of overflow."""
    cases = []
    for fmt, form in DECIMAL_FORMS:
        top = decimal_finite(form, 0, form.max_coefficient, form.qmax)
        half = decimal_finite(form, 0, 5, form.qmax - 1)
        small = decimal_finite(form, 0, 1, form.qmax - 3)
        for sign in (0, 1):
            def signed(word):
                return negate(word, form.bits) if sign else word
            cases += every_attribute(OP.ADD, fmt, signed(top), signed(top), "max + max")
            cases += every_attribute(OP.SUB, fmt, signed(top), negate(signed(top), form.bits),
                                     "max - (-max)")
            cases += every_attribute(OP.ADD, fmt, signed(top), signed(half), "max + half ulp")
            cases += every_attribute(OP.ADD, fmt, signed(top), signed(small), "max + small")
    top = binary_word(B128, 0, B128.max_biased - 1, (1 << 112) - 1)
    half = binary_word(B128, 0, B128.max_biased - 1 - 113, 0)
    quarter = binary_word(B128, 0, B128.max_biased - 1 - 114, 0)
    for sign in (0, 1):
        def signed(word):
            return negate(word, 128) if sign else word
        cases += every_attribute(OP.ADD, FMT.B128, signed(top), signed(top), "max + max")
        cases += every_attribute(OP.SUB, FMT.B128, signed(top), negate(signed(top), 128),
                                 "max - (-max)")
        cases += every_attribute(OP.ADD, FMT.B128, signed(top), signed(half), "max + half ulp")
        cases += every_attribute(OP.ADD, FMT.B128, signed(top), signed(quarter), "max + quarter ulp")
    await run_cases(dut, "test_overflow_every_attribute", cases)


# ----------------------------------------------------------------------------
# Fold-down
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_foldown_clamp(dut):
    """Results whose exponent exceeds qmax with room in the coefficient are
    folded down without a flag, and those without room overflow. A sum
    never needs the fold, so scaleB and multiply produce these results."""
    bench = await open_bench(dut, "test_foldown_clamp", ready=0.8)
    program = []
    result = 16
    for fmt, form in DECIMAL_FORMS:
        qmax = form.qmax
        values = [decimal_finite(form, 0, 1, qmax), decimal_finite(form, 1, 1234, qmax - 11),
                  decimal_finite(form, 0, 10 ** (form.digits - 1), qmax),
                  decimal_finite(form, 0, 1, 1)]
        for reg, value in enumerate(values):
            program += move_in(reg, value)
        for source, count in ((0, 1), (0, form.digits - 1), (0, form.digits), (1, 11),
                              (1, 12), (1, form.digits - 3), (2, 1), (2, 0)):
            for rm in (RM.RNE, RM.RTZ):
                program.append(Instr(OP.SCALEB, fmt, rm, source, 0, 0, result, count,
                                     note=f"scaleB r{source} by {count}"))
                program += read_out(result)
        program.append(arith(OP.MUL, fmt, RM.RNE, 0, 3, result, note="1Eqmax x 1E1"))
        program += read_out(result)
        program.append(arith(OP.MUL, fmt, RM.RNE, 2, 3, result, note="full at qmax x 1E1"))
        program += read_out(result)
    await bench.run(program)
    await bench.finish()
