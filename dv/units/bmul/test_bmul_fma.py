# ============================================================================
# test_bmul_fma.py : fused multiply-add through the chain against the model
# ============================================================================

import cocotb

from bmulbench import (ALL_RM, BIAS, EMAX, FRAC_W, K_FMA, fma_op, mul_op, normalized,
                       rand_operand, rand_pair_near_range, run_stream, start, word)
from rdq_model import defs
from rdq_model.seeding import seeded

ONE = word(0, BIAS, 0)
SIG_MASK = (1 << (FRAC_W + 1)) - 1


def from_value(sign, sig, exp):
    """Binary128 word of sig * 2^exp, which must be exactly representable."""
    while sig and sig >> (FRAC_W + 1):
        assert sig & 1 == 0
        sig >>= 1
        exp += 1
    if sig == 0:
        return word(sign, 0, 0)
    shift = FRAC_W + 1 - sig.bit_length()
    sig <<= shift
    exp -= shift
    field = exp + BIAS + FRAC_W
    if field < 1:
        sig >>= 1 - field
        field = 0
    assert field <= EMAX
    return word(sign, field, sig & ((1 << FRAC_W) - 1))


def addend_at(rng, a, b, distance, sign=None):
    """An addend whose leading bit lies distance bits above the product's."""
    sig_a, exp_a = normalized(a)
    sig_b, exp_b = normalized(b)
    lead = (sig_a * sig_b).bit_length() - 1 + exp_a + exp_b - 2 * (BIAS + FRAC_W)
    exp = lead + distance - FRAC_W
    field = exp + BIAS + FRAC_W
    if field < 1 or field > EMAX:
        return None
    if sign is None:
        sign = rng.getrandbits(1)
    return word(sign, field, rng.getrandbits(FRAC_W))


def mid_operand(rng, low=-1000, high=1000):
    return word(rng.getrandbits(1), BIAS + rng.randrange(low, high), rng.getrandbits(FRAC_W))


@cocotb.test()
async def test_fma_random(dut):
    """Random operands over every class and rounding attribute."""
    rng = seeded("test_fma_random", dut._log)
    await start(dut)
    ops = [fma_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng), rand_operand(rng))
           for _ in range(1500)]
    await run_stream(dut, ops, "fma random")


@cocotb.test()
async def test_fma_addend_range(dut):
    """Addend far above, just above, inside and far below the product."""
    rng = seeded("test_fma_addend_range", dut._log)
    await start(dut)
    ops = [fma_op(rm, ONE, ONE, word(0, BIAS + 100, 0)) for rm in ALL_RM]
    ops += [fma_op(rm, ONE, ONE, word(1, BIAS + 100, 0)) for rm in ALL_RM]
    distances = [-240, -229, -228, -227, -226, -115, -114, -113, -112, -3, -2, -1, 0, 1, 2, 3,
                 111, 112, 113, 114, 115, 116, 117, 120, 240]
    while len(ops) < 1600:
        a, b = mid_operand(rng), mid_operand(rng)
        if rng.random() < 0.5:
            distance = rng.choice(distances)
        else:
            distance = rng.randrange(-240, 121)
        c = addend_at(rng, a, b, distance)
        if c is not None:
            ops.append(fma_op(rng.choice(ALL_RM), a, b, c))
    await run_stream(dut, ops, "fma addend range")


@cocotb.test()
async def test_fma_cancel(dut):
    """Addend close to minus the product, so that many leading bits cancel."""
    rng = seeded("test_fma_cancel", dut._log)
    await start(dut)
    ops = []
    while len(ops) < 1200:
        a, b = mid_operand(rng, -200, 200), mid_operand(rng, -200, 200)
        sig_a, exp_a = normalized(a)
        sig_b, exp_b = normalized(b)
        product = sig_a * sig_b
        exp = exp_a + exp_b - 2 * (BIAS + FRAC_W)
        keep = product.bit_length() - (FRAC_W + 1) + rng.choice((0, 0, 1, -1, 2, 5, 30))
        if keep < 0:
            continue
        sig = (product >> keep) + rng.choice((0, 0, 1, -1, 2, -2, rng.randrange(-99, 99)))
        if sig <= 0 or sig.bit_length() > FRAC_W + 1:
            continue
        sign = ((a ^ b) >> 127) ^ 1
        ops.append(fma_op(rng.choice(ALL_RM), a, b, from_value(sign, sig, exp + keep)))
    await run_stream(dut, ops, "fma cancel")


@cocotb.test()
async def test_fma_cancel_subnormal(dut):
    """Cancellation whose difference is subnormal or exactly zero."""
    rng = seeded("test_fma_cancel_subnormal", dut._log)
    await start(dut)
    ops = []
    while len(ops) < 1000:
        # Product near the bottom of the normal range, addend one of its
        # truncations, so the difference lands below 2^-16382.
        ea = rng.randrange(1, 200)
        eb = BIAS - rng.randrange(-40, 80) - ea + rng.randrange(-2, 3)
        if not 1 <= eb <= EMAX:
            continue
        a = word(rng.getrandbits(1), ea, rng.getrandbits(FRAC_W))
        b = word(rng.getrandbits(1), eb, rng.getrandbits(FRAC_W))
        sig_a, exp_a = normalized(a)
        sig_b, exp_b = normalized(b)
        product = sig_a * sig_b
        exp = exp_a + exp_b - 2 * (BIAS + FRAC_W)
        keep = product.bit_length() - (FRAC_W + 1)
        sig = (product >> keep) + rng.choice((0, 0, 1, -1))
        if sig <= 0 or sig.bit_length() > FRAC_W + 1:
            continue
        try:
            c = from_value(((a ^ b) >> 127) ^ 1, sig, exp + keep)
        except AssertionError:
            continue
        ops.append(fma_op(rng.choice(ALL_RM), a, b, c))
    # Exact zeros of both sign combinations and every attribute
    for rm in ALL_RM:
        for sign in (0, 1):
            x = word(sign, BIAS + 3, 12345)
            ops.append(fma_op(rm, x, ONE, x ^ (1 << 127)))
            ops.append(fma_op(rm, word(sign, 0, 0), ONE, word(sign, 0, 0)))
            ops.append(fma_op(rm, word(sign, 0, 0), ONE, word(sign ^ 1, 0, 0)))
    await run_stream(dut, ops, "fma cancel subnormal")


@cocotb.test()
async def test_fma_low_carry(dut):
    """Addend far below the product, of both signs, whose low bits carry or
    borrow across the window's lowest position."""
    rng = seeded("test_fma_low_carry", dut._log)
    await start(dut)
    ops = []
    ones = (1 << FRAC_W) - 1
    while len(ops) < 1200:
        frac_a = rng.choice((ones, ones ^ 1, 0, 1, rng.getrandbits(FRAC_W)))
        frac_b = rng.choice((ones, ones ^ 1, 0, 1, rng.getrandbits(FRAC_W)))
        a = word(rng.getrandbits(1), BIAS + rng.randrange(-20, 20), frac_a)
        b = word(rng.getrandbits(1), BIAS + rng.randrange(-20, 20), frac_b)
        c = addend_at(rng, a, b, rng.randrange(-160, -80))
        if c is None:
            continue
        if rng.random() < 0.5:
            c = (c & ~((1 << FRAC_W) - 1)) | rng.choice((ones, 0, 1, ones ^ 1))
        ops.append(fma_op(rng.choice(ALL_RM), a, b, c))
    await run_stream(dut, ops, "fma low carry")


@cocotb.test()
async def test_fma_range_edges(dut):
    """Products near overflow or underflow with small and large addends."""
    rng = seeded("test_fma_range_edges", dut._log)
    await start(dut)
    ops = []
    for _ in range(1200):
        a, b = rand_pair_near_range(rng)
        c = rand_operand(rng) if rng.random() < 0.5 else addend_at(rng, a, b,
                                                                   rng.randrange(-120, 120))
        ops.append(fma_op(rng.choice(ALL_RM), a, b, c if c is not None else 0))
    await run_stream(dut, ops, "fma range edges")


@cocotb.test()
async def test_fma_specials(dut):
    """Every triple of special classes, including 0 x inf + quiet NaN."""
    await start(dut)
    values = [word(0, 0, 0), word(1, 0, 0), word(0, 0x7FFF, 0), word(1, 0x7FFF, 0),
              word(0, 0x7FFF, 1 << 111), word(1, 0x7FFF, 1), word(0, BIAS, 0),
              word(1, 1, 1)]
    ops = [fma_op(rm, a, b, c) for a in values for b in values for c in values
           for rm in (defs.RM_RNE, defs.RM_RDN)]
    await run_stream(dut, ops, "fma specials")


@cocotb.test()
async def test_fma_mul_mixed(dut):
    """FMA and MUL starts 7 cycles apart in both orders."""
    rng = seeded("test_fma_mul_mixed", dut._log)
    await start(dut)
    ops = []
    # Pairs of each kind, so that every order of neighbours occurs
    for index in range(600):
        if (index // 2) % 2 == 0:
            ops.append(mul_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng)))
        else:
            ops.append(fma_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng),
                              rand_operand(rng)))
    await run_stream(dut, ops, "fma and mul mixed", spacing=7)


@cocotb.test()
async def test_fma_flush(dut):
    """A flush in every cycle of an FMA, the fold cycles included."""
    rng = seeded("test_fma_flush", dut._log)
    await start(dut)
    ops = [fma_op(rng.choice(ALL_RM), rand_operand(rng), rand_operand(rng), rand_operand(rng))
           for _ in range(64)]
    spacing = 16
    flushes = [index * spacing * 2 + 1 + (index % (K_FMA + 2)) for index in range(len(ops) // 2)]
    checked = await run_stream(dut, ops, "fma flush", flush_at=flushes, spacing=spacing)
    assert checked < len(ops)
