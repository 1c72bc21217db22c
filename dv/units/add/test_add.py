# ============================================================================
# test_add.py : unit testbench for the compound adder
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Deposit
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
    adder_model,
    candidates,
    check_fires,
    from_bcd,
    inject_mode,
    injection,
    precorrect,
    residue,
    round_position,
    to_bcd,
)
from rdq_model.seeding import seeded

LATENCY = 2
CHK_LATENCY = 4
ALL_RM = (RNE, RTZ, RUP, RDN, RNA)

# ----------------------------------------------------------------------------
# Driver
# ----------------------------------------------------------------------------


def idle_inputs():
    return dict(
        fmt=FMT_D128, rm=RNE, x=0, y=0, sticky=0, sub=0, sign=0, exp=0, pref=0, rsh=0,
        mul=0, msum=0, mcarry=0, mcin=0, msticky=0, spec=0,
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
    dut.aln_spec_e4.value = op["spec"]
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
    dut.mul_spec_e4.value = op["spec"]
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
    ys = precorrect(fmt, y, sub) if not mul else precorrect(fmt, y, 0)
    dec = fmt != FMT_B128
    h1_cout = int(h0 == MASK) if not dec else int(from_bcd(h0) == 10**DIGITS - 1)
    out = dict(h0=h0, h1=h1, hc=hc, cout0=int(cout), cout1=int(bool(cout) or bool(h1_cout)),
               node_bad=False)
    # The reference outputs must meet the relation that the check tests
    assert not check_fires(dec, xi, ys, out), f"residue relation fails for {op}"
    return dict(
        h0=h0, h1=h1, hc=hc, cout=int(cout), cin=int(cin), mode=mode, rpos=rpos,
        lmin=int(lmin), cextra=int(bool(away_sticky and not mcin)), sub=sub,
        cout1=out["cout1"],
    )


def check(dut, op, exp, stats):
    got = dict(
        h0=int(dut.add_h0_e6.value), h1=int(dut.add_h1_e6.value), hc=int(dut.add_hc_e6.value),
        cout=int(dut.add_cout_e6.value), cin=int(dut.add_cin_e6.value),
        cout1=int(dut.add_cout1_e6.value),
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
    """Apply one operation per cycle, check each LATENCY cycles later, and
    check that the residue check stays low in every cycle."""
    stats = {"checked": 0, "quiet": 0}
    pending = []
    for op in ops + [None] * CHK_LATENCY:
        await FallingEdge(dut.clk)
        chk = dut.add_chk_e8.value
        assert chk.is_resolvable and int(chk) == 0, f"add_chk_e8 is {chk} fault-free"
        if len(pending) == CHK_LATENCY:
            chk_op, _ = pending.pop(0)
            if chk_op is not None:
                stats["quiet"] += 1
        if len(pending) >= LATENCY:
            old_op, old_exp = pending[len(pending) - LATENCY]
            if old_op is not None:
                check(dut, old_op, old_exp, stats)
        apply(dut, op if op is not None else idle_inputs())
        pending.append((op, expected(op) if op is not None else None))
    assert stats["checked"] == len(ops)
    assert stats["quiet"] == len(ops)
    dut._log.info("%d operations checked, check quiet for all", stats["checked"])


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


# ----------------------------------------------------------------------------
# Residue check
# ----------------------------------------------------------------------------


def full_operands(rng, fmt):
    if fmt == FMT_B128:
        return rng.getrandbits(W), rng.getrandbits(W)
    return to_bcd(rng.randrange(10**DIGITS)), to_bcd(rng.randrange(10**DIGITS))


@cocotb.test()
async def test_residue_wrap(dut):
    """Carries out of the field, H1 wraps, end-around carry and every
    injection with full-width operands: the check stays low."""
    await start(dut)
    rng = seeded("test_residue_wrap", dut._log)
    nines = to_bcd(10**DIGITS - 1)
    ops = []
    for fmt, top in ((FMT_B128, MASK), (FMT_D128, nines), (FMT_D64, nines)):
        one = 1
        for x, y, sub in ((top, one, 0), (top, top, 0), (top, 0, 0), (0, 0, 0), (0, 0, 1),
                          (top, top, 1), (one, top, 1), (top, one, 1), (0, top, 1)):
            for rm in ALL_RM:
                ops.append(op_of(fmt=fmt, rm=rm, x=x, y=y, sub=sub, rsh=rng.choice((0, 1, 3)),
                                 sticky=rng.getrandbits(1), sign=rng.getrandbits(1)))
        # Carry-save pair whose sum wraps, with carry in
        ops.append(op_of(fmt=fmt, rm=RTZ, mul=1, msum=top, mcarry=top, mcin=1))
        ops.append(op_of(fmt=fmt, rm=RTZ, mul=1, msum=top, mcarry=0, mcin=1))
    for _ in range(2000):
        fmt = rng.choice((FMT_D64, FMT_D128, FMT_B128))
        x, y = full_operands(rng, fmt)
        mul = int(rng.randrange(4) == 0)
        exp0 = rng.randrange(-300, 300)
        ops.append(op_of(fmt=fmt, rm=rng.choice(ALL_RM), x=x, y=y, sub=rng.getrandbits(1),
                         sticky=rng.getrandbits(1), sign=rng.getrandbits(1),
                         rsh=rng.choice((0, 1, 2, 7, 40)), exp=exp0,
                         pref=exp0 + rng.randrange(-4, 8), mul=mul, msum=y, mcarry=x,
                         mcin=rng.getrandbits(1), msticky=rng.getrandbits(1)))
    await run_stream(dut, ops)
    wraps = sum(1 for op in ops if expected(op)["cout"] or expected(op)["cout1"])
    dut._log.info("%d of %d operations carry out of the field", wraps, len(ops))
    assert wraps > 100


# Flop groups that a fault run flips, with their stage and width. The path
# is below rdq_add.
FAULT_GROUPS = (
    ("prop", "u_e4.add_prop_e5", 5, W),
    ("gen", "u_e4.add_gen_e5", 5, 3 * DIGITS),
    ("dec", "u_e4.add_dec_e5", 5, 1),
    ("pfx_gen", "u_pfx.pfx_gen_reg", 5, DIGITS),
    ("pfx_prop", "u_pfx.pfx_prop_reg", 5, DIGITS),
    ("node_gen", "u_res.res_node_gen_e5", 5, DIGITS),
    ("node_prop", "u_res.res_node_prop_e5", 5, DIGITS),
    ("pair", "u_res.res_pair_e5", 5, W),
    ("h0", "u_e5.add_h0_e6", 6, W),
    ("h1", "u_e5.add_h1_e6", 6, W),
    ("hc", "u_e5.add_hc_e6", 6, W),
    ("cout0", "u_e5.add_cout_e6", 6, 1),
    ("cout1", "u_e5.add_cout1_e6", 6, 1),
    ("pred", "u_res.res_pred_e6", 6, 4),
)


def handle_of(dut, path):
    node = dut
    for name in path.split("."):
        node = getattr(node, name)
    return node


def operands_of(op):
    """Decimal flag, X with its injection and the precorrected Y."""
    fmt = op["fmt"]
    mul = op["mul"]
    sub = 0 if mul else op["sub"]
    rpos, _ = round_position(fmt, sub, op["rsh"], op["exp"], op["pref"])
    mode = inject_mode(op["rm"], op["sign"], sub and op["rsh"] == 0)
    x = op["mcarry"] if mul else op["x"]
    y = op["msum"] if mul else op["y"]
    return fmt != FMT_B128, x | injection(fmt, mode, rpos), precorrect(fmt, y, sub)


async def run_fault(dut, op, group, path, stage, bit, neighbours):
    """Run op between two clean neighbours, flip one bit of the flop group
    in the cycle that holds op, and return add_chk_e8 in the E8 cycles of
    the three operations."""
    seen = []
    sequence = [neighbours[0], op, neighbours[1], None, None, None, None]
    for cycle, item in enumerate(sequence):
        await FallingEdge(dut.clk)
        if cycle >= CHK_LATENCY and cycle - CHK_LATENCY < 3:
            seen.append(int(dut.add_chk_e8.value))
        # op entered E4 in cycle 1, so it is held by the E5 flops in cycle 2
        if cycle == stage - 3:
            handle = handle_of(dut, path)
            handle.value = Deposit(int(handle.value) ^ (1 << bit))
        apply(dut, item if item is not None else idle_inputs())
    await FallingEdge(dut.clk)
    seen.append(int(dut.add_chk_e8.value))
    return seen[:3]


@cocotb.test()
async def test_residue_faults(dut):
    """One bit of each registered adder and check flop group flipped while
    an operation holds it: the check fires in that operation's E8 cycle
    exactly when the reference predicts it, and stays low for the
    neighbours."""
    await start(dut)
    rng = seeded("test_residue_faults", dut._log)
    for group, path, stage, width in FAULT_GROUPS:
        fired = escaped = masked = 0
        for _ in range(64):
            fmt = rng.choice((FMT_D64, FMT_D128, FMT_B128))
            x, y = full_operands(rng, fmt)
            op = op_of(fmt=fmt, rm=RTZ, x=x, y=y, sub=rng.getrandbits(1), rsh=3)
            neighbours = [op_of(fmt=fmt, rm=RTZ, x=y, y=x, rsh=3) for _ in range(2)]
            bit = rng.randrange(width)
            dec, xi, ys = operands_of(op)
            clean = adder_model(dec, xi, ys)
            faulty = adder_model(dec, xi, ys, (group, bit))
            predicted = check_fires(dec, xi, ys, faulty, (group, bit))
            changed = any(clean[k] != faulty[k] for k in ("h0", "h1", "hc", "cout0", "cout1"))
            seen = await run_fault(dut, op, group, path, stage, bit, neighbours)
            assert seen[0] == 0 and seen[2] == 0, f"{group} bit {bit}: neighbours see {seen}"
            assert seen[1] == int(predicted), (
                f"{group} bit {bit}: add_chk_e8 {seen[1]}, reference {int(predicted)} for {op}"
            )
            fired += int(predicted)
            escaped += int(changed and not predicted)
            masked += int(not changed and not predicted)
        dut._log.info("%-9s %-26s fired %2d, result changed unseen %2d, no effect %2d",
                      group, path, fired, escaped, masked)
        assert fired > 0, f"no flip of {group} fired"


@cocotb.test()
async def test_residue_carry_node(dut):
    """A registered carry node that is the only source of a carry into an
    all-ones nibble or an all-nines digit: the node compare fires."""
    await start(dut)
    cases = (
        # 0x5 + 0xA in nibble 2: all ones, and no carry leaves it
        ("binary", op_of(fmt=FMT_B128, rm=RTZ, x=0x500, y=0xA00, rsh=3)),
        # 400 + 500: digit 2 sums to nine
        ("decimal", op_of(fmt=FMT_D128, rm=RTZ, x=0x400, y=0x500, rsh=3)),
    )
    idle = op_of(fmt=FMT_B128, rm=RTZ, x=0, y=0, rsh=3)
    for name, op in cases:
        dec, xi, ys = operands_of(op)
        for group, path in (("pfx_gen", "u_pfx.pfx_gen_reg"),
                            ("node_gen", "u_res.res_node_gen_e5")):
            faulty = adder_model(dec, xi, ys, (group, 1))
            residue_only = dict(faulty, node_bad=False)
            blind = not check_fires(dec, xi, ys, residue_only)
            seen = await run_fault(dut, op, group, path, 5, 1, [idle, idle])
            dut._log.info("%s %s[1]: add_chk_e8 %s, residue alone %s", name, path, seen,
                          "blind" if blind else "sees it")
            assert seen == [0, 1, 0]
            if name == "binary" and group == "pfx_gen":
                # The residue cannot see this one: only the compare does
                assert blind
                assert faulty["h0"] != adder_model(dec, xi, ys)["h0"]
                assert residue(faulty["h0"], dec) == residue(adder_model(dec, xi, ys)["h0"], dec)


@cocotb.test()
async def test_residue_special_path(dut):
    """Decimal operations whose X holds digits where the injection goes, as
    MIN and MAX hand them over: the check stays low when the operation takes
    the special path, and otherwise fires as the bench's model predicts."""
    await start(dut)
    rng = seeded("test_residue_special_path", dut._log)
    ops = []
    for _ in range(400):
        fmt = rng.choice((FMT_D64, FMT_D128))
        x, y = full_operands(rng, fmt)
        op = idle_inputs()
        op.update(fmt=fmt, rm=rng.choice((RNE, RNA, RUP, RDN)), x=x, y=y, sub=1,
                  sign=rng.getrandbits(1), rsh=rng.randrange(1, 30), exp=rng.randrange(-50, 50),
                  pref=rng.randrange(-50, 50), spec=rng.getrandbits(1),
                  mul=int(rng.randrange(4) == 0), msum=y, mcarry=x)
        ops.append(op)
    fired = 0
    pending = []
    for op in ops + [None] * CHK_LATENCY:
        await FallingEdge(dut.clk)
        if len(pending) == CHK_LATENCY:
            want = pending.pop(0)
            got = int(dut.add_chk_e8.value)
            assert want is None or got == want, f"add_chk_e8 {got}, reference {want}"
            assert want is not None or got == 0
        apply(dut, op if op is not None else idle_inputs())
        if op is None:
            pending.append(None)
            continue
        dec, xi, ys = operands_of(op)
        fires = 0 if op["spec"] else int(check_fires(dec, xi, ys, adder_model(dec, xi, ys)))
        fired += fires
        pending.append(fires)
    dut._log.info("%d of %d operations outside the contract fire", fired, len(ops))
    assert fired > 0
