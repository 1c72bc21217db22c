# ============================================================================
# test_bmul_res.py : residue checks of the multiplier, clean and injected
# ============================================================================

import cocotb

from bmulbench import (ALL_RM, BIAS, FRAC_W, fma_op, mul_op, normalized, run_stream, start,
                       word)
from test_bmul_cvt import decimal_word
from test_bmul_fma import from_value

from rdq_model import defs
from rdq_model.ops import execute
from rdq_model.seeding import seeded

# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------
# 1.5 recodes to the digits -2 and +2 only, 1.875 has a significand of 0
# modulo 15
ONES = (1 << FRAC_W) - 1
FRAC_1_5 = 1 << (FRAC_W - 1)
FRAC_1_875 = 7 << (FRAC_W - 3)
BMUL_BIT = 1
BFMA_BIT = 2

# Bench cycle of iteration 0 (take_e2) after the issue cycle
TAKE = 2


def reference_cvt(op):
    outcome = execute(op["opcode"], op["fmt"], op["rm"], op["a"], host=op["host"])
    return outcome.result, outcome.flags


def sig_residue(value):
    sig, _ = normalized(value)
    return sig % 15


def plain(sign, exp, frac):
    return word(sign, BIAS + exp, frac)


def special_words():
    return [word(0, 0, 0), word(1, 0, 0), word(0, 0x7FFF, 0), word(1, 0x7FFF, 0),
            word(0, 0x7FFF, 1 << 111), word(0, 0x7FFF, 1), word(0, 0, 1), word(1, 0, ONES)]


def clean_operands(rng):
    fracs = [0, FRAC_1_5, FRAC_1_875, ONES, 1, ONES ^ 1, int("10" * 56, 2), int("01" * 56, 2)]
    values = [plain(rng.getrandbits(1), rng.randrange(-50, 50), f) for f in fracs]
    return values + special_words()


# ----------------------------------------------------------------------------
# Fault-free operations
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_res_clean_mul(dut):
    """Multiplies that must not fire: Booth digits -2 and +2 only, significands
    of residue 0, all ones, the largest product, zeros and specials."""
    rng = seeded("test_res_clean_mul", dut._log)
    await start(dut)
    values = clean_operands(rng)
    ops = [mul_op(rng.choice(ALL_RM), a, b) for a in values for b in values]
    assert any(sig_residue(op["a"]) == 0 and op["a"] & ONES == FRAC_1_875 for op in ops)
    await run_stream(dut, ops, "clean multiplies")


@cocotb.test()
async def test_res_clean_fma(dut):
    """FMAs over the same operands, with addends above, inside and below."""
    rng = seeded("test_res_clean_fma", dut._log)
    await start(dut)
    values = clean_operands(rng)
    ops = []
    for a in values:
        for b in values:
            c = plain(rng.getrandbits(1), rng.randrange(-230, 230),
                      rng.choice((0, FRAC_1_5, FRAC_1_875, ONES, rng.getrandbits(FRAC_W))))
            ops.append(fma_op(rng.choice(ALL_RM), a, b, rng.choice((c, rng.choice(values)))))
    await run_stream(dut, ops, "clean FMAs")


# ----------------------------------------------------------------------------
# Injection
# ----------------------------------------------------------------------------
def flip(dut, path, bit):
    handle = dut
    for part in path.split("."):
        handle = getattr(handle, part)
    value = int(handle.value)
    handle.value = value ^ (1 << bit)


def injected(op, path, bit, cycle, chk=BMUL_BIT):
    """The operation without its E8 result, a flip of path[bit] in the given
    cycle after its take cycle, and the check bit that must fire."""
    op = dict(op)
    op.pop("expect", None)
    op.update(flip=(path, bit, cycle), chk=chk, text=f"{op['text']} flip {path}[{bit}] at +{cycle}")
    return op


def injector(ops):
    def inject(dut, cycle, issued):
        for index, issue in issued.items():
            target = ops[index].get("flip")
            if target is None:
                continue
            path, bit, offset = target
            if cycle == issue + TAKE:
                assert int(dut.u_bmul.bmul_take_e2.value) == 1, "take cycle off"
            if cycle == issue + TAKE + offset:
                flip(dut, path, bit)
    return inject


# Flop groups of the product check, with bits and the iteration that reads
# the flipped value (7 is the cycle after the last iteration)
GROUPS = [
    ("u_bmul.bmul_acc_sum", (0, 57, 113, 114), (1, 4, 6, 7)),
    ("u_bmul.bmul_acc_carry", (1, 60, 114), (2, 5, 6, 7)),
    ("u_bmul.bmul_low_carry", (0,), (3, 6, 7)),
    ("u_bmul.bmul_low", (107, 90, 60), (3, 6, 7)),
    ("u_bmul.bmul_mcand", (0, 56, 112), (1, 6, 7)),
    ("u_bmul.bmul_mplier", (0, 17, 50), (1, 2)),
    ("u_bmul.bmul_mprev", (0,), (1, 4, 6)),
]


def injection_ops(rng):
    ops = []
    for path, bits, cycles in GROUPS:
        for bit in bits:
            for cycle in cycles:
                a = plain(0, rng.randrange(-20, 20), rng.getrandbits(FRAC_W))
                b = plain(1, rng.randrange(-20, 20), rng.getrandbits(FRAC_W))
                ops.append(injected(mul_op(rng.choice(ALL_RM), a, b), path, bit, cycle))
    return ops


@cocotb.test()
async def test_res_inject_mul(dut):
    """One flipped bit of each product flop group fires BMUL for its
    multiply, and the clean multiplies between them stay quiet."""
    rng = seeded("test_res_inject_mul", dut._log)
    await start(dut)
    ops = []
    for op in injection_ops(rng):
        ops.append(op)
        ops.append(mul_op(rng.choice(ALL_RM), plain(0, 3, rng.getrandbits(FRAC_W)),
                          plain(0, -3, rng.getrandbits(FRAC_W))))
    await run_stream(dut, ops, "injected multiplies", inject=injector(ops))


def fma_bits(op, path, cycle):
    """A flipped factor changes the product by a multiple of the other
    factor, which the fold's prediction cannot see when that factor is 0
    modulo 15."""
    if cycle > 6:
        return BMUL_BIT
    if path.endswith(("mplier", "mprev")) and sig_residue(op["a"]) == 0:
        return BMUL_BIT
    if path.endswith("mcand") and sig_residue(op["b"]) == 0:
        return BMUL_BIT
    return BMUL_BIT | BFMA_BIT


@cocotb.test()
async def test_res_inject_fma(dut):
    """The same flips in FMAs fire BMUL at the FMA's own E6 cycle. A flip up
    to the last iteration also reaches the product that the fold takes, so
    BFMA fires with it; the addends stay within 116 bits above the product,
    where the product is not replaced by its stand-in."""
    rng = seeded("test_res_inject_fma", dut._log)
    await start(dut)
    ops = []
    for op in injection_ops(rng):
        c = plain(rng.getrandbits(1), rng.randrange(-60, 60), rng.getrandbits(FRAC_W))
        fma = fma_op(op["rm"], op["a"], op["b"], c)
        path, bit, cycle = op["flip"]
        ops.append(injected(fma, path, bit, cycle, chk=fma_bits(op, path, cycle)))
        ops.append(fma_op(rng.choice(ALL_RM), plain(0, 1, rng.getrandbits(FRAC_W)),
                          plain(1, 2, rng.getrandbits(FRAC_W)), c))
    await run_stream(dut, ops, "injected FMAs", inject=injector(ops))


@cocotb.test()
async def test_res_inject_cvt(dut):
    """A decimal integer conversion runs the array on operands it does not
    read and takes nothing from it, so BMUL does not judge it: a flip in the
    array leaves both its result and the check bit unchanged."""
    rng = seeded("test_res_inject_cvt", dut._log)
    await start(dut)
    ops = []
    for path, bit, cycle in (("u_bmul.bmul_acc_sum", 30, 3), ("u_bmul.bmul_low", 100, 4),
                             ("u_bmul.bmul_mcand", 12, 5)):
        host = rng.getrandbits(64)
        op = dict(opcode=defs.OP_CVTSF, fmt=defs.FMT_D128, rm=defs.RM_RNE, a=0,
                  b=plain(0, 0, rng.getrandbits(FRAC_W)), host=host,
                  text=f"cvtsf h={host:#x}")
        op["expect"] = reference_cvt(op)
        flipped = injected(op, path, bit, cycle, chk=0)
        flipped["expect"] = op["expect"]
        ops.append(flipped)
    await run_stream(dut, ops, "injected conversions", inject=injector(ops))


@cocotb.test()
async def test_res_inject_zero_residue(dut):
    """A held factor flipped while the other factor is 0 modulo 15 leaves the
    product's residue unchanged, so only the held operand check can fire."""
    rng = seeded("test_res_inject_zero_residue", dut._log)
    await start(dut)
    zero = plain(0, 0, FRAC_1_875)
    assert sig_residue(zero) == 0
    ops = []
    seen = []
    for path, bit, cycle, zero_first in (("u_bmul.bmul_mcand", 40, 2, False),
                                         ("u_bmul.bmul_mcand", 112, 5, False),
                                         ("u_bmul.bmul_mplier", 3, 1, True),
                                         ("u_bmul.bmul_mplier", 70, 1, True),
                                         ("u_bmul.bmul_mprev", 0, 3, True)):
        other = plain(0, rng.randrange(-5, 5), rng.getrandbits(FRAC_W))
        a, b = (zero, other) if zero_first else (other, zero)
        ops.append(injected(mul_op(defs.RM_RNE, a, b), path, bit, cycle))
        ops.append(mul_op(defs.RM_RNE, other, other))

    # The product part of the check stays quiet: only the held operand
    # comparison sees these flips.
    def watch(dut, cycle, issued):
        inject(dut, cycle, issued)
        for index, issue in issued.items():
            if "flip" in ops[index] and cycle == issue + TAKE + 8:
                seen.append((int(dut.u_bmul.u_res.res_bad_product.value),
                             int(dut.u_bmul.u_res.res_bad_mcand.value) |
                             int(dut.u_bmul.u_res.res_bad_mplier.value)))

    inject = injector(ops)
    await run_stream(dut, ops, "zero residue factors", inject=watch)
    assert seen == [(0, 1)] * 5, f"product and held checks per flip: {seen}"


@cocotb.test()
async def test_res_inject_flush(dut):
    """A flipped operation that a flush cancels leaves no bit, and the
    operation after it is judged on its own."""
    rng = seeded("test_res_inject_flush", dut._log)
    await start(dut)
    ops = []
    flushes = []
    spacing = 12
    for index, offset in enumerate((0, 3, 6, 6, 5)):
        a = plain(0, 1, rng.getrandbits(FRAC_W))
        b = plain(0, 2, rng.getrandbits(FRAC_W))
        ops.append(injected(mul_op(defs.RM_RNE, a, b), "u_bmul.bmul_acc_sum", 20, 2, chk=0))
        flushes.append(2 * index * spacing + TAKE + offset)
        ops.append(mul_op(defs.RM_RNE, b, a))
    await run_stream(dut, ops, "flushed injections", flush_at=flushes, spacing=spacing,
                     inject=injector(ops))


# ----------------------------------------------------------------------------
# FMA fold
# ----------------------------------------------------------------------------
FMA = "u_bmul.u_fma"


@cocotb.test()
async def test_res_clean_fold(dut):
    """Fold sums that must not fire: exact cancellation, a negative sum
    (the sign detection's wrap), a positive difference, a dominant addend,
    a zero product and an addend far below."""
    rng = seeded("test_res_clean_fold", dut._log)
    await start(dut)
    ops = []
    for frac in (FRAC_1_5, FRAC_1_875, ONES, 0, rng.getrandbits(FRAC_W)):
        a = plain(0, 0, frac)
        sig, exp = normalized(a)
        square = sig * sig
        # a x a - a x a, written exactly when the square fits the format
        if square.bit_length() - (square & -square).bit_length() < FRAC_W:
            c = from_value(1, square, 2 * (exp - BIAS - FRAC_W))
            ops += [fma_op(rm, a, a, c) for rm in ALL_RM]
        for distance in (-300, -115, -2, -1, 0, 1, 2, 60, 120, 300):
            for sign in (0, 1):
                c = plain(sign, distance, rng.getrandbits(FRAC_W))
                ops.append(fma_op(rng.choice(ALL_RM), a, plain(rng.getrandbits(1), 0, frac), c))
        ops.append(fma_op(defs.RM_RNE, word(0, 0, 0), a, plain(1, 3, frac)))
    await run_stream(dut, ops, "clean folds")


def fold_flips(rng):
    """Flops of the fold, each with the addend placement that reads it:
    same signs read the carry-in-0 sum, a smaller subtrahend the carry-in-1
    sum, a larger one the complement of the carry-in-0 sum."""
    add = (0, -3)
    smaller = (1, -20)
    larger = (1, 20)
    return [
        (f"{FMA}.fma_f1_pfield", 1, 7, add), (f"{FMA}.fma_f1_pfield", 200, 7, smaller),
        (f"{FMA}.fma_f2_low0", 0, 8, add), (f"{FMA}.fma_f2_low0", 170, 8, larger),
        (f"{FMA}.fma_f2_low1", 90, 8, smaller), (f"{FMA}.fma_f2_carry0", 0, 8, add),
        (f"{FMA}.fma_f2_carry1", 0, 8, add), (f"{FMA}.fma_f2_carry1", 0, 8, smaller),
        (f"{FMA}.fma_f2_high_p", 5, 8, add), (f"{FMA}.fma_f2_high_c", 100, 8, larger),
        (f"{FMA}.fma_f3_mag", 0, 9, add), (f"{FMA}.fma_f3_mag", 341, 9, larger),
        (f"{FMA}.fma_f3_mag", 150, 9, smaller),
    ]


@cocotb.test()
async def test_res_inject_fold(dut):
    """One flipped bit in each flop group of the fold fires BFMA at the
    FMA's E6 cycle."""
    rng = seeded("test_res_inject_fold", dut._log)
    await start(dut)
    ops = []
    for path, bit, cycle, (sign, distance) in fold_flips(rng):
        a = plain(0, 0, rng.getrandbits(FRAC_W))
        b = plain(0, 0, rng.getrandbits(FRAC_W))
        c = plain(sign, distance, rng.getrandbits(FRAC_W))
        ops.append(injected(fma_op(defs.RM_RNE, a, b, c), path, bit, cycle, chk=BFMA_BIT))
        ops.append(fma_op(defs.RM_RNE, b, a, c))
    await run_stream(dut, ops, "injected folds", inject=injector(ops))


# ----------------------------------------------------------------------------
# Decimal integer conversions
# ----------------------------------------------------------------------------
BCVT_BIT = 4
CVT = "u_bmul.u_cvt"


def to_decimal(rng, host):
    return dict(opcode=rng.choice((defs.OP_CVTSF, defs.OP_CVTUF)), fmt=defs.FMT_D128,
                rm=defs.RM_RNE, a=0, host=host, text=f"cvt to decimal h={host:#x}")


def to_integer(rng, coefficient, exponent):
    fmt = defs.FMT_D128
    return dict(opcode=rng.choice((defs.OP_CVTFS, defs.OP_CVTFU)), fmt=fmt, rm=defs.RM_RNE,
                a=decimal_word(fmt, rng.getrandbits(1), coefficient, exponent),
                text=f"cvt to integer {coefficient}E{exponent}")


@cocotb.test()
async def test_res_inject_int_cvt(dut):
    """One flipped bit of the converters' state in each direction fires
    BCVT at the conversion's E6 cycle; steps run in cycles 1 to 5 after E2
    and the check reads the result in cycle 7."""
    rng = seeded("test_res_inject_int_cvt", dut._log)
    await start(dut)
    ops = []
    for path, bit, cycle in ((f"{CVT}.cvt_mag", 40, 2), (f"{CVT}.cvt_mag", 54, 1),
                             (f"{CVT}.cvt_bcd", 0, 3), (f"{CVT}.cvt_bcd", 79, 7),
                             (f"{CVT}.cvt_bcd", 30, 5)):
        op = to_decimal(rng, rng.getrandbits(64) | (1 << 62))
        ops.append(injected(op, path, bit, cycle, chk=BCVT_BIT))
        ops.append(dict(to_decimal(rng, rng.getrandbits(64)), expect=None))
    for path, bit, cycle in ((f"{CVT}.cvt_acc", 5, 3), (f"{CVT}.cvt_acc", 60, 7),
                             (f"{CVT}.cvt_bcd", 70, 2), (f"{CVT}.cvt_bcd", 64, 5)):
        op = to_integer(rng, rng.randrange(10 ** 30, 10 ** 33), -10)
        ops.append(injected(op, path, bit, cycle, chk=BCVT_BIT))
        ops.append(to_integer(rng, rng.randrange(10 ** 20), -3))
    # Flips that the later steps carry out of the top of acc or that the add
    # of 3 wraps in a digit, which cancel modulo 3 in the finished result
    # for these operands, so only a check of every cycle finds them
    for path, bit, cycle in ((f"{CVT}.cvt_bcd", 77, 1), (f"{CVT}.cvt_bcd", 2, 3)):
        op = dict(to_decimal(rng, 0x6123456789ABCDEF), text="cvt to decimal, carried flip")
        ops.append(injected(op, path, bit, cycle, chk=BCVT_BIT))
        ops.append(dict(to_decimal(rng, rng.getrandbits(64)), expect=None))
    for path, bit, cycle in ((f"{CVT}.cvt_acc", 1, 1), (f"{CVT}.cvt_acc", 20, 2)):
        op = to_integer(rng, 1234567890123456789, 0)
        ops.append(injected(op, path, bit, cycle, chk=BCVT_BIT))
        ops.append(to_integer(rng, rng.randrange(10 ** 18), -3))
    for op in ops:
        if op.get("expect", 0) is None:
            outcome = execute(op["opcode"], op["fmt"], op["rm"], op["a"], host=op.get("host", 0))
            op["expect"] = (outcome.result, outcome.flags)
    await run_stream(dut, ops, "injected integer conversions", inject=injector(ops))
