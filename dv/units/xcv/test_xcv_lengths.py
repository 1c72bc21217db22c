# ============================================================================
# test_xcv_lengths.py : every coefficient length, power-of-five row and width
# ============================================================================
# The power-of-five table splits 5^j into 5^(64a) x 5^b (rdq_xcv.vh). A decimal
# exponent reaches every b when it takes every value modulo 64, which is what
# these streams aim at, whatever offset the datapath adds to the exponent.

import math
from fractions import Fraction

import cocotb

from rdq_model import defs
from rdq_model.seeding import seeded

from xcvbench import ALL_RM, BINARY, DECIMAL, run_conversions, start, to_format
from xcvstim import LOG2_10, binary_near, binary_subnormal, decimal_word, emin, of_length, precision

D32, D64, D128 = defs.FMT_D32, defs.FMT_D64, defs.FMT_D128
B64, B128 = defs.FMT_B64, defs.FMT_B128
ROWS = 64


def exponent_in_row(rng, row, low, high):
    """A random exponent q with q mod 64 = row in [low, high], or None."""
    first = low + (row - low) % ROWS
    if first > high:
        return None
    return first + ROWS * rng.randrange((high - first) // ROWS + 1)


@cocotb.test()
async def test_decimal_lengths_every_row(dut):
    """Decimal sources of every coefficient length at every exponent row,
    mostly inside the destination's range."""
    rng = seeded("test_decimal_lengths_every_row", dut._log)
    await start(dut)
    ops = []
    for fmt in (D32, D64, D128):
        spec = DECIMAL[fmt]
        for length in range(1, spec.digits + 1):
            for row in range(ROWS):
                index = len(ops)
                target = (B64, B128)[index % 2]
                low = math.floor((emin(target) - precision(target)) / LOG2_10) - length
                high = math.floor((BINARY[target].bias + 1) / LOG2_10) - length + 2
                low, high = max(low, spec.qmin), min(high, spec.qmax)
                exponent = None
                if rng.random() < 0.8:
                    exponent = exponent_in_row(rng, row, low, high)
                if exponent is None:
                    exponent = exponent_in_row(rng, row, spec.qmin, spec.qmax)
                word = decimal_word(fmt, rng.getrandbits(1), of_length(rng, length), exponent)
                ops.append(to_format(target, fmt, ALL_RM[index % len(ALL_RM)], word))
    await run_conversions(dut, ops, "decimal lengths at every row")


@cocotb.test()
async def test_binary_sources_every_row(dut):
    """Binary sources whose decimal result exponent takes every row, two per
    row for each source and destination."""
    rng = seeded("test_binary_sources_every_row", dut._log)
    await start(dut)
    ops = []
    for fmt in (B64, B128):
        for target in (D32, D64, D128):
            spec = DECIMAL[target]
            low = math.floor((emin(fmt) - precision(fmt) + 1) / LOG2_10) - spec.digits + 1
            high = math.floor((BINARY[fmt].bias + 1) / LOG2_10) - spec.digits - 1
            low, high = max(low, spec.qmin - 2), min(high, spec.qmax + 2)
            for row in range(ROWS):
                for _ in range(2):
                    exponent = exponent_in_row(rng, row, low, high)
                    value = Fraction(of_length(rng, spec.digits)) * Fraction(10) ** exponent
                    word = binary_near(fmt, rng.getrandbits(1), value)
                    ops.append(to_format(target, fmt, ALL_RM[len(ops) % len(ALL_RM)], word))
    await run_conversions(dut, ops, "binary sources at every row")


@cocotb.test()
async def test_subnormal_widths(dut):
    """Subnormal binary sources of every significand width into each decimal
    format, and decimal sources at qmin of every length into each binary
    format, the attributes in rotation."""
    rng = seeded("test_subnormal_widths", dut._log)
    await start(dut)
    ops = []
    for fmt in (B64, B128):
        for width in range(1, BINARY[fmt].fraction_bits + 1):
            for target in (D32, D64, D128):
                word = binary_subnormal(fmt, len(ops) % 2, width, rng.getrandbits(width))
                ops.append(to_format(target, fmt, ALL_RM[len(ops) % len(ALL_RM)], word))
    for fmt in (D32, D64, D128):
        spec = DECIMAL[fmt]
        for length in range(1, spec.digits + 1):
            for target in (B64, B128):
                word = decimal_word(fmt, len(ops) % 2, of_length(rng, length), spec.qmin)
                ops.append(to_format(target, fmt, ALL_RM[len(ops) % len(ALL_RM)], word))
    await run_conversions(dut, ops, "subnormal widths")
