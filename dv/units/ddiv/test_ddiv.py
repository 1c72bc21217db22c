# ============================================================================
# test_ddiv.py : decimal divide chain testbench
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, encode
from rdq_model.ops import execute
from rdq_model.seeding import seeded

FORMATS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
OFFSET = {defs.FMT_D64: 24, defs.FMT_D128: 44}
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)
PIPE_TAIL = 4


# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------


def finite(fmt_code, sign, coef, q):
    fmt = FORMATS[fmt_code]
    q = max(fmt.qmin, min(fmt.qmax, q))
    return encode(fmt, DecRecord(FINITE, sign, coef, q))


def special(fmt_code, kind, sign, payload=0):
    return encode(FORMATS[fmt_code], DecRecord(kind, sign, payload=payload))


def non_canonical(rng, fmt_code, word):
    """Replace one trailing declet with one of the 24 non-canonical ones."""
    fmt = FORMATS[fmt_code]
    declet = (rng.randrange(1, 4) << 8) | (rng.getrandbits(1) << 7) | (0b11 << 5) | \
        (rng.getrandbits(1) << 4) | (0b111 << 1) | rng.getrandbits(1)
    slot = rng.randrange(fmt.declets)
    return (word & ~(0x3FF << (10 * slot))) | (declet << (10 * slot))


def coef_digits(rng, digits):
    if digits == 0:
        return 0
    return rng.randrange(10 ** (digits - 1), 10 ** digits)


KINDS = ("zero", "sub", "norm", "full", "inf", "qnan", "snan", "raw", "noncanon")


def operand(rng, fmt_code, kind=None):
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    kind = kind or rng.choices(KINDS, weights=(1, 2, 10, 6, 1, 1, 1, 2, 2))[0]
    sign = rng.getrandbits(1)
    if kind == "zero":
        return finite(fmt_code, sign, 0, rng.randrange(fmt.qmin, fmt.qmax + 1))
    if kind == "sub":
        return finite(fmt_code, sign, coef_digits(rng, rng.randrange(1, p)), fmt.qmin + rng.randrange(3))
    if kind == "norm":
        return finite(fmt_code, sign, coef_digits(rng, rng.randrange(1, p + 1)),
                      rng.randrange(fmt.qmin, fmt.qmax + 1))
    if kind == "full":
        return finite(fmt_code, sign, coef_digits(rng, p), rng.randrange(fmt.qmin, fmt.qmax + 1))
    if kind == "inf":
        return special(fmt_code, INF, sign)
    if kind in ("qnan", "snan"):
        payload = rng.choice((0, rng.randrange(10 ** (p - 1))))
        return special(fmt_code, QNAN if kind == "qnan" else SNAN, sign, payload)
    if kind == "raw":
        return rng.getrandbits(fmt.bits)
    return non_canonical(rng, fmt_code, operand(rng, fmt_code, rng.choice(("norm", "full", "qnan"))))


def div_op(fmt_code, rm, a, b, text=""):
    outcome = execute(defs.OP_DIV, fmt_code, rm, a, b)
    return dict(fmt=fmt_code, rm=rm, a=a, b=b, result=outcome.result, flags=outcome.flags,
                text=f"{text} fmt={fmt_code} rm={rm} a={a:#x} b={b:#x}")


# ----------------------------------------------------------------------------
# Driver and checker
# ----------------------------------------------------------------------------


class Inputs:
    """Writes an input only when its value changes, and reads outputs from
    their simulator handles, because the handle layer otherwise costs more
    than the rest of the bench. Every write to these inputs goes through
    the one instance below."""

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


def drive(dut, op):
    write = PINS.write
    write(dut, "iss_valid_e1", 1 if op else 0)
    write(dut, "iss_opcode_e1", defs.OP_DIV if op else 0)
    write(dut, "iss_format_e1", op["fmt"] if op else 0)
    write(dut, "iss_rm_e1", op["rm"] if op else 0)
    write(dut, "data0_e1", op["a"] if op else 0)
    write(dut, "data1_e1", op["b"] if op else 0)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    drive(dut, None)
    PINS.write(dut, "iss_div_cancel", 0)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_stream(dut, ops, name, gap=0, cancels=()):
    """Each divide is in E1 at its own cycle, the next one a full latency
    later. cancels holds (index, delay): iss_div_cancel is pulsed delay
    cycles after that divide's IS cycle, and its result must never appear.
    Every cycle checks that ddiv_valid_e4 is high exactly k cycles after IS
    of a divide that was not cancelled."""
    cancel_at = dict(cancels)
    cycle = 0
    for index, op in enumerate(ops):
        cycle += 1
        issue = cycle
        if index in cancel_at:
            op["cancel"] = issue + cancel_at[index]
        op["issue"] = issue
        cycle = issue + OFFSET[op["fmt"]] + PIPE_TAIL + gap
    end = cycle + OFFSET[defs.FMT_D128] + PIPE_TAIL + 4

    valid_due = {}
    e8_due = {}
    cancel_cycles = {}
    for index, op in enumerate(ops):
        if "cancel" in op:
            cancel_cycles[op["cancel"]] = index
            if op["cancel"] >= op["issue"] + OFFSET[op["fmt"]]:
                valid_due[op["issue"] + OFFSET[op["fmt"]]] = index
                e8_due[op["issue"] + OFFSET[op["fmt"]] + PIPE_TAIL] = index
        else:
            valid_due[op["issue"] + OFFSET[op["fmt"]]] = index
            e8_due[op["issue"] + OFFSET[op["fmt"]] + PIPE_TAIL] = index

    failures = []
    checked = 0
    timing_errors = []
    e1_at = {op["issue"] + 1: index for index, op in enumerate(ops)}
    for now in range(1, end + 1):
        await FallingEdge(dut.clk)
        valid = PINS.read(dut, "ddiv_valid_e4")
        if valid != (now in valid_due):
            timing_errors.append(f"cycle {now}: ddiv_valid_e4={valid}, expected {int(now in valid_due)}")
        if now in e8_due:
            op = ops[e8_due[now]]
            got = (PINS.read(dut, "pak_data_e8"), PINS.read(dut, "pak_flags_e8"))
            checked += 1
            if PINS.read(dut, "chain_valid_e8") != 1 or got != (op["result"], op["flags"]):
                failures.append((op["text"], got, (op["result"], op["flags"])))
        drive(dut, ops[e1_at[now]] if now in e1_at else None)
        PINS.write(dut, "iss_div_cancel", 1 if now in cancel_cycles else 0)
    drive(dut, None)
    PINS.write(dut, "iss_div_cancel", 0)

    for text, got, exp in failures[:10]:
        dut._log.error("%s\n  got      data=%#x flags=%#x\n  expected data=%#x flags=%#x",
                       text, got[0], got[1], exp[0], exp[1])
    for line in timing_errors[:10]:
        dut._log.error(line)
    dut._log.info("%s: %d results checked, %d mismatches, %d timing errors", name, checked,
                  len(failures), len(timing_errors))
    assert not timing_errors, f"{len(timing_errors)} cycles with a wrong ddiv_valid_e4"
    assert not failures, f"{len(failures)} of {checked} results differ"
    assert checked == len(e8_due)
    return checked


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


def random_ops(rng, fmt_code, count):
    return [div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code), operand(rng, fmt_code), "random")
            for _ in range(count)]


@cocotb.test()
async def test_ddiv_random_d128(dut):
    await start(dut)
    rng = seeded("ddiv/random_d128", dut._log)
    await run_stream(dut, random_ops(rng, defs.FMT_D128, 300), "random d128")


@cocotb.test()
async def test_ddiv_random_d64(dut):
    await start(dut)
    rng = seeded("ddiv/random_d64", dut._log)
    await run_stream(dut, random_ops(rng, defs.FMT_D64, 300), "random d64")


@cocotb.test()
async def test_ddiv_class_pairs(dut):
    """Every pair of operand classes in both formats, every attribute in turn."""
    await start(dut)
    rng = seeded("ddiv/class_pairs", dut._log)
    ops = []
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        for kind_a in KINDS:
            for kind_b in KINDS:
                for _ in range(2):
                    ops.append(div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, kind_a),
                                      operand(rng, fmt_code, kind_b), f"{kind_a}/{kind_b}"))
    await run_stream(dut, ops, "class pairs")


@cocotb.test()
async def test_ddiv_special_results(dut):
    """Divide by zero, 0/0, inf/inf, NaN order and payloads, zero quotients."""
    await start(dut)
    ops = []
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        fmt = FORMATS[fmt_code]
        big_payload = 10 ** (fmt.digits - 1) - 1
        one = finite(fmt_code, 0, 1, 0)
        values = {
            "+0": finite(fmt_code, 0, 0, 5), "-0": finite(fmt_code, 1, 0, -7),
            "+0max": finite(fmt_code, 0, 0, fmt.qmax), "-0min": finite(fmt_code, 1, 0, fmt.qmin),
            "+1": one, "-7": finite(fmt_code, 1, 7, -3),
            "+inf": special(fmt_code, INF, 0), "-inf": special(fmt_code, INF, 1),
            "qnan": special(fmt_code, QNAN, 1, 12345), "qnan2": special(fmt_code, QNAN, 0, big_payload),
            "snan": special(fmt_code, SNAN, 0, 678), "snan2": special(fmt_code, SNAN, 1, big_payload),
        }
        for rm in ALL_RM:
            for name_a, a in values.items():
                for name_b, b in values.items():
                    ops.append(div_op(fmt_code, rm, a, b, f"{name_a}/{name_b}"))
    await run_stream(dut, ops, "special results")


def exact_ops(rng, fmt_code, count):
    """Exact quotients with trailing zeros, the preferred exponent above,
    at and below the exponent of the exact quotient."""
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    ops = []
    while len(ops) < count:
        divisor = coef_digits(rng, rng.randrange(1, p + 1))
        quotient = coef_digits(rng, rng.randrange(1, p + 1)) * 10 ** rng.randrange(0, 6)
        if rng.random() < 0.3:
            divisor = rng.choice((2, 4, 5, 8, 16, 25, 125, 3125, 2 ** 20)) * 10 ** rng.randrange(0, 4)
            quotient = coef_digits(rng, rng.randrange(1, 8))
        dividend = divisor * quotient
        if dividend >= 10 ** p or divisor >= 10 ** p:
            continue
        qb = rng.randrange(-40, 40)
        qa = qb + rng.randrange(-40, 40)
        ops.append(div_op(fmt_code, rng.choice(ALL_RM), finite(fmt_code, rng.getrandbits(1), dividend, qa),
                          finite(fmt_code, rng.getrandbits(1), divisor, qb), "exact"))
    return ops


@cocotb.test()
async def test_ddiv_exact(dut):
    await start(dut)
    rng = seeded("ddiv/exact", dut._log)
    ops = exact_ops(rng, defs.FMT_D128, 150) + exact_ops(rng, defs.FMT_D64, 150)
    # Inexact quotients with short operands and the preferred exponent far away
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        for a, b in ((1, 3), (2, 3), (10, 3), (1, 7), (22, 7), (1, 9999), (999, 1000001)):
            for qa, qb in ((0, 0), (20, -20), (-20, 20)):
                ops.append(div_op(fmt_code, rng.choice(ALL_RM), finite(fmt_code, 0, a, qa),
                                  finite(fmt_code, 0, b, qb), "short"))
    await run_stream(dut, ops, "exact")


@cocotb.test()
async def test_ddiv_lzc_pairs(dut):
    """Every pair of leading-zero counts 0 to P - 1 in both operands."""
    await start(dut)
    rng = seeded("ddiv/lzc_pairs", dut._log)
    ops = []
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        p = FORMATS[fmt_code].digits
        for lzc_a in range(p):
            for lzc_b in range(p):
                a = finite(fmt_code, rng.getrandbits(1), coef_digits(rng, p - lzc_a), rng.randrange(-60, 60))
                b = finite(fmt_code, rng.getrandbits(1), coef_digits(rng, p - lzc_b), rng.randrange(-60, 60))
                ops.append(div_op(fmt_code, rng.choice(ALL_RM), a, b, f"lzc {lzc_a}/{lzc_b}"))
    await run_stream(dut, ops, "lzc pairs")


def limit_ops(rng, fmt_code):
    """Quotients around the overflow threshold, the subnormal range, the
    window edge of tiny quotients and the fold-down of exact results."""
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    emax = fmt.emax
    emin = fmt.emin
    ops = []
    for rm in ALL_RM:
        for _ in range(6):
            # e(a) - e(b) around emax
            da = rng.randrange(1, p + 1)
            db = rng.randrange(1, p + 1)
            target = emax + rng.randrange(-2, 3)
            qb = rng.randrange(fmt.qmin, 0)
            eb = qb + db - 1
            qa = target + eb - (da - 1)
            a = finite(fmt_code, rng.getrandbits(1), coef_digits(rng, da), qa)
            b = finite(fmt_code, rng.getrandbits(1), coef_digits(rng, db), qb)
            ops.append(div_op(fmt_code, rm, a, b, "overflow edge"))
            # e(a) - e(b) from emin down past the last subnormal digit
            target = emin - rng.randrange(0, p + 6)
            qb = rng.randrange(0, fmt.qmax - p)
            eb = qb + db - 1
            qa = target + eb - (da - 1)
            a = finite(fmt_code, rng.getrandbits(1), coef_digits(rng, da), qa)
            b = finite(fmt_code, rng.getrandbits(1), coef_digits(rng, db), qb)
            ops.append(div_op(fmt_code, rm, a, b, "underflow edge"))
        # Largest over smallest, smallest over largest
        big = finite(fmt_code, 0, 10 ** p - 1, fmt.qmax)
        tiny = finite(fmt_code, 1, 1, fmt.qmin)
        ops.append(div_op(fmt_code, rm, big, tiny, "max/min"))
        ops.append(div_op(fmt_code, rm, tiny, big, "min/max"))
        ops.append(div_op(fmt_code, rm, tiny, finite(fmt_code, 0, 2, 0), "min/2"))
        ops.append(div_op(fmt_code, rm, tiny, finite(fmt_code, 0, 3, -1), "min/0.3"))
        # Halfway quotients at the last subnormal digit
        ops.append(div_op(fmt_code, rm, finite(fmt_code, 1, 15, fmt.qmin), finite(fmt_code, 0, 2, 0), "tie 7.5"))
        ops.append(div_op(fmt_code, rm, finite(fmt_code, 0, 5, fmt.qmin), finite(fmt_code, 0, 2, 0), "tie 2.5"))
        ops.append(div_op(fmt_code, rm, finite(fmt_code, 0, 3, fmt.qmin), finite(fmt_code, 0, 2, 0), "tie 1.5"))
        ops.append(div_op(fmt_code, rm, finite(fmt_code, 0, 3, fmt.qmin), finite(fmt_code, 0, 20, 0), "tie 0.15"))
        # Exact quotient above qmax that folds down, and one that cannot
        ops.append(div_op(fmt_code, rm, finite(fmt_code, 0, 9, fmt.qmax), finite(fmt_code, 0, 1, -3), "fold"))
        ops.append(div_op(fmt_code, rm, finite(fmt_code, 0, 10 ** p - 1, fmt.qmax),
                          finite(fmt_code, 0, 1, -1), "no fold"))
        # The quotient's leading digit just above and at the window top
        for shift in range(p - 2, p + 6):
            a = finite(fmt_code, 0, coef_digits(rng, p), fmt.qmin + rng.randrange(0, 3))
            b = finite(fmt_code, 0, coef_digits(rng, p), shift)
            ops.append(div_op(fmt_code, rm, a, b, f"window edge {shift}"))
    return ops


@cocotb.test()
async def test_ddiv_limits(dut):
    await start(dut)
    rng = seeded("ddiv/limits", dut._log)
    await run_stream(dut, limit_ops(rng, defs.FMT_D64) + limit_ops(rng, defs.FMT_D128), "limits")


@cocotb.test()
async def test_ddiv_cancel(dut):
    """iss_div_cancel from the E2 cycle to the last engine cycle and just
    after, each followed by a new divide that must come out right."""
    await start(dut)
    rng = seeded("ddiv/cancel", dut._log)
    ops = []
    cancels = []
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        k = OFFSET[fmt_code]
        for delay in sorted({2, 3, 4, 5, k // 2, k - 2, k - 1, k, k + 1} | {rng.randrange(2, k) for _ in range(4)}):
            cancels.append((len(ops), delay))
            ops.append(div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, "full"),
                              operand(rng, fmt_code, "norm"), f"cancelled at +{delay}"))
            ops.append(div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, "full"),
                              operand(rng, fmt_code, "full"), "after cancel"))
    await run_stream(dut, ops, "cancel", cancels=cancels)
