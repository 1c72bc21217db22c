# ============================================================================
# test_bdiv.py : binary128 divide and square root through the pipeline tail
# ============================================================================

import math
import tempfile
from pathlib import Path

import cocotb

import bdivref

from divbench import (ALL_RM, LAT_BDIV, DivOp, Timeline, b128, back_to_back, inf, normal, qnan,
                      snan, start, subnormal, zero)
from divbench import FMT_B128
from rdq_model import decfmt, defs
from rdq_model.seeding import seeded

DIV = defs.OP_DIV
SQRT = defs.OP_SQRT
BIAS = 16383


def special_values(rng):
    values = []
    for sign in (0, 1):
        values += [zero(sign), subnormal(rng, sign), subnormal(rng, sign, bits=1),
                   normal(rng, sign), b128(sign, 0x7FFE, (1 << 112) - 1), b128(sign, 1, 0),
                   inf(sign), qnan(sign, rng.getrandbits(20)), snan(sign, rng.getrandbits(20))]
    return values


def random_operand(rng):
    roll = rng.random()
    if roll < 0.08:
        return subnormal(rng)
    if roll < 0.5:
        return normal(rng, e_lo=BIAS - 200, e_hi=BIAS + 200)
    return normal(rng)


# ----------------------------------------------------------------------------
# Random
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bdiv_random_div(dut):
    """Random binary128 divides over the whole exponent range, every rounding attribute."""
    rng = seeded("test_bdiv_random_div", dut._log)
    await start(dut)
    ops = [DivOp(DIV, rng.choice(ALL_RM), random_operand(rng), random_operand(rng))
           for _ in range(1200)]
    timeline = back_to_back(ops, rng)
    await timeline.run(dut, "random DIV")
    assert all(timeline.signs["binary"]), "the stream needs final remainders of both signs"


@cocotb.test()
async def test_bdiv_random_sqrt(dut):
    """Random binary128 square roots of normal and subnormal operands."""
    rng = seeded("test_bdiv_random_sqrt", dut._log)
    await start(dut)
    ops = []
    for _ in range(900):
        a = random_operand(rng) & ~(1 << 127)
        if rng.random() < 0.05:
            a |= 1 << 127
        ops.append(DivOp(SQRT, rng.choice(ALL_RM), a))
    timeline = back_to_back(ops, rng)
    await timeline.run(dut, "random SQRT")
    assert all(timeline.signs["binary"]), "the stream needs final remainders of both signs"


# ----------------------------------------------------------------------------
# Operand classes
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bdiv_specials(dut):
    """Every pair of operand classes and signs for DIV, every class for SQRT."""
    rng = seeded("test_bdiv_specials", dut._log)
    await start(dut)
    values = special_values(rng)
    ops = []
    for a in values:
        for b in values:
            ops.append(DivOp(DIV, rng.choice(ALL_RM), a, b))
        for rm in ALL_RM:
            ops.append(DivOp(SQRT, rm, a))
    await back_to_back(ops, rng, gap_max=0).run(dut, "specials")


# ----------------------------------------------------------------------------
# Exponent limits
# ----------------------------------------------------------------------------
def limit_ops(rng):
    ops = []
    max_frac = (1 << 112) - 1
    for rm in ALL_RM:
        for sign in (0, 1):
            # Largest finite over just below 1, and over just above 1
            ops.append(DivOp(DIV, rm, b128(sign, 0x7FFE, max_frac), b128(0, BIAS - 1, max_frac)))
            ops.append(DivOp(DIV, rm, b128(sign, 0x7FFE, max_frac), b128(0, BIAS, 1)))
            ops.append(DivOp(DIV, rm, b128(sign, 0x7FFE, rng.getrandbits(112)),
                             b128(0, BIAS, rng.getrandbits(112))))
            # Largest finite over the smallest subnormal, and the reverse
            ops.append(DivOp(DIV, rm, b128(sign, 0x7FFE, max_frac), b128(0, 0, 1)))
            ops.append(DivOp(DIV, rm, b128(sign, 0, 1), b128(0, 0x7FFE, max_frac)))
            # Around the smallest normal and the smallest subnormal
            for shift in range(-3, 4):
                ops.append(DivOp(DIV, rm, b128(sign, 1, rng.getrandbits(112)),
                                 b128(0, BIAS + shift, rng.getrandbits(112))))
            for shift in (110, 111, 112, 113, 114, 115):
                ops.append(DivOp(DIV, rm, b128(sign, 1, rng.getrandbits(112)),
                                 b128(0, BIAS + shift, rng.getrandbits(112))))
                ops.append(DivOp(DIV, rm, b128(sign, 1, 0), b128(0, BIAS + shift, 0)))
                ops.append(DivOp(DIV, rm, b128(sign, 1, 0), b128(0, BIAS + shift, max_frac)))
            # Quotients that round up into the smallest normal
            ops.append(DivOp(DIV, rm, b128(sign, 0, max_frac), b128(0, BIAS, 0)))
            ops.append(DivOp(DIV, rm, b128(sign, 1, max_frac), b128(0, BIAS, 1)))
            # Overflow by one binade either side of the limit
            for shift in range(-2, 3):
                ops.append(DivOp(DIV, rm, b128(sign, 0x7FFE, rng.getrandbits(112)),
                                 b128(0, BIAS - 1 + shift, rng.getrandbits(112))))
        ops.append(DivOp(SQRT, rm, b128(0, 0x7FFE, max_frac)))
        ops.append(DivOp(SQRT, rm, b128(0, 0, 1)))
        ops.append(DivOp(SQRT, rm, b128(0, 0, max_frac)))
        ops.append(DivOp(SQRT, rm, b128(0, 1, 0)))
    return ops


@cocotb.test()
async def test_bdiv_limits(dut):
    """Quotients and roots at the overflow and underflow limits."""
    rng = seeded("test_bdiv_limits", dut._log)
    await start(dut)
    await back_to_back(limit_ops(rng), rng, gap_max=0).run(dut, "limits")


# ----------------------------------------------------------------------------
# Exact results
# ----------------------------------------------------------------------------
def from_integer(value, exp_unbiased):
    """value x 2^exp_unbiased as binary128, value < 2^113 and the result normal."""
    length = value.bit_length()
    frac = (value << (113 - length)) & ((1 << 112) - 1)
    return b128(0, BIAS + exp_unbiased + length - 1, frac)


def exact_ops(rng):
    ops = []
    for _ in range(60):
        b = rng.getrandbits(rng.randrange(1, 57)) | 1
        c = rng.getrandbits(rng.randrange(1, 57)) | 1
        a = b * c
        sign = rng.getrandbits(1) << 127
        ops.append(DivOp(DIV, rng.choice(ALL_RM),
                         from_integer(a, rng.randrange(-200, 200)) | sign,
                         from_integer(b, rng.randrange(-200, 200))))
    for _ in range(60):
        root = rng.getrandbits(rng.randrange(1, 57)) | 1
        scale = 2 * rng.randrange(-300, 300)
        ops.append(DivOp(SQRT, rng.choice(ALL_RM), from_integer(root * root, scale)))
    for rm in ALL_RM:
        # Exact squares that are subnormal, and roots of subnormals
        for bits in (1, 2, 3, 10, 56, 57, 111, 112):
            ops.append(DivOp(SQRT, rm, b128(0, 0, rng.getrandbits(bits) | (1 << (bits - 1)))))
        ops.append(DivOp(SQRT, rm, b128(0, 0, 1 << 110)))
        ops.append(DivOp(SQRT, rm, b128(0, 0, 1 << 111)))
        ops.append(DivOp(DIV, rm, b128(0, BIAS, 0), b128(0, BIAS, 0)))
        ops.append(DivOp(DIV, rm, b128(1, BIAS + 5, 1 << 111), b128(0, BIAS + 1, 1 << 111)))
    return ops


@cocotb.test()
async def test_bdiv_exact(dut):
    """Exact quotients, exact squares and roots of subnormals."""
    rng = seeded("test_bdiv_exact", dut._log)
    await start(dut)
    await back_to_back(exact_ops(rng), rng).run(dut, "exact")


# ----------------------------------------------------------------------------
# Cancel
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bdiv_cancel(dut):
    """A cancel in mid-divide drops it, and the next divide keeps its latency."""
    rng = seeded("test_bdiv_cancel", dut._log)
    await start(dut)
    timeline = Timeline()
    issue = 0
    for _ in range(40):
        victim = DivOp(rng.choice((DIV, SQRT)), rng.choice(ALL_RM),
                       random_operand(rng) & ~(1 << 127), random_operand(rng))
        timeline.add(victim, issue)
        cut = issue + rng.randrange(2, 62)
        timeline.cancel(cut)
        roll = rng.random()
        if roll < 0.25:
            # A new divide in E2 in the cancel cycle is dropped as well
            dropped = DivOp(DIV, rng.choice(ALL_RM), random_operand(rng), random_operand(rng))
            timeline.add(dropped, cut - 2)
            issue = cut + 1
        elif roll < 0.5:
            issue = cut - 1
        else:
            issue = cut + rng.randrange(0, 4)
        survivor = DivOp(rng.choice((DIV, SQRT)), rng.choice(ALL_RM),
                         random_operand(rng) & ~(1 << 127), random_operand(rng))
        timeline.add(survivor, issue)
        issue += LAT_BDIV + rng.randrange(0, 3)
    timeline.resolve_cancels()
    survivors = sum(not op.cancelled for op in timeline.ops)
    assert survivors == 40, "every survivor must issue after its cancel"
    await timeline.run(dut, "cancel")


# ----------------------------------------------------------------------------
# Selection table
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bdiv_table_current(dut):
    """The committed threshold include file is what its generator writes today."""
    await start(dut)
    header = Path(__file__).resolve().parents[3] / "rtl" / "include" / "rdq_bdiv.vh"
    with tempfile.TemporaryDirectory() as folder:
        fresh = Path(folder) / "rdq_bdiv.vh"
        bdivref.emit_header(fresh)
        assert fresh.read_text() == header.read_text(), "rdq_bdiv.vh is stale, rerun bdivref.py"


@cocotb.test()
async def test_bdiv_reference_model(dut):
    """The bit-level recurrence model behind the table gives the exact truncated quotient
    and root, and the exact remainder test, on random significands."""
    rng = seeded("test_bdiv_reference_model", dut._log)
    await start(dut)
    for _ in range(2000):
        x = (1 << 112) | rng.getrandbits(112)
        d = (1 << 112) | rng.getrandbits(112)
        quotient, sticky = bdivref.result(x, d, False)
        exact, rest = divmod(x << (115 if x < d else 114), d)
        assert (quotient, sticky) == (exact, int(rest != 0)), f"{x:#x} / {d:#x}"
        odd = bool(rng.getrandbits(1))
        root, sticky = bdivref.result(x, 0, True, odd)
        scaled = x << (119 if odd else 118)
        exact = math.isqrt(scaled)
        assert (root, sticky) == (exact, int(exact * exact != scaled)), f"sqrt {x:#x}"


# ----------------------------------------------------------------------------
# Model self-check
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bdiv_model_sanity(dut):
    """The expected values used above agree with exact arithmetic on a few cases."""
    await start(dut)
    one = b128(0, BIAS, 0)
    four = b128(0, BIAS + 2, 0)
    assert DivOp(SQRT, defs.RM_RNE, four).expected().result == b128(0, BIAS + 1, 0)
    assert DivOp(DIV, defs.RM_RNE, one, four).expected().result == b128(0, BIAS - 2, 0)
    third = DivOp(DIV, defs.RM_RTZ, one, b128(0, BIAS + 1, 1 << 111)).expected()
    assert third.flags == 1 and third.result == b128(0, BIAS - 2, int("01" * 56, 2))


# ----------------------------------------------------------------------------
# Both dividers through the wrapper
# ----------------------------------------------------------------------------
def random_decimal(rng, form):
    """A decimal operand of any class, encoded canonically."""
    kind = rng.random()
    sign = rng.getrandbits(1)
    if kind < 0.05:
        return decfmt.encode(form, decfmt.DecRecord(decfmt.INF, sign))
    if kind < 0.08:
        return decfmt.encode(form, decfmt.DecRecord(decfmt.QNAN, sign, payload=rng.randrange(100)))
    if kind < 0.1:
        return decfmt.encode(form, decfmt.DecRecord(decfmt.SNAN, sign, payload=rng.randrange(100)))
    digits = rng.randint(0, form.digits)
    coefficient = rng.randrange(10 ** digits) if digits else 0
    exponent = rng.randint(form.qmin, form.qmax)
    return decfmt.encode(form, decfmt.DecRecord(decfmt.FINITE, sign, coefficient, exponent))


@cocotb.test()
async def test_div_wrapper_mixed(dut):
    """Decimal64, decimal128 and binary128 divides and square roots in one
    stream through the wrapper, so each result must come from its own
    divider with nothing of the other mixed in."""
    rng = seeded("test_div_wrapper_mixed", dut._log)
    await start(dut)
    forms = {defs.FMT_D64: decfmt.DEC64, defs.FMT_D128: decfmt.DEC128}
    ops = []
    for _ in range(600):
        fmt = rng.choice((defs.FMT_D64, defs.FMT_D128, FMT_B128))
        if fmt == FMT_B128:
            opcode = rng.choice((DIV, SQRT))
            ops.append(DivOp(opcode, rng.choice(ALL_RM), random_operand(rng),
                             random_operand(rng)))
        else:
            form = forms[fmt]
            ops.append(DivOp(DIV, rng.choice(ALL_RM), random_decimal(rng, form),
                             random_decimal(rng, form), fmt=fmt))
    timeline = back_to_back(ops, rng)
    await timeline.run(dut, "mixed DIV")
    assert all(timeline.signs["decimal"]) and all(timeline.signs["binary"]), \
        "the stream needs final remainders of both signs in both dividers"
