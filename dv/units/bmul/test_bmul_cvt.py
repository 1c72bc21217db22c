# ============================================================================
# test_bmul_cvt.py : decimal and 64-bit integer conversions
# ============================================================================

from fractions import Fraction

import cocotb

from bmulbench import ALL_RM, fma_op, mul_op, rand_operand, run_stream, start
from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, decode, encode
from rdq_model.ops import execute
from rdq_model.seeding import seeded

DEC_FORMATS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
MASK64 = (1 << 64) - 1
CL_INF = 3
CL_QNAN = 4
UNITS_BIT = 30
CODE_BIT = 28

BOUNDARIES = [0, 1, 9, 10, 99, 12345, 10 ** 15, 10 ** 16 - 1, 10 ** 16, 10 ** 16 + 1,
              10 ** 16 + 5, 10 ** 17 - 5, 99999999999999995, 10 ** 18, 10 ** 19 - 1, 10 ** 19,
              (1 << 63) - 1, 1 << 63, (1 << 63) + 1, MASK64 - 1, MASK64]


# ----------------------------------------------------------------------------
# Integer to decimal
# ----------------------------------------------------------------------------
def to_dec_op(opcode, fmt, rm, host):
    outcome = execute(opcode, fmt, rm, 0, host=host)
    return dict(opcode=opcode, fmt=fmt, rm=rm, a=0, host=host,
                expect=(outcome.result, outcome.flags),
                text=f"cvt {opcode:#x} fmt={fmt} rm={rm} h={host:#018x}")


def rand_host(rng):
    roll = rng.random()
    if roll < 0.3:
        value = rng.choice(BOUNDARIES)
    elif roll < 0.6:
        value = rng.randrange(10 ** rng.randrange(1, 21))
    else:
        value = rng.getrandbits(64)
    if rng.getrandbits(1):
        value = -value
    return value & MASK64


@cocotb.test()
async def test_cvt_int_to_decimal(dut):
    """CVTSF and CVTUF in D64 and D128, every attribute, boundary integers."""
    rng = seeded("test_cvt_int_to_decimal", dut._log)
    await start(dut)
    ops = []
    for value in BOUNDARIES:
        for signed_value in (value, -value & MASK64):
            for opcode in (defs.OP_CVTSF, defs.OP_CVTUF):
                for fmt in DEC_FORMATS:
                    ops.append(to_dec_op(opcode, fmt, rng.choice(ALL_RM), signed_value))
    while len(ops) < 1500:
        ops.append(to_dec_op(rng.choice((defs.OP_CVTSF, defs.OP_CVTUF)),
                             rng.choice(list(DEC_FORMATS)), rng.choice(ALL_RM), rand_host(rng)))
    await run_stream(dut, ops, "integer to decimal")


# ----------------------------------------------------------------------------
# Decimal to integer: the hand-over bundle against the contract
# ----------------------------------------------------------------------------
def fraction_code(fraction):
    if fraction == 0:
        return 0
    if fraction < Fraction(1, 2):
        return 1
    return 2 if fraction == Fraction(1, 2) else 3


def to_int_bundle(fmt, word):
    """Expected (spec, spec_class, sign, window, sticky, exp) at E4."""
    record = decode(DEC_FORMATS[fmt], word)
    if record.kind in (QNAN, SNAN):
        return (1, CL_QNAN, None, None, None, None)
    if record.kind == INF:
        return (1, CL_INF, record.sign, None, None, None)
    magnitude = Fraction(record.coefficient) * Fraction(10) ** record.exponent
    integer = magnitude.numerator // magnitude.denominator
    if integer >= 1 << 65:
        return (1, CL_INF, record.sign, None, None, None)
    window = (integer << UNITS_BIT) | (fraction_code(magnitude - integer) << CODE_BIT)
    return (0, None, record.sign, window, 0, 0)


def check_to_int(dut, op, failures):
    spec, spec_class, sign, window, sticky, exp = op["bundle"]
    got_spec = int(dut.bmul_spec_e4.value)
    got = [got_spec]
    want = [spec]
    if spec:
        got.append(int(dut.u_bmul.bmul_spec_class_e4.value))
        want.append(spec_class)
        if sign is not None:
            got.append(int(dut.u_bmul.bmul_spec_sign_e4.value))
            want.append(sign)
        got.append(int(dut.u_bmul.bmul_spec_flags_e4.value) >> 4)
        want.append(1)
    else:
        got += [int(dut.bmul_sign_e4.value), int(dut.bmul_sum_e4.value),
                int(dut.bmul_carry_e4.value), int(dut.bmul_cin_e4.value),
                int(dut.bmul_sticky_e4.value), int(dut.bmul_exp_e4.value),
                int(dut.u_bmul.bmul_pref_e4.value)]
        want += [sign, window, 0, 0, sticky, exp, 0]
    if got != want:
        failures.append((op["text"], tuple(got), tuple(want)))


def to_int_op(opcode, fmt, rm, word):
    return dict(opcode=opcode, fmt=fmt, rm=rm, a=word, bundle=to_int_bundle(fmt, word),
                text=f"cvt {opcode:#x} fmt={fmt} rm={rm} s0={word:#034x}")


def decimal_word(fmt, sign, coefficient, exponent):
    spec = DEC_FORMATS[fmt]
    exponent = max(spec.qmin, min(spec.qmax, exponent))
    return encode(spec, DecRecord(FINITE, sign, coefficient, exponent))


def rand_decimal(rng, fmt, low=-40, high=25):
    spec = DEC_FORMATS[fmt]
    roll = rng.random()
    sign = rng.getrandbits(1)
    if roll < 0.03:
        return encode(spec, DecRecord(INF, sign))
    if roll < 0.06:
        return encode(spec, DecRecord(rng.choice((QNAN, SNAN)), sign,
                                      payload=rng.randrange(1000)))
    if roll < 0.1:
        return decimal_word(fmt, sign, 0, rng.randrange(low, high))
    digits = rng.randrange(1, spec.digits + 1)
    coefficient = rng.randrange(10 ** digits)
    if rng.random() < 0.2:
        # Halves and near halves of the last integer digit
        coefficient = coefficient // 10 * 10 + rng.choice((4, 5, 6))
    return decimal_word(fmt, sign, coefficient, rng.randrange(low, high))


@cocotb.test()
async def test_cvt_decimal_int(dut):
    """CVTFS and CVTFU hand-over: exponents -40 to +25, every attribute."""
    rng = seeded("test_cvt_decimal_int", dut._log)
    await start(dut)
    ops = []
    examples = [(defs.FMT_D64, 0, 125, -1), (defs.FMT_D64, 0, 12, 3),
                (defs.FMT_D128, 1, 125, -1), (defs.FMT_D128, 0, 12, 3)]
    for fmt, sign, coefficient, exponent in examples:
        for rm in ALL_RM:
            for opcode in (defs.OP_CVTFS, defs.OP_CVTFU):
                ops.append(to_int_op(opcode, fmt, rm, decimal_word(fmt, sign, coefficient,
                                                                   exponent)))
    # Signed and unsigned range edges, with fraction digits below them
    edges = [(1 << 63) - 1, 1 << 63, (1 << 64) - 1, 1 << 64, (1 << 65) - 1, 1 << 65,
             10 ** 19, 10 ** 20 - 1, 10 ** 20]
    for edge in edges:
        for scale in range(0, 15):
            for tail in (0, 4, 5, 6):
                coefficient = edge * 10 ** scale + (tail * 10 ** (scale - 1) if scale else 0)
                if coefficient >= 10 ** 34:
                    continue
                ops.append(to_int_op(rng.choice((defs.OP_CVTFS, defs.OP_CVTFU)),
                                     defs.FMT_D128, rng.choice(ALL_RM),
                                     decimal_word(defs.FMT_D128, rng.getrandbits(1),
                                                  coefficient, -scale)))
    while len(ops) < 1800:
        fmt = rng.choice(list(DEC_FORMATS))
        ops.append(to_int_op(rng.choice((defs.OP_CVTFS, defs.OP_CVTFU)), fmt,
                             rng.choice(ALL_RM), rand_decimal(rng, fmt)))
    await run_stream(dut, ops, "decimal to integer", on_e4=check_to_int)


def to_int_chain_op(opcode, fmt, rm, word):
    outcome = execute(opcode, fmt, rm, word)
    op = to_int_op(opcode, fmt, rm, word)
    op["expect"] = (outcome.host, outcome.flags)
    return op


@cocotb.test()
async def test_cvt_decimal_int_chain(dut):
    """CVTFS and CVTFU results at E8 against the model, through the
    pipeline's integer rounding."""
    rng = seeded("test_cvt_decimal_int_chain", dut._log)
    await start(dut)
    ops = []
    for fmt, sign, coefficient, exponent in ((defs.FMT_D64, 0, 125, -1),
                                             (defs.FMT_D64, 0, 12, 3)):
        for rm in ALL_RM:
            ops.append(to_int_chain_op(defs.OP_CVTFS, fmt, rm,
                                       decimal_word(fmt, sign, coefficient, exponent)))
    edges = [(1 << 63) - 1, 1 << 63, (1 << 64) - 1, 1 << 64]
    for edge in edges:
        for offset in (-1, 0, 1):
            for scale in (0, 1, 2):
                for tail in (0, 4, 5, 6):
                    coefficient = (edge + offset) * 10 ** scale + (tail if scale else 0)
                    for sign in (0, 1):
                        for opcode in (defs.OP_CVTFS, defs.OP_CVTFU):
                            ops.append(to_int_chain_op(
                                opcode, defs.FMT_D128, rng.choice(ALL_RM),
                                decimal_word(defs.FMT_D128, sign, coefficient, -scale)))
    while len(ops) < 1500:
        fmt = rng.choice(list(DEC_FORMATS))
        ops.append(to_int_chain_op(rng.choice((defs.OP_CVTFS, defs.OP_CVTFU)), fmt,
                                   rng.choice(ALL_RM), rand_decimal(rng, fmt)))
    await run_stream(dut, ops, "decimal to integer through the pipeline", on_e4=check_to_int)


@cocotb.test()
async def test_cvt_wide_exponents(dut):
    """Sources whose exponent lies far outside the integer range."""
    rng = seeded("test_cvt_wide_exponents", dut._log)
    await start(dut)
    ops = []
    while len(ops) < 600:
        fmt = rng.choice(list(DEC_FORMATS))
        spec = DEC_FORMATS[fmt]
        ops.append(to_int_op(rng.choice((defs.OP_CVTFS, defs.OP_CVTFU)), fmt,
                             rng.choice(ALL_RM), rand_decimal(rng, fmt, spec.qmin, spec.qmax)))
    await run_stream(dut, ops, "decimal to integer, wide exponents", on_e4=check_to_int)


@cocotb.test()
async def test_cvt_mixed_flush(dut):
    """Conversions, MUL and FMA 7 cycles apart, with flushes."""
    rng = seeded("test_cvt_mixed_flush", dut._log)
    await start(dut)
    ops = []
    for index in range(120):
        kind = index % 3
        rm = rng.choice(ALL_RM)
        if kind == 0:
            ops.append(to_dec_op(rng.choice((defs.OP_CVTSF, defs.OP_CVTUF)),
                                 rng.choice(list(DEC_FORMATS)), rm, rand_host(rng)))
        elif kind == 1:
            ops.append(fma_op(rm, rand_operand(rng), rand_operand(rng), rand_operand(rng)))
        else:
            ops.append(mul_op(rm, rand_operand(rng), rand_operand(rng)))
    flushes = [index * 28 + 3 + (index % 13) for index in range(len(ops) // 4)]
    checked = await run_stream(dut, ops, "conversions with flush", flush_at=flushes, spacing=7)
    assert checked < len(ops)
