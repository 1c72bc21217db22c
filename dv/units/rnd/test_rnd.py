# ============================================================================
# test_rnd.py : unit testbench for the adder and rounder chain
# ============================================================================

import sys
from decimal import (
    ROUND_CEILING,
    ROUND_DOWN,
    ROUND_FLOOR,
    ROUND_HALF_EVEN,
    ROUND_HALF_UP,
    Context,
    Decimal,
    Inexact,
    Overflow,
    Underflow,
)
from pathlib import Path

import cocotb
import softfloatpy as sf
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model.seeding import seeded

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "add"))
from addref import B128_LMIN, FMT_B128, FMT_D64, FMT_D128, RDN, RNA, RNE, RTZ, RUP, round_position, to_bcd  # noqa: E402

LATENCY = 4
ALL_RM = (RNE, RTZ, RUP, RDN, RNA)
CL_ZERO, CL_NORM, CL_INF = 0, 2, 3
NX, UF, OF = 1, 2, 4

DEC = {
    FMT_D128: dict(p=34, emax=6144, emin=-6143, bias=6176, qmax=6111),
    FMT_D64: dict(p=16, emax=384, emin=-383, bias=398, qmax=369),
}
B_BIAS = 16383

PY_RM = {RNE: ROUND_HALF_EVEN, RTZ: ROUND_DOWN, RUP: ROUND_CEILING, RDN: ROUND_FLOOR,
         RNA: ROUND_HALF_UP}
SF_RM = {RNE: sf.RoundingMode.NEAR_EVEN, RTZ: sf.RoundingMode.MIN_MAG,
         RUP: sf.RoundingMode.MAX, RDN: sf.RoundingMode.MIN, RNA: sf.RoundingMode.NEAR_MAX_MAG}


# ----------------------------------------------------------------------------
# Alignment contract (independent of the RTL)
# ----------------------------------------------------------------------------


def align_dec(fmt, a, b, sub_op):
    """a, b = (sign, coefficient, q). Returns the aln bundle."""
    p = DEC[fmt]["p"]
    sa, ca, qa = a
    sb, cb, qb = b
    sb ^= sub_op
    if qa >= qb:
        (sx, cx, qx), (sy, cy, qy) = (sa, ca, qa), (sb, cb, qb)
    else:
        (sx, cx, qx), (sy, cy, qy) = (sb, cb, qb), (sa, ca, qa)
    d = qx - qy
    lzc = p - len(str(cx)) if cx else p
    lshift = d if cx == 0 else min(d, lzc)
    r = d - lshift
    x = cx * 10 ** (2 + lshift)
    full = cy * 100
    if r >= 40:
        y, sticky = 0, int(cy != 0)
    else:
        y, sticky = full // 10**r, int(full % 10**r != 0)
    return dict(fmt=fmt, x=to_bcd(x), y=to_bcd(y), sticky=sticky, sub=sx ^ sy, sign=sx,
                exp=qx - lshift - 2, pref=min(qa, qb), rsh=min(r, 255), mul=0)


def unpack_b(word):
    sign = word >> 127
    e = (word >> 112) & 0x7FFF
    frac = word & ((1 << 112) - 1)
    return sign, max(e, 1), ((1 << 112) if e else 0) | frac


def align_bin(a, b, sub_op):
    sa, ea, ma = unpack_b(a)
    sb, eb, mb = unpack_b(b)
    sb ^= sub_op
    if ea >= eb:
        (sx, ex, mx), (sy, ey, my) = (sa, ea, ma), (sb, eb, mb)
    else:
        (sx, ex, mx), (sy, ey, my) = (sb, eb, mb), (sa, ea, ma)
    d = ex - ey
    full = my << 30
    y = full >> d if d < 200 else 0
    sticky = int(full != (y << d)) if d < 200 else int(my != 0)
    return dict(fmt=FMT_B128, x=mx << 30, y=y, sticky=sticky, sub=sx ^ sy, sign=sx,
                exp=ex - B_BIAS - 142, pref=0, rsh=min(d, 255), mul=0)


# ----------------------------------------------------------------------------
# References
# ----------------------------------------------------------------------------


def dec_context(fmt, rm):
    spec = DEC[fmt]
    return Context(prec=spec["p"], Emax=spec["emax"], Emin=spec["emin"], clamp=1,
                   rounding=PY_RM[rm], traps=[])


def dec_expect(fmt, ctx, result):
    spec = DEC[fmt]
    flags = (NX if ctx.flags[Inexact] else 0) | (UF if ctx.flags[Underflow] else 0) | \
        (OF if ctx.flags[Overflow] else 0)
    sign = 1 if result.is_signed() else 0
    if result.is_infinite():
        return dict(sign=sign, cls=CL_INF, coef=0, exp=0, flags=flags)
    _, digits, q = result.as_tuple()
    coef = int("".join(map(str, digits)))
    return dict(sign=sign, cls=CL_ZERO if coef == 0 else CL_NORM, coef=to_bcd(coef, 34),
                exp=q + spec["bias"], flags=flags)


def dec_ref(fmt, rm, a, b, sub_op):
    ctx = dec_context(fmt, rm)
    da = Decimal((a[0], tuple(map(int, str(a[1]))), a[2]))
    db = Decimal((b[0], tuple(map(int, str(b[1]))), b[2]))
    result = ctx.subtract(da, db) if sub_op else ctx.add(da, db)
    return dec_expect(fmt, ctx, result)


def bin_expect(word, flags_sf):
    sign, e, frac = word >> 127, (word >> 112) & 0x7FFF, word & ((1 << 112) - 1)
    flags = (NX if flags_sf & 1 else 0) | (UF if flags_sf & 2 else 0) | (OF if flags_sf & 4 else 0)
    if e == 0x7FFF:
        return dict(sign=sign, cls=CL_INF, coef=0, exp=0x7FFF, flags=flags)
    coef = ((1 << 112) if e else 0) | frac
    return dict(sign=sign, cls=CL_ZERO if coef == 0 else CL_NORM, coef=coef, exp=e, flags=flags)


def sf_run(rm, func, a, b):
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_rounding_mode(SF_RM[rm])
    sf.set_exception_flags(0)
    fa = sf.Float128.from_bytes(a.to_bytes(16, "big"))
    fb = sf.Float128.from_bytes(b.to_bytes(16, "big"))
    result = func(fa, fb)
    word = int.from_bytes(result.to_bytes(), "big")
    return bin_expect(word, sf.get_exception_flags())


def bin_ref(rm, a, b, sub_op):
    return sf_run(rm, sf.f128_sub if sub_op else sf.f128_add, a, b)


# ----------------------------------------------------------------------------
# Operation builders
# ----------------------------------------------------------------------------


def dec_op(fmt, rm, a, b, sub_op):
    op = align_dec(fmt, a, b, sub_op)
    op.update(rm=rm, exp_res=dec_ref(fmt, rm, a, b, sub_op), text=f"dec {fmt} {rm} {a} {'-' if sub_op else '+'} {b}")
    return op


def bin_op(rm, a, b, sub_op):
    op = align_bin(a, b, sub_op)
    op.update(rm=rm, exp_res=bin_ref(rm, a, b, sub_op), text=f"bin {rm} {a:#034x} {'-' if sub_op else '+'} {b:#034x}")
    return op


def split_carry_save(rng, fmt, value, rpos):
    """A carry-save pair for value, with the carry zero at and below the
    injection position, as the multiplier contract requires."""
    if fmt == FMT_B128:
        carry = rng.randrange(value + 1) >> rpos << rpos if value else 0
        return value - carry, carry
    carry_int = (rng.randrange(value + 1) // 10**rpos) * 10**rpos if value else 0
    return to_bcd(value - carry_int), to_bcd(carry_int)


def bin_mul_op(rng, rm, a, b):
    """Exact product of two normal binary128 operands placed in the window."""
    sa, ea, ma = unpack_b(a)
    sb, eb, mb = unpack_b(b)
    prod = ma * mb
    # A product far below the subnormal range is placed lower in the window
    # so that its round position stays inside it.
    shift = 82
    lowest = B128_LMIN - (ea + eb - 2 * B_BIAS - 224 + shift)
    shift += max(0, lowest - 140)
    window, low = prod >> shift, prod & ((1 << shift) - 1)
    exp0 = ea + eb - 2 * B_BIAS - 224 + shift
    rpos, _ = round_position(FMT_B128, 0, 5, exp0, 0)
    cin = rng.getrandbits(1) if window else 0
    msum, mcarry = split_carry_save(rng, FMT_B128, window - cin, rpos)
    op = dict(fmt=FMT_B128, mul=1, msum=msum, mcarry=mcarry, mcin=cin, msticky=int(low != 0),
              sign=sa ^ sb, exp=exp0, pref=0, rm=rm, sub=0, rsh=5, x=0, y=0, sticky=0)
    op.update(exp_res=sf_run(rm, sf.f128_mul, a, b), text=f"bmul {rm} {a:#034x} * {b:#034x}")
    return op


def dec_mul_op(rng, fmt, rm, a, b):
    spec = DEC[fmt]
    p = spec["p"]
    coef, q = a[1] * b[1], a[2] + b[2]
    ndig = len(str(coef))
    exp0 = q + ndig - (p + 2) if ndig > p else q - 2
    qmin = -spec["bias"]
    if qmin - exp0 > 35:
        exp0 = qmin - 35
    scaled = coef * 10 ** (q - exp0) if q >= exp0 else coef // 10 ** (exp0 - q)
    sticky = 0 if q >= exp0 else int(coef % 10 ** (exp0 - q) != 0)
    rpos, _ = round_position(fmt, 0, 5, exp0, q)
    cin = rng.getrandbits(1) if scaled else 0
    msum, mcarry = split_carry_save(rng, fmt, scaled - cin, rpos)
    ctx = dec_context(fmt, rm)
    da = Decimal((a[0], tuple(map(int, str(a[1]))), a[2]))
    db = Decimal((b[0], tuple(map(int, str(b[1]))), b[2]))
    result = ctx.multiply(da, db)
    op = dict(fmt=fmt, mul=1, msum=msum, mcarry=mcarry, mcin=cin, msticky=sticky,
              sign=a[0] ^ b[0], exp=exp0, pref=q, rm=rm, sub=0, rsh=5, x=0, y=0, sticky=0)
    op.update(exp_res=dec_expect(fmt, ctx, result), text=f"dmul {fmt} {rm} {a} * {b}")
    return op


# ----------------------------------------------------------------------------
# Driver and checker
# ----------------------------------------------------------------------------


class Inputs:
    """Writes an input only when its value changes, and reads outputs from
    their simulator handles. The handle layer otherwise costs more than the
    rest of the bench, at two dozen inputs a cycle. Every write to these
    inputs goes through the one instance below."""

    def __init__(self):
        self.handles = {}
        self.driven = {}

    def handle(self, dut, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(dut, name)
        return handle

    def write(self, dut, name, value):
        if self.driven.get(name) != value:
            self.handle(dut, name).value = value
            self.driven[name] = value

    def read(self, dut, name):
        return int(self.handle(dut, name)._handle.get_signal_val_binstr(), 2)


PINS = Inputs()
IDLE_OP = dict(fmt=FMT_D128, rm=RNE, x=0, y=0, sticky=0, sub=0, sign=0, exp=0, pref=0, rsh=0,
               mul=0)


def apply(dut, op):
    idle = op is None
    op = op or IDLE_OP
    write = PINS.write
    write(dut, "iss_valid_e4", 0 if idle or op["mul"] else 1)
    write(dut, "iss_format_e4", op["fmt"])
    write(dut, "iss_rm_e4", op["rm"])
    write(dut, "aln_x_e4", op["x"])
    write(dut, "aln_y_e4", op["y"])
    write(dut, "aln_sticky_e4", op["sticky"])
    write(dut, "aln_sub_e4", op["sub"])
    write(dut, "aln_sign_e4", op["sign"])
    write(dut, "aln_exp_e4", op["exp"] & 0xFFFF)
    write(dut, "aln_pref_e4", op["pref"] & 0xFFFF)
    write(dut, "aln_rsh_e4", op["rsh"])
    write(dut, "aln_spec_e4", 0)
    write(dut, "aln_spec_class_e4", 0)
    write(dut, "aln_spec_sign_e4", 0)
    write(dut, "aln_spec_pay_e4", 0)
    write(dut, "aln_spec_flags_e4", 0)
    write(dut, "mul_valid_e4", op["mul"])
    write(dut, "mul_sum_e4", op.get("msum", 0))
    write(dut, "mul_carry_e4", op.get("mcarry", 0))
    write(dut, "mul_cin_e4", op.get("mcin", 0))
    write(dut, "mul_sticky_e4", op.get("msticky", 0))
    write(dut, "mul_sign_e4", op["sign"])
    write(dut, "mul_exp_e4", op["exp"] & 0xFFFF)
    write(dut, "mul_pref_e4", op["pref"] & 0xFFFF)


def observe(dut):
    read = PINS.read
    return dict(sign=read(dut, "rnd_sign_e8"), cls=read(dut, "rnd_class_e8"),
                coef=read(dut, "rnd_coef_e8"), exp=read(dut, "rnd_exp_e8"),
                flags=read(dut, "rnd_flags_e8"))


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    apply(dut, None)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_stream(dut, ops, name):
    """One operation per cycle, each compared LATENCY cycles after it entered."""
    pending = []
    failures = []
    checked = 0
    for op in ops + [None] * LATENCY:
        await FallingEdge(dut.clk)
        if len(pending) == LATENCY:
            old = pending.pop(0)
            if old is not None:
                got = observe(dut)
                checked += 1
                if got != old["exp_res"]:
                    failures.append((old["text"], got, old["exp_res"]))
        apply(dut, op)
        pending.append(op)
    assert checked == len(ops)
    for text, got, exp in failures[:10]:
        dut._log.error("%s\n  got      %s\n  expected %s", text,
                       {k: hex(v) for k, v in got.items()}, {k: hex(v) for k, v in exp.items()})
    dut._log.info("%s: %d operations, %d mismatches", name, checked, len(failures))
    assert not failures, f"{len(failures)} of {checked} results differ"


# ----------------------------------------------------------------------------
# Random operands
# ----------------------------------------------------------------------------


def rand_dec(rng, fmt, q_lo=None, q_hi=None):
    spec = DEC[fmt]
    p = spec["p"]
    digits = rng.choice((1, 2, p // 2, p - 1, p, p, p))
    coef = rng.randrange(10**digits)
    if rng.random() < 0.1:
        coef = 10**digits - 1
    qmin = -spec["bias"]
    q_lo = qmin if q_lo is None else q_lo
    q_hi = spec["qmax"] if q_hi is None else q_hi
    return (rng.getrandbits(1), coef, rng.randrange(q_lo, q_hi + 1))


def rand_bin(rng, e_lo=0, e_hi=0x7FFE):
    e = rng.randrange(e_lo, e_hi + 1)
    frac = rng.getrandbits(112)
    if rng.random() < 0.1:
        frac = (1 << 112) - 1 if rng.getrandbits(1) else 0
    return (rng.getrandbits(1) << 127) | (e << 112) | frac


def near_dec(rng, fmt, a):
    """An operand close to a, for cancellation and swap cases."""
    p = DEC[fmt]["p"]
    sign, coef, q = a
    shift = rng.choice((0, 0, 1, 2))
    other = max(0, coef * 10**shift + rng.randrange(-50, 51)) % 10**p
    return (rng.getrandbits(1), other, max(q - shift, -DEC[fmt]["bias"]))


def near_bin(rng, a):
    e = (a >> 112) & 0x7FFF
    e2 = min(max(e + rng.choice((0, 0, -1, 1)), 0), 0x7FFE)
    frac = (a + rng.randrange(-1000, 1000)) & ((1 << 112) - 1)
    return (rng.getrandbits(1) << 127) | (e2 << 112) | frac


def random_ops(rng, fmt, count):
    ops = []
    for _ in range(count):
        rm = rng.choice(ALL_RM)
        sub_op = rng.getrandbits(1)
        if fmt == FMT_B128:
            a = rand_bin(rng)
            roll = rng.random()
            if roll < 0.3:
                b = near_bin(rng, a)
            elif roll < 0.6:
                ea = (a >> 112) & 0x7FFF
                b = rand_bin(rng, max(ea - 130, 0), min(ea + 130, 0x7FFE))
            else:
                b = rand_bin(rng)
            ops.append(bin_op(rm, a, b, sub_op))
        else:
            a = rand_dec(rng, fmt)
            roll = rng.random()
            if roll < 0.3:
                b = near_dec(rng, fmt, a)
            elif roll < 0.7:
                b = rand_dec(rng, fmt, max(a[2] - 40, -DEC[fmt]["bias"]),
                             min(a[2] + 40, DEC[fmt]["qmax"]))
            else:
                b = rand_dec(rng, fmt)
            ops.append(dec_op(fmt, rm, a, b, sub_op))
    return ops


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_random_d128(dut):
    """Random decimal128 add and subtract, back to back."""
    await start(dut)
    await run_stream(dut, random_ops(seeded("test_random_d128", dut._log), FMT_D128, 4000), "d128 random")


@cocotb.test()
async def test_random_d64(dut):
    """Random decimal64 add and subtract, back to back."""
    await start(dut)
    await run_stream(dut, random_ops(seeded("test_random_d64", dut._log), FMT_D64, 4000), "d64 random")


@cocotb.test()
async def test_random_b128(dut):
    """Random binary128 add and subtract, back to back."""
    await start(dut)
    await run_stream(dut, random_ops(seeded("test_random_b128", dut._log), FMT_B128, 4000), "b128 random")


@cocotb.test()
async def test_case_split(dut):
    """Near path (binary shift 0 or 1, subtract) and far path, every attribute."""
    await start(dut)
    rng = seeded("test_case_split", dut._log)
    ops = []
    for rm in ALL_RM:
        for _ in range(150):
            a = rand_bin(rng, 1, 0x7FFE)
            e = (a >> 112) & 0x7FFF
            for d in (0, 1, 2, 3, 60):
                eb = max(e - d, 0)
                # Same sign, subtracted: effective subtraction
                b = (a & (1 << 127)) | (eb << 112) | ((a + rng.randrange(-(1 << 20), 1 << 20)) & ((1 << 112) - 1))
                ops.append(bin_op(rm, a, b, 1))
                ops.append(bin_op(rm, a, b, 0))
    await run_stream(dut, ops, "case split")


@cocotb.test()
async def test_binary_zero_smaller(dut):
    """A binary128 zero against a normal operand at distances up to the
    largest, in both orders and all signs, under every attribute."""
    await start(dut)
    rng = seeded("test_binary_zero_smaller", dut._log)
    fractions = (0, (1 << 112) - 1, rng.getrandbits(112))
    ops = []
    for rm in ALL_RM:
        for dist in (0, 1, 112, 113, 148, 149, 300, 0x7FFD):
            for frac in fractions:
                for zero_sign in (0, 1):
                    for other_sign in (0, 1):
                        zero = zero_sign << 127
                        other = (other_sign << 127) | ((1 + dist) << 112) | frac
                        for a, b in ((other, zero), (zero, other)):
                            ops.append(bin_op(rm, a, b, 0))
                            ops.append(bin_op(rm, a, b, 1))
    await run_stream(dut, ops, "zero smaller")


@cocotb.test()
async def test_hc_full_length_sub_zero_sign(dut):
    """Full-length decimal128 subtraction where X is the smaller magnitude,
    and exact zeros whose sign comes from the attribute."""
    await start(dut)
    rng = seeded("test_hc_full_length_sub_zero_sign", dut._log)
    ops = []
    for rm in ALL_RM:
        for _ in range(40):
            q = rng.randrange(-6000, 6000)
            small = rng.randrange(10**33, 10**34)
            large = rng.randrange(small, 10**34)
            # Equal exponents: X is src0, so the swap prediction is wrong
            ops.append(dec_op(FMT_D128, rm, (0, small, q), (0, large, q), 1))
            ops.append(dec_op(FMT_D128, rm, (1, small, q), (0, large, q), 0))
            # X with the larger exponent but the smaller value after the left shift
            ops.append(dec_op(FMT_D128, rm, (0, small // 10 + 1, q + 1), (0, 10**34 - 1, q), 1))
            # Exact zeros
            ops.append(dec_op(FMT_D128, rm, (0, large, q), (0, large, q), 1))
            ops.append(dec_op(FMT_D128, rm, (1, large, q), (0, large, q), 0))
            ops.append(dec_op(FMT_D128, rm, (0, large * 10 % 10**34, q), (1, large * 10 % 10**34, q), 0))
            ops.append(dec_op(FMT_D128, rm, (0, 0, q), (0, 0, q + 3), 1))
            ops.append(dec_op(FMT_D128, rm, (1, 0, q), (1, 0, q - 2), 0))
            ops.append(dec_op(FMT_D128, rm, (1, 0, q), (0, 0, q), 0))
            ops.append(dec_op(FMT_D64, rm, (0, 10**15 + 7, q % 300), (0, 10**15 + 7, q % 300), 1))
            bw = rand_bin(rng)
            ops.append(bin_op(rm, bw, bw, 1))
            ops.append(bin_op(rm, bw, bw ^ (1 << 127), 0))
            ops.append(bin_op(rm, 0, 1 << 127, 0))
            ops.append(bin_op(rm, 1 << 127, 1 << 127, 0))
    await run_stream(dut, ops, "HC and zero sign")


@cocotb.test()
async def test_carry_digit(dut):
    """Carry into a 35th and a 17th digit, and binary carry out."""
    await start(dut)
    rng = seeded("test_carry_digit", dut._log)
    ops = []
    for rm in ALL_RM:
        for fmt in (FMT_D128, FMT_D64):
            p = DEC[fmt]["p"]
            for _ in range(60):
                q = rng.randrange(-300, 300)
                a = (0, 10**p - rng.randrange(1, 1000), q)
                b = (0, rng.randrange(1, 10**p), q - rng.randrange(0, 5))
                ops.append(dec_op(fmt, rm, a, b, 0))
                ops.append(dec_op(fmt, rm, (1, 10**p - 1, q), (1, rng.randrange(1, 10), q - rng.randrange(1, 4)), 0))
        for _ in range(60):
            e = rng.randrange(1, 0x7FFD)
            a = (e << 112) | ((1 << 112) - 1 - rng.randrange(0, 1 << 10))
            b = (max(e - rng.randrange(0, 4), 0) << 112) | rng.getrandbits(112)
            ops.append(bin_op(rm, a, b, 0))
    await run_stream(dut, ops, "carry digit")


@cocotb.test()
async def test_carry_top_exponent_vs_foldown(dut):
    """A rounding carry at the top exponent (overflow) against results that
    stay at qmax, and multiplier products folded down by padding."""
    await start(dut)
    rng = seeded("test_carry_top_exponent_vs_foldown", dut._log)
    ops = []
    for rm in ALL_RM:
        for fmt in (FMT_D128, FMT_D64):
            spec = DEC[fmt]
            p, qmax = spec["p"], spec["qmax"]
            for sign in (0, 1):
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (sign, 6, qmax - 1), 0))
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (sign, 4, qmax - 1), 0))
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (sign, 5, qmax - 1), 0))
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (sign, 1, qmax), 0))
                ops.append(dec_op(fmt, rm, (sign, 10**(p - 1), qmax), (sign, 10**(p - 1), qmax), 0))
                ops.append(dec_op(fmt, rm, (sign, 5, qmax), (sign, 5, qmax), 0))
                # Products above qmax: folded when the coefficient has room
                for _ in range(6):
                    da = rng.randrange(1, 10**rng.randrange(1, p // 2))
                    db = rng.randrange(1, 10**rng.randrange(1, p // 2))
                    qa = rng.randrange(qmax // 2, qmax + 1)
                    qb = qmax - qa + rng.randrange(-3, p + 3)
                    ops.append(dec_mul_op(rng, fmt, rm, (sign, da, qa), (sign, db, qb)))
        for sign in (0, 1):
            top = (sign << 127) | (0x7FFE << 112) | ((1 << 112) - 1)
            ops.append(bin_op(rm, top, (sign << 127) | (0x7F8F << 112), 0))
            ops.append(bin_op(rm, top, top, 0))
            ops.append(bin_op(rm, top, (sign << 127) | (0x7F80 << 112), 0))
    await run_stream(dut, ops, "top exponent")


@cocotb.test()
async def test_subnormal_results(dut):
    """Results that become subnormal, underflow to zero, or round up into the
    normal range: add and subtract (exact there), and multiplier products."""
    await start(dut)
    rng = seeded("test_subnormal_results", dut._log)
    ops = []
    for rm in ALL_RM:
        for _ in range(40):
            # Binary add and subtract near and below 2^emin
            a = rand_bin(rng, 0, 3)
            b = rand_bin(rng, 0, 3)
            ops.append(bin_op(rm, a, b, rng.getrandbits(1)))
            # Decimal add and subtract near Emin
            for fmt in (FMT_D128, FMT_D64):
                qmin = -DEC[fmt]["bias"]
                ops.append(dec_op(fmt, rm, rand_dec(rng, fmt, qmin, qmin + 3),
                                  rand_dec(rng, fmt, qmin, qmin + 3), rng.getrandbits(1)))
        for _ in range(120):
            # Binary products around emin, down to total underflow
            ea = rng.randrange(1, 0x7FFE)
            target = rng.randrange(-16382 - 120, -16382 + 3)
            eb = target + B_BIAS - ea + B_BIAS
            if not 1 <= eb <= 0x7FFE:
                continue
            a = (rng.getrandbits(1) << 127) | (ea << 112) | rng.getrandbits(112)
            b = (rng.getrandbits(1) << 127) | (eb << 112) | rng.getrandbits(112)
            if rng.random() < 0.2:
                b = (b & ~((1 << 112) - 1)) | ((1 << 112) - 1)
                a = (a & ~((1 << 112) - 1)) | ((1 << 112) - 1)
            ops.append(bin_mul_op(rng, rm, a, b))
        for fmt in (FMT_D128, FMT_D64):
            spec = DEC[fmt]
            p, qmin = spec["p"], -spec["bias"]
            for _ in range(40):
                da = rng.randrange(1, 10**p)
                db = rng.randrange(1, 10**p)
                q = qmin - rng.randrange(-p, p + 2) - (len(str(da * db)) - p)
                qa = rng.randrange(qmin, 0)
                ops.append(dec_mul_op(rng, fmt, rm, (rng.getrandbits(1), da, qa),
                                      (rng.getrandbits(1), db, q - qa)))
    await run_stream(dut, ops, "subnormal")


@cocotb.test()
async def test_overflow_every_attribute(dut):
    """Overflow in every attribute and sign, decimal and binary."""
    await start(dut)
    ops = []
    for rm in ALL_RM:
        for sign in (0, 1):
            for fmt in (FMT_D128, FMT_D64):
                p, qmax = DEC[fmt]["p"], DEC[fmt]["qmax"]
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (sign, 10**p - 1, qmax), 0))
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (1 - sign, 10**p - 1, qmax), 1))
                ops.append(dec_op(fmt, rm, (sign, 10**p - 1, qmax), (sign, 9, qmax - p), 0))
            big = (sign << 127) | (0x7FFE << 112) | ((1 << 112) - 1)
            ops.append(bin_op(rm, big, big, 0))
            ops.append(bin_op(rm, big, big ^ (1 << 127), 1))
            ops.append(bin_op(rm, big, (sign << 127) | (0x7F8D << 112), 0))
            ops.append(bin_op(rm, big, (sign << 127) | (0x7F8E << 112), 0))
    await run_stream(dut, ops, "overflow")
