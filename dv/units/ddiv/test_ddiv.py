# ============================================================================
# test_ddiv.py : decimal divide chain testbench
# ============================================================================

import math
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, decode, encode
from rdq_model.ops import execute
from rdq_model.seeding import seeded

FORMATS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
# E4 to E8 takes four cycles, so the hand-over offset is the latency less 4.
OFFSET = {(defs.OP_DIV, defs.FMT_D64): defs.LAT_DDIV16 - 4,
          (defs.OP_DIV, defs.FMT_D128): defs.LAT_DDIV34 - 4,
          (defs.OP_SQRT, defs.FMT_D64): defs.LAT_DSQRT16 - 4,
          (defs.OP_SQRT, defs.FMT_D128): defs.LAT_DSQRT34 - 4}
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)
PIPE_TAIL = 4

# The square root streams run whole when RDQ_RANDOM_OPS is at the sweep
# length (make test-unit UNIT=ddiv RDQ_RANDOM_OPS=20000) and in proportion
# below it, so CI at 6000 runs about a third of them.
RANDOM_OPS = int(os.environ.get("RDQ_RANDOM_OPS", 6000))
FULL_OPS = 20000


def sized(full, least):
    """A count that is full at the sweep length, never below least."""
    return max(least, full * RANDOM_OPS // FULL_OPS)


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
    return dict(opcode=defs.OP_DIV, fmt=fmt_code, rm=rm, a=a, b=b, result=outcome.result,
                flags=outcome.flags, text=f"{text} fmt={fmt_code} rm={rm} a={a:#x} b={b:#x}")


def sqrt_op(fmt_code, rm, a, text="", b=0):
    """b goes to the unused second operand, which the root must ignore."""
    outcome = execute(defs.OP_SQRT, fmt_code, rm, a)
    return dict(opcode=defs.OP_SQRT, fmt=fmt_code, rm=rm, a=a, b=b, result=outcome.result,
                flags=outcome.flags, text=f"{text} SQRT fmt={fmt_code} rm={rm} a={a:#x}")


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
    write(dut, "iss_opcode_e1", op["opcode"] if op else 0)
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
    of a divide that was not cancelled, and that the residue check never
    fires, because every operation here is fault-free."""
    cancel_at = dict(cancels)
    cycle = 0
    for index, op in enumerate(ops):
        cycle += 1
        issue = cycle
        if index in cancel_at:
            op["cancel"] = issue + cancel_at[index]
        op["issue"] = issue
        cycle = issue + OFFSET[op["opcode"], op["fmt"]] + PIPE_TAIL + gap
    end = cycle + max(OFFSET.values()) + PIPE_TAIL + 4

    valid_due = {}
    e8_due = {}
    cancel_cycles = {}
    for index, op in enumerate(ops):
        offset = OFFSET[op["opcode"], op["fmt"]]
        if "cancel" in op:
            cancel_cycles[op["cancel"]] = index
            if op["cancel"] >= op["issue"] + offset:
                valid_due[op["issue"] + offset] = index
                e8_due[op["issue"] + offset + PIPE_TAIL] = index
        else:
            valid_due[op["issue"] + offset] = index
            e8_due[op["issue"] + offset + PIPE_TAIL] = index

    failures = []
    checked = 0
    timing_errors = []
    e1_at = {op["issue"] + 1: index for index, op in enumerate(ops)}
    valid_handle = PINS.handle(dut, "ddiv_valid_e4")._handle
    chk_handle = PINS.handle(dut, "ddiv_chk_e6")._handle
    alarms = []
    # Final remainder signs, so that a stream can show it took the residue
    # check through negative remainders, which wrap modulo 10^37
    neg_handle = dut.u_ddiv.ddiv_rem_neg_t2._handle
    signs = {"negative": 0, "other": 0}
    for now in range(1, end + 1):
        await FallingEdge(dut.clk)
        valid = int(valid_handle.get_signal_val_binstr(), 2)
        if valid != (now in valid_due):
            timing_errors.append(f"cycle {now}: ddiv_valid_e4={valid}, expected {int(now in valid_due)}")
        if now in valid_due:
            signs["negative" if neg_handle.get_signal_val_binstr() == "1" else "other"] += 1
        if chk_handle.get_signal_val_binstr() != "0":
            op = ops[valid_due[now - 2]]["text"] if now - 2 in valid_due else "no operation"
            alarms.append(f"cycle {now}: ddiv_chk_e6={chk_handle.get_signal_val_binstr()} ({op})")
        if now in e8_due:
            op = ops[e8_due[now]]
            got = (PINS.read(dut, "pak_data_e8"), PINS.read(dut, "pak_flags_e8"))
            checked += 1
            if PINS.read(dut, "chain_valid_e8") != 1 or got != (op["result"], op["flags"]):
                failures.append((op["text"], got, (op["result"], op["flags"])))
        # The inputs change only in an E1 or cancel cycle and the one after
        # it, and every other write would repeat the value already driven.
        if now in e1_at:
            drive(dut, ops[e1_at[now]])
        elif now - 1 in e1_at:
            drive(dut, None)
        if now in cancel_cycles or now - 1 in cancel_cycles:
            PINS.write(dut, "iss_div_cancel", 1 if now in cancel_cycles else 0)
    drive(dut, None)
    PINS.write(dut, "iss_div_cancel", 0)

    for text, got, exp in failures[:10]:
        dut._log.error("%s\n  got      data=%#x flags=%#x\n  expected data=%#x flags=%#x",
                       text, got[0], got[1], exp[0], exp[1])
    for line in timing_errors[:10] + alarms[:10]:
        dut._log.error(line)
    dut._log.info("%s: %d results checked, %d mismatches, %d timing errors, %d check alarms, "
                  "final remainders %d negative and %d not", name, checked, len(failures),
                  len(timing_errors), len(alarms), signs["negative"], signs["other"])
    assert not timing_errors, f"{len(timing_errors)} cycles with a wrong ddiv_valid_e4"
    assert not alarms, f"{len(alarms)} cycles with a residue check alarm on a fault-free run"
    assert not failures, f"{len(failures)} of {checked} results differ"
    assert checked == len(e8_due)
    return signs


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
    signs = await run_stream(dut, ops, "lzc pairs")
    assert signs["negative"] and signs["other"], "the stream needs final remainders of both signs"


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
        k = OFFSET[defs.OP_DIV, fmt_code]
        for delay in sorted({2, 3, 4, 5, k // 2, k - 2, k - 1, k, k + 1} | {rng.randrange(2, k) for _ in range(4)}):
            cancels.append((len(ops), delay))
            ops.append(div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, "full"),
                              operand(rng, fmt_code, "norm"), f"cancelled at +{delay}"))
            ops.append(div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, "full"),
                              operand(rng, fmt_code, "full"), "after cancel"))
    await run_stream(dut, ops, "cancel", cancels=cancels)


# ----------------------------------------------------------------------------
# Square root
# ----------------------------------------------------------------------------
NX = 1 << defs.FLAG_NX
NV = 1 << defs.FLAG_NV


def check_spec_case(op, value, flags):
    """The model against a result that the specification states."""
    assert (op["result"], op["flags"]) == (value, flags), \
        f"model disagrees with the specification: {op['text']} gives {op['result']:#x} " \
        f"flags {op['flags']:#x}, the specification {value:#x} flags {flags:#x}"


def root_fraction(fmt_code, coef, q):
    """Digits of the root of coef x 10^q past the last of P, as a fraction
    of one unit in the last place, to 12 places."""
    p = FORMATS[fmt_code].digits
    extra = 12
    length = len(str(coef))
    root_q = (length + q - 2 * (p + extra) + 1) // 2
    root = math.isqrt(coef * 10 ** (q - 2 * root_q))
    return (root % 10**extra) / 10**extra


def near_boundary(rng, fmt_code, target, width, tries=20000):
    """A radicand whose root lies within width units in the last place of
    target (0.5 for a midpoint, 0 for a representable number)."""
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    for _ in range(tries):
        coef = coef_digits(rng, rng.randrange(p // 2, p + 1))
        q = rng.randrange(-60, 60)
        fraction = root_fraction(fmt_code, coef, q)
        if min(abs(fraction - target), abs(fraction - target - 1), abs(fraction - target + 1)) < width:
            return coef, q
    return None


@cocotb.test()
async def test_sqrt_spec_cases(dut):
    """Zeros, infinities, negative values, NaNs and exact roots whose
    results the specification states, every attribute."""
    await start(dut)
    rng = seeded("ddiv/sqrt_spec_cases", dut._log)
    ops = []
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        fmt = FORMATS[fmt_code]
        p = fmt.digits
        big_payload = 10 ** (p - 1) - 1
        default_nan = special(fmt_code, QNAN, 0)
        cases = [
            (finite(fmt_code, 0, 0, -3), finite(fmt_code, 0, 0, -2), 0),
            (finite(fmt_code, 1, 0, 5), finite(fmt_code, 1, 0, 2), 0),
            (finite(fmt_code, 1, 0, -5), finite(fmt_code, 1, 0, -3), 0),
            (finite(fmt_code, 0, 0, fmt.qmax), finite(fmt_code, 0, 0, fmt.qmax // 2), 0),
            (finite(fmt_code, 1, 0, fmt.qmin), finite(fmt_code, 1, 0, fmt.qmin // 2), 0),
            (special(fmt_code, INF, 0), special(fmt_code, INF, 0), 0),
            (special(fmt_code, INF, 1), default_nan, NV),
            (finite(fmt_code, 1, 1, 0), default_nan, NV),
            (finite(fmt_code, 1, 1, fmt.qmin), default_nan, NV),
            (finite(fmt_code, 1, 10 ** p - 1, fmt.qmax), default_nan, NV),
            (special(fmt_code, SNAN, 1, 678), special(fmt_code, QNAN, 1, 678), NV),
            (special(fmt_code, SNAN, 0, big_payload), special(fmt_code, QNAN, 0, big_payload), NV),
            (special(fmt_code, QNAN, 1, 12345), special(fmt_code, QNAN, 1, 12345), 0),
            (special(fmt_code, QNAN, 0, big_payload), special(fmt_code, QNAN, 0, big_payload), 0),
            (finite(fmt_code, 0, 4, 0), finite(fmt_code, 0, 2, 0), 0),
            (finite(fmt_code, 0, 100, 0), finite(fmt_code, 0, 10, 0), 0),
            (finite(fmt_code, 0, 1, 2), finite(fmt_code, 0, 1, 1), 0),
            (finite(fmt_code, 0, 1, -2), finite(fmt_code, 0, 1, -1), 0),
            (finite(fmt_code, 0, 49, -2), finite(fmt_code, 0, 7, -1), 0),
            (finite(fmt_code, 0, 16, 2), finite(fmt_code, 0, 4, 1), 0),
            (finite(fmt_code, 0, 10000, -4), finite(fmt_code, 0, 100, -2), 0),
            (finite(fmt_code, 0, 10, 1), finite(fmt_code, 0, 10, 0), 0),
            (finite(fmt_code, 0, 1, fmt.qmin), finite(fmt_code, 0, 1, fmt.qmin // 2), 0),
            (finite(fmt_code, 0, 10, fmt.qmax), finite(fmt_code, 0, 10, fmt.qmax // 2), 0),
        ]
        # A non-canonical NaN and a quiet NaN with every ignored bit set
        ignored = ((1 << (fmt.bits - 7)) - 1) & ~((1 << (10 * fmt.declets)) - 1)
        noisy_nan = special(fmt_code, QNAN, 0, 5) | ignored
        for rm in ALL_RM:
            for a, value, flags in cases:
                op = sqrt_op(fmt_code, rm, a, "specified", rng.getrandbits(128))
                check_spec_case(op, value, flags)
                ops.append(op)
            snan = non_canonical(rng, fmt_code, special(fmt_code, SNAN, 1, 999))
            ops.append(sqrt_op(fmt_code, rm, snan, "non-canonical"))
            op = sqrt_op(fmt_code, rm, noisy_nan, "ignored bits")
            check_spec_case(op, special(fmt_code, QNAN, 0, 5), 0)
            ops.append(op)
        # The root of 2
        for rm in ALL_RM:
            root = math.isqrt(2 * 10 ** (2 * p - 2))
            up = rm == defs.RM_RUP or (rm in (defs.RM_RNE, defs.RM_RNA) and
                                       2 * 10 ** (2 * p - 2) - root * root > root)
            op = sqrt_op(fmt_code, rm, finite(fmt_code, 0, 2, 0), "root of 2")
            check_spec_case(op, finite(fmt_code, 0, root + up, 1 - p), NX)
            ops.append(op)
    await run_stream(dut, ops, "sqrt spec cases")


def square_ops(rng, fmt_code, count):
    """Perfect squares with the root's trailing zeros removed down to
    floor(Q/2), at odd and even exponents."""
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    ops = []
    while len(ops) < count:
        length = rng.randrange(1, (p + 1) // 2 + 1)
        root = coef_digits(rng, length)
        if rng.random() < 0.2:
            root = rng.choice((1, 2, 3, 5, 9)) * 10 ** rng.randrange(0, (p + 1) // 2)
        square = root * root
        if square >= 10 ** p:
            continue
        pad = rng.randrange(0, p - len(str(square)) + 1)
        q = rng.randrange(fmt.qmin, fmt.qmax + 1) if rng.random() < 0.3 else rng.randrange(-40, 40)
        # The radicand's exponent must make the root exact
        if (q + pad) % 2:
            q += 1 if q < fmt.qmax else -1
        ops.append(sqrt_op(fmt_code, rng.choice(ALL_RM), finite(fmt_code, 0, square * 10 ** pad, q),
                           "square", rng.getrandbits(128)))
    return ops


@cocotb.test()
async def test_sqrt_perfect_squares(dut):
    """Exact roots in both formats and every attribute, 300 of each format
    at the sweep length and 90 in CI."""
    await start(dut)
    rng = seeded("ddiv/sqrt_perfect_squares", dut._log)
    count = sized(300, 90)
    ops = square_ops(rng, defs.FMT_D64, count) + square_ops(rng, defs.FMT_D128, count)
    odd = sum(1 for op in ops if decode(FORMATS[op["fmt"]], op["a"]).exponent % 2)
    assert 0 < odd < len(ops), "perfect squares need odd and even exponents"
    assert not any(op["flags"] for op in ops), "a perfect square came out inexact"
    await run_stream(dut, ops, "perfect squares")


def boundary_ops(rng, fmt_code):
    """Roots next to a representable number and next to a midpoint, in
    every attribute."""
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    radicands = []
    for _ in range(6):
        # r^2 and its neighbours one unit in the last place away
        root = coef_digits(rng, rng.randrange(1, (p + 1) // 2 + 1))
        square = root * root
        if square + 1 >= 10 ** p:
            continue
        pad = rng.randrange(0, p - len(str(square + 1)) + 1)
        q = 2 * rng.randrange(-20, 20) - pad
        for delta in (-1, 1):
            coef = (square * 10 ** pad) + delta
            if coef > 0:
                radicands.append((coef, q, "r^2 +- 1"))
    # (r + 1/2)^2 scaled to an integer, and its neighbours
    for _ in range(3):
        half = 10 * coef_digits(rng, rng.randrange(1, p // 2)) + 5
        square = half * half
        if square + 1 >= 10 ** p:
            continue
        q = 2 * rng.randrange(-20, 20)
        for delta in (-1, 0, 1):
            radicands.append((square + delta, q, "(r + 1/2)^2 +- 1"))
    # Just below a midpoint: 10^(P-1) + 1 and 4 x 10^(P-1) + 2 at an odd exponent
    for coef in (10 ** (p - 1) + 1, 4 * 10 ** (p - 1) + 2):
        radicands.append((coef, 2 * rng.randrange(-20, 20) + 1, "below midpoint"))
    for target, label in ((0.5, "midpoint"), (0.0, "representable")):
        for _ in range(4):
            found = near_boundary(rng, fmt_code, target, 2e-4)
            if found:
                radicands.append((*found, f"near {label}"))
    ops = []
    for coef, q, label in radicands:
        for rm in ALL_RM:
            ops.append(sqrt_op(fmt_code, rm, finite(fmt_code, 0, coef, q), label, rng.getrandbits(128)))
    return ops


@cocotb.test()
async def test_sqrt_rounding(dut):
    """Inexact roots next to a rounding boundary, every attribute."""
    await start(dut)
    rng = seeded("ddiv/sqrt_rounding", dut._log)
    ops = boundary_ops(rng, defs.FMT_D64) + boundary_ops(rng, defs.FMT_D128)
    labels = {op["text"].split(" SQRT")[0] for op in ops}
    assert {"r^2 +- 1", "(r + 1/2)^2 +- 1", "below midpoint", "near midpoint",
            "near representable"} <= labels, \
        f"boundary cases missing, found {sorted(labels)}"
    await run_stream(dut, ops, "sqrt rounding")


def sqrt_range_ops(rng, fmt_code):
    """Subnormal and extreme radicands and every coefficient length."""
    fmt = FORMATS[fmt_code]
    p = fmt.digits
    ops = []
    for rm in ALL_RM:
        for coef, q in ((1, fmt.qmin), (2, fmt.qmin), (4, fmt.qmin), (9, fmt.qmin + 1),
                        (10 ** (p - 1) - 1, fmt.qmin), (10 ** p - 1, fmt.qmax),
                        (10 ** p - 1, fmt.qmax - 1), (1, fmt.qmax), (10 ** p - 1, fmt.qmin),
                        (10 ** (p - 1), fmt.qmax)):
            ops.append(sqrt_op(fmt_code, rm, finite(fmt_code, 0, coef, q), "range", rng.getrandbits(128)))
        for length in range(1, p + 1):
            q = rng.randrange(fmt.qmin, fmt.qmax + 1) if rng.random() < 0.5 else rng.randrange(-40, 40)
            ops.append(sqrt_op(fmt_code, rm, finite(fmt_code, 0, coef_digits(rng, length), q), f"length {length}",
                               rng.getrandbits(128)))
    return ops


@cocotb.test()
async def test_sqrt_range(dut):
    """The smallest and largest radicands, and every length at random exponents."""
    await start(dut)
    rng = seeded("ddiv/sqrt_range", dut._log)
    await run_stream(dut, sqrt_range_ops(rng, defs.FMT_D64) + sqrt_range_ops(rng, defs.FMT_D128), "sqrt range")


def random_sqrt_ops(rng, fmt_code, count):
    """Four in five radicands are made positive, because every negative
    one is invalid."""
    sign = 1 << (FORMATS[fmt_code].bits - 1)
    ops = []
    for _ in range(count):
        a = operand(rng, fmt_code)
        if rng.random() < 0.8:
            a &= ~sign
        ops.append(sqrt_op(fmt_code, rng.choice(ALL_RM), a, "random", rng.getrandbits(128)))
    return ops


@cocotb.test()
async def test_sqrt_random(dut):
    """Random radicands of every class and length in both formats, 800 of
    each format at the sweep length and 240 in CI."""
    await start(dut)
    rng = seeded("ddiv/sqrt_random", dut._log)
    count = sized(800, 240)
    ops = random_sqrt_ops(rng, defs.FMT_D64, count) + random_sqrt_ops(rng, defs.FMT_D128, count)
    rng.shuffle(ops)
    signs = await run_stream(dut, ops, "sqrt random")
    assert signs["negative"] and signs["other"], "the stream needs final remainders of both signs"


@cocotb.test()
async def test_sqrt_mixed(dut):
    """Divides and square roots of both formats in one stream, each issued
    as soon as the one before it is done, with cancels of both."""
    await start(dut)
    rng = seeded("ddiv/sqrt_mixed", dut._log)
    ops = []
    cancels = []
    for _ in range(160):
        fmt_code = rng.choice((defs.FMT_D64, defs.FMT_D128))
        if rng.random() < 0.5:
            op = random_sqrt_ops(rng, fmt_code, 1)[0]
        else:
            op = random_ops(rng, fmt_code, 1)[0]
        if rng.random() < 0.15:
            k = OFFSET[op["opcode"], fmt_code]
            cancels.append((len(ops), rng.choice((2, 3, rng.randrange(4, k), k - 1, k))))
            op["text"] = "cancelled " + op["text"]
        ops.append(op)
    await run_stream(dut, ops, "sqrt mixed", cancels=cancels)


CASE_TABLE = Path(__file__).resolve().parents[2] / "tests" / "cases" / "dsqrt_cases.txt"
FORMAT_NAMES = {"D64": defs.FMT_D64, "D128": defs.FMT_D128}
RM_NAMES = {"RNE": defs.RM_RNE, "RTZ": defs.RM_RTZ, "RUP": defs.RM_RUP, "RDN": defs.RM_RDN,
            "RNA": defs.RM_RNA}
FLAG_NAMES = {"NX": NX, "UF": 1 << defs.FLAG_UF, "OF": 1 << defs.FLAG_OF,
              "DZ": 1 << defs.FLAG_DZ, "NV": NV}


def read_sqrt_cases():
    """Lines of <format> <attribute> <s0> <result> <flags> <note>. A missing
    table or a line that cannot be read fails the test."""
    if not CASE_TABLE.is_file():
        raise FileNotFoundError(f"{CASE_TABLE.name} is missing, so its cases cannot run")
    cases = []
    for number, line in enumerate(CASE_TABLE.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        where = f"{CASE_TABLE.name}:{number}"
        if len(fields) < 5 or fields[0] not in FORMAT_NAMES or fields[1] not in RM_NAMES:
            raise ValueError(f"{where}: cannot read {line!r}")
        flags = 0
        if fields[4] != "-":
            for name in fields[4].split("|"):
                if name not in FLAG_NAMES:
                    raise ValueError(f"{where}: unknown flag {name}")
                flags |= FLAG_NAMES[name]
        cases.append((FORMAT_NAMES[fields[0]], RM_NAMES[fields[1]], int(fields[2], 16),
                      int(fields[3], 16), flags, f"{where} {' '.join(fields[5:])}"))
    if not cases:
        raise ValueError(f"{CASE_TABLE.name} holds no case")
    return cases


@cocotb.test()
async def test_sqrt_case_table(dut):
    """Every line of the directed square root table, whose results come from
    an integer root reference; the model must agree with the table too."""
    await start(dut)
    rng = seeded("ddiv/sqrt_case_table", dut._log)
    ops = []
    disagree = []
    for fmt_code, rm, a, result, flags, where in read_sqrt_cases():
        op = sqrt_op(fmt_code, rm, a, where, rng.getrandbits(128))
        if (op["result"], op["flags"]) != (result, flags):
            disagree.append(f"{where}: model {op['result']:#x} flags {op['flags']:#x}, "
                            f"table {result:#x} flags {flags:#x}")
        op["result"], op["flags"] = result, flags
        ops.append(op)
    assert not disagree, f"{len(disagree)} table lines differ from the model: {disagree[:5]}"
    await run_stream(dut, ops, "sqrt case table")


@cocotb.test()
async def test_sqrt_cancel(dut):
    """iss_div_cancel of a square root from the E2 cycle to the last engine
    cycle and just after, each followed by a square root or a divide that
    must come out right."""
    await start(dut)
    rng = seeded("ddiv/sqrt_cancel", dut._log)
    ops = []
    cancels = []
    for fmt_code in (defs.FMT_D64, defs.FMT_D128):
        k = OFFSET[defs.OP_SQRT, fmt_code]
        for delay in sorted({2, 3, 4, 5, k // 2, k - 2, k - 1, k, k + 1} | {rng.randrange(2, k) for _ in range(4)}):
            cancels.append((len(ops), delay))
            positive = operand(rng, fmt_code, "full") & ~(1 << (FORMATS[fmt_code].bits - 1))
            ops.append(sqrt_op(fmt_code, rng.choice(ALL_RM), positive, f"cancelled at +{delay}",
                               rng.getrandbits(128)))
            if rng.random() < 0.5:
                ops.append(sqrt_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, "full"), "after cancel"))
            else:
                ops.append(div_op(fmt_code, rng.choice(ALL_RM), operand(rng, fmt_code, "full"),
                                  operand(rng, fmt_code, "full"), "after cancel"))
    await run_stream(dut, ops, "sqrt cancel", cancels=cancels)
