# ============================================================================
# test_top_arith.py : add and subtract over operand classes and attributes
# ============================================================================

import os

import cocotb

from rdq_tb.bench import open_bench
from rdq_tb.encodings import FMT, OP
from rdq_tb.operands import (B128, D64, D128, binary_one, binary_word,
                             decimal_finite, operands)
from rdq_tb.program import ATTRIBUTES, Case, case_program, preloaded_sweep

# Every pair of operand classes runs under every attribute. Set to 0 for a
# quick run with one attribute per pair and opcode in rotation.
FULL_CROSS = os.environ.get("RDQ_FULL_CROSS", "1") == "1"


async def sweep(dut, name, fmt):
    bench = await open_bench(dut, name, gap=0.05, ready=0.9)
    named = operands(fmt)
    await bench.run(preloaded_sweep(fmt, named, full=FULL_CROSS))
    await bench.finish()


# ----------------------------------------------------------------------------
# Class sweeps
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_add_sub_decimal64(dut):
    await sweep(dut, "test_add_sub_decimal64", FMT.D64)


@cocotb.test()
async def test_add_sub_decimal128(dut):
    await sweep(dut, "test_add_sub_decimal128", FMT.D128)


@cocotb.test()
async def test_add_sub_binary128(dut):
    await sweep(dut, "test_add_sub_binary128", FMT.B128)


# ----------------------------------------------------------------------------
# Rounding attributes
# ----------------------------------------------------------------------------
def decimal_rounding_pairs(form):
    digits = form.digits
    even = int("1234567890" * 4) % (10 ** digits)
    even -= even % 2
    if even < 10 ** (digits - 1):
        even += 10 ** (digits - 1)
    odd = even + 1
    pairs = []
    for sign in (0, 1):
        for base in (even, odd):
            for coefficient, exponent in ((5, -1), (4, -1), (6, -1),
                                          (50000001, -8), (49999999, -8), (15, -1)):
                pairs.append((f"{'-' if sign else '+'}{base % 100}+{coefficient}E{exponent}",
                              decimal_finite(form, sign, base, 0),
                              decimal_finite(form, sign, coefficient, exponent)))
        pairs.append(("cancel", decimal_finite(form, sign, 10 ** (digits - 1), 0),
                      decimal_finite(form, 1 - sign, 1, -digits)))
    return pairs


def binary_rounding_pairs():
    bias = 16383
    one = binary_one(B128)
    odd = binary_word(B128, 0, bias, 1)
    pairs = []
    for sign in (0, 1):
        for label, a in (("one", one), ("odd", odd)):
            a = a | (sign << 127)
            for fraction_label, b in (
                    ("half", binary_word(B128, sign, bias - 113, 0)),
                    ("above_half", binary_word(B128, sign, bias - 113, 1 << 25)),
                    ("quarter", binary_word(B128, sign, bias - 114, 0)),
                    ("three_quarter", binary_word(B128, sign, bias - 113, 1 << 111))):
                pairs.append((f"{label}+{fraction_label}", a, b))
        pairs.append(("cancel", binary_word(B128, sign, bias, 0),
                      binary_word(B128, 1 - sign, bias - 200, 7)))
    return pairs


@cocotb.test()
async def test_rounding_attributes(dut):
    """Ties, near ties and cancellations in every format under every
    rounding attribute, the dynamic one with each control register mode."""
    bench = await open_bench(dut, "test_rounding_attributes", gap=0.1, ready=0.8)
    cases = []
    for fmt, pairs in ((FMT.D64, decimal_rounding_pairs(D64)),
                       (FMT.D128, decimal_rounding_pairs(D128)),
                       (FMT.B128, binary_rounding_pairs())):
        for name, a, b in pairs:
            for attribute in ATTRIBUTES:
                for opcode in (OP.ADD, OP.SUB):
                    cases.append(Case(opcode, fmt, attribute, a, b, name))
    await bench.run(case_program(cases))
    await bench.finish()
