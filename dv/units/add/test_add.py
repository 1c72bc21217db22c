# ============================================================================
# test_add.py : unit testbench for the compound adder
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from addref import (
    DIGITS,
    FMT_B128,
    FMT_D64,
    FMT_D128,
    MASK,
    MODE_AWAY,
    MODE_NONE,
    RDN,
    RNA,
    RNE,
    RTZ,
    RUP,
    W,
    candidates,
    from_bcd,
    inject_mode,
    injection,
    round_position,
    to_bcd,
)
from rdq_model.seeding import seeded

LATENCY = 2
ALL_RM = (RNE, RTZ, RUP, RDN, RNA)

# ----------------------------------------------------------------------------
# Driver
# ----------------------------------------------------------------------------


def idle_inputs():
    return dict(
        fmt=FMT_D128, rm=RNE, x=0, y=0, sticky=0, sub=0, sign=0, exp=0, pref=0, rsh=0,
        mul=0, msum=0, mcarry=0, mcin=0, msticky=0,
    )


def apply(dut, op):
    dut.iss_valid_e4.value = 0 if op["mul"] else 1
    dut.iss_opcode_e4.value = 0
    dut.iss_format_e4.value = op["fmt"]
    dut.iss_rm_e4.value = op["rm"]
    dut.aln_x_e4.value = op["x"]
    dut.aln_y_e4.value = op["y"]
    dut.aln_sticky_e4.value = op["sticky"]
    dut.aln_sub_e4.value = op["sub"]
    dut.aln_sign_e4.value = op["sign"]
    dut.aln_exp_e4.value = op["exp"] & 0xFFFF
    dut.aln_pref_e4.value = op["pref"] & 0xFFFF
    dut.aln_rsh_e4.value = op["rsh"]
    dut.aln_spec_e4.value = 0
    dut.aln_spec_class_e4.value = 0
    dut.aln_spec_sign_e4.value = 0
    dut.aln_spec_pay_e4.value = 0
    dut.aln_spec_flags_e4.value = 0
    dut.mul_valid_e4.value = op["mul"]
    dut.mul_sum_e4.value = op["msum"]
    dut.mul_carry_e4.value = op["mcarry"]
    dut.mul_cin_e4.value = op["mcin"]
    dut.mul_sticky_e4.value = op["msticky"]
    dut.mul_sign_e4.value = op["sign"]
    dut.mul_exp_e4.value = op["exp"] & 0xFFFF
    dut.mul_pref_e4.value = op["pref"] & 0xFFFF
    dut.mul_spec_e4.value = 0
    dut.mul_spec_class_e4.value = 0
    dut.mul_spec_sign_e4.value = 0
    dut.mul_spec_pay_e4.value = 0
    dut.mul_spec_flags_e4.value = 0


def expected(op):
    fmt = op["fmt"]
    mul = op["mul"]
    sub = 0 if mul else op["sub"]
    sticky = op["msticky"] if mul else op["sticky"]
    rpos, lmin = round_position(fmt, sub, op["rsh"], op["exp"], op["pref"])
    exact = sub and op["rsh"] == 0
    mode = inject_mode(op["rm"], op["sign"], exact)
    x = op["mcarry"] if mul else op["x"]
    y = op["msum"] if mul else op["y"]
    xi = x | injection(fmt, mode, rpos)
    h0, h1, hc, cout = candidates(fmt, xi, y, sub)
    away_sticky = mode == MODE_AWAY and sticky
    mcin = mul and op["mcin"]
    if sub:
        cin = (not sticky) or mode == MODE_AWAY
    else:
        cin = bool(mcin or away_sticky)
    return dict(
        h0=h0, h1=h1, hc=hc, cout=int(cout), cin=int(cin), mode=mode, rpos=rpos,
        lmin=int(lmin), cextra=int(bool(away_sticky and not mcin)), sub=sub,
    )


def check(dut, op, exp, stats):
    got = dict(
        h0=int(dut.add_h0_e6.value), h1=int(dut.add_h1_e6.value), hc=int(dut.add_hc_e6.value),
        cout=int(dut.add_cout_e6.value), cin=int(dut.add_cin_e6.value),
        mode=int(dut.add_mode_e6.value), rpos=int(dut.add_rpos_e6.value),
        lmin=int(dut.add_lmin_e6.value), cextra=int(dut.add_cextra_e6.value),
        sub=int(dut.add_sub_e6.value),
    )
    for key, value in exp.items():
        assert got[key] == value, (
            f"{key}: got {got[key]:#x} expected {value:#x} for {op}"
        )
    stats["checked"] += 1


async def run_stream(dut, ops):
    """Apply one operation per cycle and check each LATENCY cycles later."""
    stats = {"checked": 0}
    pending = []
    for op in ops + [None] * LATENCY:
        await FallingEdge(dut.clk)
        if len(pending) == LATENCY:
            old_op, old_exp = pending.pop(0)
            if old_op is not None:
                check(dut, old_op, old_exp, stats)
        apply(dut, op if op is not None else idle_inputs())
        pending.append((op, expected(op) if op is not None else None))
    assert stats["checked"] == len(ops)
    dut._log.info("%d operations checked", stats["checked"])


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    apply(dut, idle_inputs())
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


def op_of(**fields):
    """An operation whose X (or multiplier carry) is zero at and below the
    injection position, as the input contract requires."""
    op = idle_inputs()
    op.update(fields)
    sub = 0 if op["mul"] else op["sub"]
    rpos, _ = round_position(op["fmt"], sub, op["rsh"], op["exp"], op["pref"])
    if inject_mode(op["rm"], op["sign"], sub and op["rsh"] == 0) == MODE_NONE:
        return op
    keep = MASK & ~((1 << (4 * rpos if op["fmt"] != FMT_B128 else rpos)) - 1)
    op["x"] &= keep
    op["mcarry"] &= keep
    return op


# ----------------------------------------------------------------------------
# Operand makers
# ----------------------------------------------------------------------------


def dec_word(rng, digits=DIGITS, low_zero=2):
    value = rng.randrange(10 ** (digits - low_zero)) * 10**low_zero
    return to_bcd(value)


def bin_word(rng, low_zero=30):
    return (rng.getrandbits(W - 1 - low_zero) << low_zero) & MASK


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_digit_correction(dut):
    """Every digit pair with carry in 0 and 1, add and subtract, every position."""
    await start(dut)
    ops = []
    for xd in range(10):
        for yd in range(10):
            for cin in (0, 1):
                for sub in (0, 1):
                    pos = (xd * 20 + yd * 2 + cin + sub * 7) % DIGITS
                    # The carry into pos comes from a digit pair below it
                    x = xd << (4 * pos)
                    y = yd << (4 * pos)
                    if pos > 0 and cin:
                        x |= 5 << (4 * (pos - 1))
                        y |= 5 << (4 * (pos - 1)) if not sub else 0
                    ops.append(op_of(fmt=FMT_D128, rm=RTZ, x=x, y=y, sub=sub, rsh=3))
    # The same pairs in every digit position
    for pos in range(DIGITS):
        for xd in range(10):
            for yd in range(10):
                ops.append(op_of(fmt=FMT_D128, rm=RTZ, x=xd << (4 * pos), y=yd << (4 * pos),
                                 sub=(xd + yd + pos) & 1, rsh=2))
    await run_stream(dut, ops)


@cocotb.test()
async def test_carry_ripple(dut):
    """All nines plus one and all ones plus one, from every position."""
    await start(dut)
    ops = []
    for pos in range(DIGITS):
        nines = to_bcd(10**DIGITS - 10**pos)
        ops.append(op_of(fmt=FMT_D128, rm=RTZ, x=nines, y=1 << (4 * pos), rsh=2))
        ops.append(op_of(fmt=FMT_D128, rm=RTZ, x=to_bcd(10**pos), y=to_bcd(1),
                         sub=1, rsh=2))
    for pos in range(W):
        ones = MASK & ~((1 << pos) - 1)
        ops.append(op_of(fmt=FMT_B128, rm=RTZ, x=ones, y=1 << pos, rsh=2))
        ops.append(op_of(fmt=FMT_B128, rm=RTZ, x=1 << pos, y=1, sub=1, rsh=2))
    await run_stream(dut, ops)


@cocotb.test()
async def test_random_candidates(dut):
    """H0, H1 and HC against integers for random operands in both radixes."""
    await start(dut)
    rng = seeded("test_random_candidates", dut._log)
    ops = []
    for _ in range(3000):
        fmt = rng.choice((FMT_D64, FMT_D128, FMT_B128))
        sub = rng.getrandbits(1)
        if fmt == FMT_B128:
            x, y = bin_word(rng), bin_word(rng, low_zero=0)
        else:
            x, y = dec_word(rng), dec_word(rng, low_zero=0)
        ops.append(op_of(fmt=fmt, rm=rng.choice(ALL_RM), x=x, y=y, sub=sub,
                         sticky=rng.getrandbits(1), sign=rng.getrandbits(1),
                         rsh=rng.randrange(1, 40), exp=rng.randrange(-300, 300),
                         pref=rng.randrange(-300, 300)))
    await run_stream(dut, ops)


@cocotb.test()
async def test_injection_positions(dut):
    """Every round position and attribute, through the subnormal position."""
    await start(dut)
    rng = seeded("test_injection_positions", dut._log)
    ops = []
    for fmt, top in ((FMT_D128, DIGITS - 1), (FMT_D64, DIGITS - 1), (FMT_B128, W - 1)):
        lowest = {FMT_D128: -6176, FMT_D64: -398, FMT_B128: 1 - 16383 - 112}[fmt]
        for rpos in range(1, top + 1):
            for rm in ALL_RM:
                for sign in (0, 1):
                    # exp0 puts the subnormal position at rpos
                    exp0 = lowest - rpos
                    if fmt == FMT_B128:
                        x = bin_word(rng, low_zero=rpos) if rpos < W - 1 else 0
                        y = rng.getrandbits(W - 1)
                    else:
                        x = dec_word(rng, low_zero=rpos)
                        y = dec_word(rng, low_zero=0)
                    ops.append(op_of(fmt=fmt, rm=rm, sign=sign, x=x, y=y, exp=exp0,
                                     pref=exp0, rsh=5, sticky=rng.getrandbits(1)))
    await run_stream(dut, ops)


@cocotb.test()
async def test_end_around_carry(dut):
    """Subtraction with |X| < |Y|, |X| = |Y| and |X| > |Y| without a shift."""
    await start(dut)
    rng = seeded("test_end_around_carry", dut._log)
    ops = []
    for _ in range(600):
        fmt = rng.choice((FMT_D64, FMT_D128, FMT_B128))
        if fmt == FMT_B128:
            a, b = bin_word(rng), bin_word(rng)
        else:
            digits = 34 if fmt == FMT_D128 else 16
            a = to_bcd(rng.randrange(10**digits) * 100)
            b = to_bcd(rng.randrange(10**digits) * 100)
        case = rng.randrange(3)
        if case == 1:
            b = a
        x, y = (min(a, b), max(a, b)) if case == 0 else (a, b)
        ops.append(op_of(fmt=fmt, rm=rng.choice(ALL_RM), x=x, y=y, sub=1, rsh=0,
                         sign=rng.getrandbits(1)))
    await run_stream(dut, ops)
    # The candidate picked for |X| < |Y| must be the magnitude Y - X
    for op in ops:
        exp = expected(op)
        if op["fmt"] == FMT_B128:
            if op["x"] < op["y"]:
                assert not exp["cout"] and exp["hc"] == op["y"] - op["x"]
        elif from_bcd(op["x"]) < from_bcd(op["y"]):
            assert not exp["cout"] and from_bcd(exp["hc"]) == from_bcd(op["y"]) - from_bcd(op["x"])


@cocotb.test()
async def test_multiplier_input(dut):
    """Carry-save pair with carry in and sticky, both radixes, every attribute."""
    await start(dut)
    rng = seeded("test_multiplier_input", dut._log)
    ops = []
    for _ in range(1500):
        fmt = rng.choice((FMT_D64, FMT_D128, FMT_B128))
        if fmt == FMT_B128:
            msum, mcarry = rng.getrandbits(W - 1), bin_word(rng)
            exp0 = rng.randrange(-16600, -16400)
        else:
            msum, mcarry = dec_word(rng, low_zero=0), dec_word(rng)
            exp0 = QMIN_D = (-6176 if fmt == FMT_D128 else -398) + rng.randrange(-6, 30)
            del QMIN_D
        ops.append(op_of(fmt=fmt, rm=rng.choice(ALL_RM), sign=rng.getrandbits(1), mul=1,
                         msum=msum, mcarry=mcarry, mcin=rng.getrandbits(1),
                         msticky=rng.getrandbits(1), exp=exp0, pref=exp0 + rng.randrange(-3, 6),
                         x=rng.getrandbits(W), y=rng.getrandbits(W), sub=1))
    await run_stream(dut, ops)
    # Idle multiplier port: the aligned operands are used again
    await run_stream(dut, [op_of(fmt=FMT_B128, x=bin_word(rng), y=bin_word(rng), rsh=4)
                           for _ in range(20)])
