# ============================================================================
# test_xcv_random.py : random conversion streams
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from xcvbench import ALL_RM, convert_op, fma_op, mul_op, rand_operand, run_conversions, start
from xcvstim import random_pair

RANDOM_CONVERSIONS = 6000
MIXED_CONVERSIONS = 500


def random_conversion(rng):
    """A random pair and attribute. A quarter of the 32 and 64-bit sources
    carry random register bits above the value, which a read ignores."""
    opcode, fmt, word = random_pair(rng)
    upper = rng.getrandbits(96) if rng.random() < 0.25 else 0
    return convert_op(opcode, fmt, rng.choice(ALL_RM), word, upper)


@cocotb.test()
async def test_random_conversions(dut):
    """Random sources of the twelve pairs, one conversion per multiplier
    hold."""
    rng = seeded("test_random_conversions", dut._log)
    await start(dut)
    ops = [random_conversion(rng) for _ in range(RANDOM_CONVERSIONS)]
    await run_conversions(dut, ops, "random conversions")


@cocotb.test()
async def test_conversions_between_multiplies(dut):
    """Conversions with multiplies and fused multiply-adds issued in the
    first cycle the multiplier is free, before and after each conversion."""
    rng = seeded("test_conversions_between_multiplies", dut._log)
    await start(dut)
    ops = []
    for _ in range(MIXED_CONVERSIONS):
        for _ in range(rng.randrange(3)):
            rm = rng.choice(ALL_RM)
            if rng.getrandbits(1):
                ops.append(mul_op(rm, rand_operand(rng), rand_operand(rng)))
            else:
                ops.append(fma_op(rm, rand_operand(rng), rand_operand(rng), rand_operand(rng)))
        ops.append(random_conversion(rng))
    await run_conversions(dut, ops, "conversions between multiplies")
