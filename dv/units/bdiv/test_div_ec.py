# ============================================================================
# test_div_ec.py : early-commit decision of the divide engine
# ============================================================================

import cocotb

from divbench import (FMT_B128, DivOp, Timeline, b128, class_name, inf, qnan, snan, start)
from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, decode, encode
from rdq_model.seeding import seeded

NV, DZ, OF, UF, NX = defs.NV, defs.DZ, defs.OF, defs.UF, defs.NX
SPACING = 4
BIAS = 16383
B_EMAX, B_EMIN = 16383, -16382
DEC_FORMATS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}


# ----------------------------------------------------------------------------
# Section 13.3, stated on the operand values
# ----------------------------------------------------------------------------
def operand(fmt, word):
    """(class, sign, e) with class zero, finite, inf, qnan or snan."""
    if fmt == FMT_B128:
        name = class_name(word)
        sign = word >> 127
        exp = (word >> 112) & 0x7FFF
        frac = word & ((1 << 112) - 1)
        if name in ("sub", "norm"):
            e = exp - BIAS if exp else frac.bit_length() - 1 - (BIAS - 1) - 112
            return "finite", sign, e
        return name, sign, None
    record = decode(DEC_FORMATS[fmt], word)
    if record.kind == FINITE:
        if record.coefficient == 0:
            return "zero", record.sign, None
        return "finite", record.sign, record.exponent + len(str(record.coefficient)) - 1
    return {INF: "inf", QNAN: "qnan", SNAN: "snan"}[record.kind], record.sign, None


def limits(fmt):
    if fmt == FMT_B128:
        return B_EMAX, B_EMIN
    dec = DEC_FORMATS[fmt]
    return dec.emax, dec.emin


def can_raise(op):
    """Flags the operation can raise, as the early-commit table judges them."""
    c0, s0, e0 = operand(op.fmt, op.a)
    flags = 0
    if op.opcode == defs.OP_SQRT:
        if c0 == "snan" or (s0 and c0 in ("finite", "inf")):
            flags |= NV
        if c0 == "finite" and not s0:
            flags |= NX
        return flags
    c1, _, e1 = operand(op.fmt, op.b)
    emax, emin = limits(op.fmt)
    both = c0 == "finite" and c1 == "finite"
    if "snan" in (c0, c1) or (c0, c1) in (("zero", "zero"), ("inf", "inf")):
        flags |= NV
    if c1 == "zero" and c0 == "finite":
        flags |= DZ
    if both and e0 - e1 >= emax:
        flags |= OF
    if both and e0 - e1 <= emin:
        flags |= UF
    if both:
        flags |= NX
    return flags


def early_ok(op):
    return int(not (can_raise(op) & op.enables))


# ----------------------------------------------------------------------------
# Operands with a chosen leading exponent
# ----------------------------------------------------------------------------
def bin_with_e(rng, e, sign=0):
    if e >= 1 - BIAS:
        return b128(sign, e + BIAS, rng.getrandbits(112))
    position = e + BIAS - 1 + 112
    return b128(sign, 0, (1 << position) | rng.getrandbits(position))


def dec_with_e(rng, dec, e, sign=0):
    for _ in range(100):
        digits = rng.randrange(1, dec.digits + 1)
        q = e - (digits - 1)
        if dec.qmin <= q <= dec.qmax:
            low = 10 ** (digits - 1)
            return encode(dec, DecRecord(FINITE, sign, rng.randrange(low, 10 * low), q))
    raise ValueError(f"no {dec.name} operand with e = {e}")


def special(fmt, kind, sign=0):
    if fmt == FMT_B128:
        return {"zero": b128(sign, 0, 0), "inf": inf(sign), "qnan": qnan(sign),
                "snan": snan(sign)}[kind]
    dec = DEC_FORMATS[fmt]
    if kind == "zero":
        return encode(dec, DecRecord(FINITE, sign, 0, 0))
    return encode(dec, DecRecord({"inf": INF, "qnan": QNAN, "snan": SNAN}[kind], sign))


def operand_pairs(rng, fmt):
    """Pairs on both sides of every refusal condition."""
    emax, emin = limits(fmt)
    if fmt == FMT_B128:
        lowest, highest = -16494, B_EMAX
        finite = lambda e, sign=0: bin_with_e(rng, e, sign)  # noqa: E731
    else:
        dec = DEC_FORMATS[fmt]
        lowest, highest = dec.qmin, dec.emax
        finite = lambda e, sign=0: dec_with_e(rng, dec, e, sign)  # noqa: E731
    pairs = []
    kinds = ("zero", "inf", "qnan", "snan")
    for kind0 in kinds:
        for kind1 in kinds:
            pairs.append((special(fmt, kind0, rng.getrandbits(1)),
                          special(fmt, kind1, rng.getrandbits(1))))
        pairs.append((special(fmt, kind0), finite(0, 1)))
        pairs.append((finite(5), special(fmt, kind0, 1)))
    for delta in (-1, 0, 1):
        for e1 in (0, lowest + 5):
            e0 = emax + delta + e1
            if lowest <= e0 <= highest:
                pairs.append((finite(e0, rng.getrandbits(1)), finite(e1, rng.getrandbits(1))))
        for e1 in (0, highest - 5):
            e0 = emin + delta + e1
            if lowest <= e0 <= highest:
                pairs.append((finite(e0, rng.getrandbits(1)), finite(e1, rng.getrandbits(1))))
    pairs.append((finite(3), finite(-2)))
    pairs.append((finite(lowest), finite(highest)))
    pairs.append((finite(highest), finite(lowest)))
    return pairs


def root_operands(rng):
    values = [special(FMT_B128, kind, sign) for kind in ("zero", "inf", "qnan", "snan")
              for sign in (0, 1)]
    for sign in (0, 1):
        values += [bin_with_e(rng, B_EMAX, sign), bin_with_e(rng, -16494, sign),
                   bin_with_e(rng, 0, sign), bin_with_e(rng, B_EMIN - 3, sign)]
    return values


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_div_early_commit_enables(dut):
    """Every trap enable alone and in combination against operands that can and cannot
    raise it, for DIV in every format and SQRT. Each operation is cancelled after E2, so
    only the decision is observed."""
    rng = seeded("test_div_early_commit_enables", dut._log)
    await start(dut)
    cases = []
    for fmt in (FMT_B128, defs.FMT_D128, defs.FMT_D64):
        for a, b in operand_pairs(rng, fmt):
            for enables in range(32):
                cases.append(DivOp(defs.OP_DIV, defs.RM_RNE, a, b, enables, fmt=fmt))
    for a in root_operands(rng):
        for enables in range(32):
            cases.append(DivOp(defs.OP_SQRT, defs.RM_RNE, a, enables=enables))

    # Both outcomes must be present for every enable, or the stimulus is too weak
    for flag in (NV, DZ, OF, UF, NX):
        raising = [op for op in cases if can_raise(op) & flag and op.enables == flag]
        quiet = [op for op in cases if not can_raise(op) & flag and op.enables == flag]
        assert raising and quiet, f"enable {flag:05b} lacks a case on one side"
    roots = [op for op in cases if op.opcode == defs.OP_SQRT and op.enables == OF | UF]
    assert roots and all(early_ok(op) for op in roots)

    timeline = Timeline(ec_check=early_ok)
    for index, op in enumerate(cases):
        timeline.add(op, index * SPACING)
        timeline.cancel(index * SPACING + 3)
    timeline.end = len(cases) * SPACING + 80
    await timeline.run(dut, "early commit")
