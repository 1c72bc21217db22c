# ============================================================================
# test_xcv_res.py : residue check of the conversion product, injected flips
# ============================================================================

import cocotb

from rdq_model import defs
from rdq_model.seeding import seeded

from xcvbench import ALL_RM, convert_op, mul_op, run_conversions, start
from xcvstim import binary_word, decimal_word

D32, D64, D128 = defs.FMT_D32, defs.FMT_D64, defs.FMT_D128
B64, B128 = defs.FMT_B64, defs.FMT_B128
BMUL_BIT = 1

# Cycles after E2: binary to decimal iterates in 3 to 25, decimal to binary
# in 11 to 33, and the serial multiplier steps one cycle ahead of each
BD_LAST = 25
DB_LAST = 33

XCV = "u_bmul.u_xcv"
XSM = "u_bmul.u_xcv.u_xsm"
PROD = "u_bmul.u_xcv.u_prod"

# Flop, bit and cycle after E2 of each flip, for both directions
BD_FLIPS = [
    ("u_bmul.bmul_acc_sum", 7, 10), ("u_bmul.bmul_acc_carry", 100, 12),
    ("u_bmul.bmul_low_carry", 0, 14), ("u_bmul.bmul_mcand", 5, 9),
    ("u_bmul.bmul_mcand", 90, BD_LAST + 1),
    (f"{XSM}.xsm_acc_sum", 40, 5), (f"{XSM}.xsm_acc_carry", 3, 6),
    (f"{XSM}.xsm_low_carry", 0, 8), (f"{XSM}.xsm_mplier", 20, 3),
    (f"{XSM}.xsm_mplier", 250, 2), (f"{XSM}.xsm_mprev", 0, 7),
    (f"{XSM}.xsm_mcand", 100, 11), (f"{XSM}.xsm_mcand", 0, BD_LAST),
    (f"{XSM}.xsm_chunk", 9, 13), (f"{XSM}.xsm_prev", 0, 15),
    (f"{PROD}.prod_low", 151, 16), (f"{PROD}.prod_low", 60, BD_LAST + 1),
    (f"{PROD}.prod_high", 30, BD_LAST + 1),
]
DB_FLIPS = [
    ("u_bmul.bmul_acc_sum", 70, 20), ("u_bmul.bmul_mcand", 100, 25),
    ("u_bmul.bmul_mcand", 3, DB_LAST + 1), (f"{XSM}.xsm_mplier", 0, 5),
    (f"{XSM}.xsm_mcand", 146, 4), (f"{XSM}.xsm_chunk", 17, 20),
    (f"{PROD}.prod_low", 0, DB_LAST + 1), (f"{PROD}.prod_high", 101, DB_LAST + 1),
]


def b128(rng, frac=None, exp=0):
    if frac is None:
        frac = rng.getrandbits(112)
    return binary_word(B128, rng.getrandbits(1), 16383 + exp, frac)


def b64(rng):
    return binary_word(B64, rng.getrandbits(1), 1023 + rng.randrange(-60, 60), rng.getrandbits(52))


def dec(rng, fmt, digits):
    return decimal_word(fmt, rng.getrandbits(1), rng.randrange(1, 10 ** digits),
                        rng.randrange(-30, 20))


def flipped(op, path, bit, cycle):
    op = dict(op, flip=(path, bit, cycle), chk=BMUL_BIT)
    op.pop("expect")
    return op


@cocotb.test()
async def test_xcv_res_clean(dut):
    """Conversions that must not fire, with a source significand of 0
    modulo 15, all ones, a power of two, zeros and specials."""
    rng = seeded("test_xcv_res_clean", dut._log)
    await start(dut)
    words = [b128(rng, 7 << 109), b128(rng, (1 << 112) - 1), b128(rng, 0), b128(rng, 1 << 111),
             binary_word(B128, 0, 0, 0), binary_word(B128, 1, 0x7FFF, 0),
             binary_word(B128, 0, 0, 3)]
    ops = [convert_op(target, B128, rng.choice(ALL_RM), word)
           for word in words for target in (defs.OP_CVTD32, defs.OP_CVTD64, defs.OP_CVTD128)]
    ops += [convert_op(defs.OP_CVTD64, B64, rng.choice(ALL_RM), b64(rng)) for _ in range(6)]
    for fmt, digits in ((D32, 7), (D64, 16), (D128, 34)):
        sources = [decimal_word(fmt, 0, 15, 0), decimal_word(fmt, 1, 10 ** digits - 1, 3),
                   decimal_word(fmt, 0, 0, 0), dec(rng, fmt, digits)]
        ops += [convert_op(target, fmt, rng.choice(ALL_RM), word)
                for word in sources for target in (defs.OP_CVTB64, defs.OP_CVTB128)]
    await run_conversions(dut, ops, "clean conversions")


@cocotb.test()
async def test_xcv_res_inject(dut):
    """One flipped bit in each flop group of the conversion product fires
    BMUL at the conversion's E6 cycle, with multiplies and clean conversions
    between them quiet."""
    rng = seeded("test_xcv_res_inject", dut._log)
    await start(dut)
    ops = []
    for path, bit, cycle in BD_FLIPS:
        source = b128(rng, exp=rng.randrange(-200, 200)) if rng.getrandbits(1) else None
        if source is None:
            op = convert_op(defs.OP_CVTD64, B64, rng.choice(ALL_RM), b64(rng))
        else:
            op = convert_op(defs.OP_CVTD128, B128, rng.choice(ALL_RM), source)
        ops.append(flipped(op, path, bit, cycle))
        ops.append(mul_op(rng.choice(ALL_RM), b128(rng), b128(rng)))
    for path, bit, cycle in DB_FLIPS:
        fmt, digits = rng.choice(((D64, 16), (D128, 34)))
        target = rng.choice((defs.OP_CVTB64, defs.OP_CVTB128))
        ops.append(flipped(convert_op(target, fmt, rng.choice(ALL_RM), dec(rng, fmt, digits)),
                           path, bit, cycle))
        ops.append(convert_op(defs.OP_CVTD32, B128, rng.choice(ALL_RM), b128(rng)))
    await run_conversions(dut, ops, "injected conversions")


@cocotb.test()
async def test_xcv_res_zero_residue(dut):
    """A source significand of 0 modulo 15 hides a flip of S from the
    product part of the check, so only the comparison of S as read fires."""
    rng = seeded("test_xcv_res_zero_residue", dut._log)
    await start(dut)
    ops = []
    seen = []

    def probe(dut):
        res = dut.u_bmul.u_xcv.u_xres
        seen.append((int(res.xres_bad_product.value), int(res.xres_bad_s.value)))

    for path, bit, cycle in ((f"{XSM}.xsm_chunk", 4, 9), (f"{XSM}.xsm_acc_sum", 12, 6),
                             (f"{XSM}.xsm_prev", 0, 18)):
        op = convert_op(defs.OP_CVTD128, B128, defs.RM_RNE, b128(rng, 7 << 109))
        ops.append(dict(flipped(op, path, bit, cycle), probe=(BD_LAST + 2, probe)))
    await run_conversions(dut, ops, "zero residue source")
    assert seen == [(0, 1)] * 3, f"product and S checks per flip: {seen}"


# ----------------------------------------------------------------------------
# Converters, modulo 3
# ----------------------------------------------------------------------------
BCVT_BIT = 4
D2B = "u_bmul.u_xcv.u_xd2b"
B2D = "u_bmul.u_xcv.u_dec.u_xb2d"

# Decimal to binary converts in cycles 1 to 8 and normalizes in 9, binary to
# decimal converts y in cycles 27 to 37, its strip cycle 38 reads the BCD
# and the hand-over in 39 takes the window from it. A high bit of the value
# flipped early is carried out of the top by the later steps.
D2B_FLIPS = [(f"{D2B}.xd2b_value", 0, 3), (f"{D2B}.xd2b_value", 100, 9),
             (f"{D2B}.xd2b_value", 66, 5), (f"{D2B}.xd2b_value", 112, 1),
             (f"{D2B}.xd2b_value", 90, 3), (f"{D2B}.xd2b_digits", 127, 1),
             (f"{D2B}.xd2b_digits", 120, 2), (f"{D2B}.xd2b_digits", 120, 8)]
B2D_FLIPS = [(f"{B2D}.xb2d_bcd", 0, 29), (f"{B2D}.xb2d_bcd", 100, 35),
             (f"{B2D}.xb2d_bcd", 57, 38), (f"{B2D}.xb2d_bcd", 57, 39),
             (f"{B2D}.xb2d_bcd", 131, 30), (f"{B2D}.xb2d_bcd", 143, 28),
             (f"{B2D}.xb2d_rest", 98, 28), (f"{B2D}.xb2d_rest", 100, 37)]


@cocotb.test()
async def test_xcv_res_inject_converters(dut):
    """One flipped bit of each converter's state fires BCVT at the
    conversion's E6 cycle."""
    rng = seeded("test_xcv_res_inject_converters", dut._log)
    await start(dut)
    ops = []
    for path, bit, cycle in D2B_FLIPS:
        word = decimal_word(D128, 0, rng.randrange(10 ** 33, 10 ** 34), rng.randrange(-30, 20))
        target = rng.choice((defs.OP_CVTB64, defs.OP_CVTB128))
        ops.append(dict(flipped(convert_op(target, D128, defs.RM_RNE, word), path, bit, cycle),
                        chk=BCVT_BIT))
        ops.append(convert_op(defs.OP_CVTB128, D64, rng.choice(ALL_RM), dec(rng, D64, 16)))
    for path, bit, cycle in B2D_FLIPS:
        op = convert_op(defs.OP_CVTD128, B128, defs.RM_RNE, b128(rng, exp=rng.randrange(60, 110)))
        ops.append(dict(flipped(op, path, bit, cycle), chk=BCVT_BIT))
        ops.append(convert_op(defs.OP_CVTD64, B64, rng.choice(ALL_RM), b64(rng)))
    await run_conversions(dut, ops, "injected converters")
