# ============================================================================
# test_bmul_chain.py : multiplier results through the pipeline against the model
# ============================================================================

import cocotb

from bmulbench import (ALL_RM, BIAS, EMAX, FRAC_W, OP_MUL, rand_operand, rand_pair_near_range,
                       reference, run_stream, start, word)
from rdq_model.seeding import seeded


def mul_op(rm, a, b):
    return dict(opcode=OP_MUL, rm=rm, a=a, b=b, expect=reference(OP_MUL, rm, a, b),
                text=f"mul rm={rm} {a:#034x} * {b:#034x}")


@cocotb.test()
async def test_mul_random(dut):
    """Random operands over every class and rounding attribute."""
    rng = seeded("test_mul_random", dut._log)
    await start(dut)
    ops = [mul_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng)) for _ in range(1500)]
    await run_stream(dut, ops, "mul random")


@cocotb.test()
async def test_mul_range_edges(dut):
    """Products near the subnormal range, far below it, and near overflow."""
    rng = seeded("test_mul_range_edges", dut._log)
    await start(dut)
    ops = []
    for _ in range(1500):
        a, b = rand_pair_near_range(rng)
        ops.append(mul_op(rng.choice(ALL_RM), a, b))
    await run_stream(dut, ops, "mul range edges")


@cocotb.test()
async def test_mul_specials(dut):
    """Every pair of special classes in every rounding attribute."""
    await start(dut)
    values = [word(0, 0, 0), word(1, 0, 0), word(0, 0x7FFF, 0), word(1, 0x7FFF, 0),
              word(0, 0x7FFF, 1 << 111), word(1, 0x7FFF, (1 << 111) | 5), word(0, 0x7FFF, 1),
              word(1, 0x7FFF, 7), word(0, BIAS, 0), word(1, 1, 1), word(0, EMAX, (1 << FRAC_W) - 1)]
    ops = [mul_op(rm, a, b) for a in values for b in values for rm in ALL_RM]
    await run_stream(dut, ops, "mul specials")


@cocotb.test()
async def test_mul_back_to_back(dut):
    """Starts exactly seven cycles apart with mixed operands."""
    rng = seeded("test_mul_back_to_back", dut._log)
    await start(dut)
    ops = [mul_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng)) for _ in range(200)]
    await run_stream(dut, ops, "mul back to back", spacing=7)


@cocotb.test()
async def test_mul_flush(dut):
    """A flush in every cycle of an operation, including its E2 cycle."""
    rng = seeded("test_mul_flush", dut._log)
    await start(dut)
    ops = [mul_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng)) for _ in range(60)]
    spacing = 12
    flushes = [index * spacing * 2 + 1 + (index % 10) for index in range(len(ops) // 2)]
    checked = await run_stream(dut, ops, "mul flush", flush_at=flushes, spacing=spacing)
    assert checked < len(ops)
