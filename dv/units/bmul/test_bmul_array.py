# ============================================================================
# test_bmul_array.py : Booth array and accumulator against integer products
# ============================================================================

import cocotb

from bmulbench import (ALL_RM, EMAX, FRAC_W, OP_MUL, BIAS, run_stream, start, window_of,
                       word)
from rdq_model.seeding import seeded

ONES = (1 << FRAC_W) - 1
ALT_A = int("10" * 56, 2)
ALT_B = int("01" * 56, 2)


def check_bundle(dut, op, failures):
    window, sticky, exp = op["bundle"]
    got_sum = int(dut.bmul_sum_e4.value)
    got_carry = int(dut.bmul_carry_e4.value)
    got_cin = int(dut.bmul_cin_e4.value)
    got = ((got_sum + got_carry + got_cin), int(dut.bmul_sticky_e4.value),
           int(dut.bmul_exp_e4.value), int(dut.bmul_sign_e4.value))
    want = (window, sticky, exp & 0xFFFF, op["sign"])
    if got != want or got_carry & ((1 << 30) - 1):
        failures.append((op["text"], got, want))


def array_op(rm, a, b):
    return dict(opcode=OP_MUL, rm=rm, a=a, b=b, bundle=window_of(a, b),
                sign=(a ^ b) >> 127, text=f"mul {a:#034x} * {b:#034x}")


def significands(rng, count):
    fixed = [0, ONES, ALT_A, ALT_B, 1, 1 << (FRAC_W - 1), ONES ^ 1, ONES >> 1]
    values = [(x, y) for x in fixed for y in fixed]
    for _ in range(count):
        values.append((rng.getrandbits(FRAC_W), rng.getrandbits(FRAC_W)))
    return values


@cocotb.test()
async def test_array_products(dut):
    """Normal operands: all-ones, alternating and random significands."""
    rng = seeded("test_array_products", dut._log)
    await start(dut)
    ops = []
    for frac_a, frac_b in significands(rng, 300):
        exp_a = rng.randrange(BIAS - 2000, BIAS + 2000)
        exp_b = rng.randrange(BIAS - 2000, BIAS + 2000)
        a = word(rng.getrandbits(1), exp_a, frac_a)
        b = word(rng.getrandbits(1), exp_b, frac_b)
        ops.append(array_op(rng.choice(ALL_RM), a, b))
    await run_stream(dut, ops, "array products", on_e4=check_bundle)


@cocotb.test()
async def test_array_subnormal_operands(dut):
    """Subnormal operands reach the array normalized, with the product in [1, 4)."""
    rng = seeded("test_array_subnormal_operands", dut._log)
    await start(dut)
    ops = []
    for _ in range(200):
        frac_a = rng.getrandbits(FRAC_W) >> rng.randrange(FRAC_W) or 1
        exp_b = rng.randrange(BIAS, EMAX + 1)
        b = word(rng.getrandbits(1), exp_b, rng.choice((ONES, ALT_B, rng.getrandbits(FRAC_W))))
        a = word(rng.getrandbits(1), 0, frac_a)
        ops.append(array_op(rng.choice(ALL_RM), a, b))
    await run_stream(dut, ops, "array subnormal operands", on_e4=check_bundle)
