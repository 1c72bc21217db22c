# ============================================================================
# bmulbench.py : stimulus, driver and checks for the multiplier chain
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model import defs
from rdq_model.ops import execute

# ----------------------------------------------------------------------------
# Encodings and offsets
# ----------------------------------------------------------------------------
FMT_B128 = defs.FMT_B128
OP_MUL = defs.OP_MUL
OP_FMA = defs.OP_FMA
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)

K_BMUL = 9
K_FMA = 12
INTERVAL = 7
BIAS = 16383
EMAX = 0x7FFE
FRAC_W = 112
WIN_LOW = 82
WIN_MASK = (1 << 144) - 1
EXP_OFFSET = 2 * BIAS + 2 * FRAC_W - WIN_LOW


def offset(opcode):
    return K_FMA if opcode == OP_FMA else K_BMUL


# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------
def word(sign, exp, frac):
    return (sign << 127) | (exp << 112) | frac


def normalized(value):
    """nsig and nexp as unpack produces them for a finite binary128 word."""
    exp = (value >> FRAC_W) & 0x7FFF
    frac = value & ((1 << FRAC_W) - 1)
    sig = ((1 << FRAC_W) if exp else 0) | frac
    exp = max(exp, 1)
    if sig == 0:
        return 0, exp - (FRAC_W + 1)
    lzc = FRAC_W + 1 - sig.bit_length()
    return sig << lzc, exp - lzc


def rand_operand(rng):
    """Every class, with weight on extremes of exponent and significand."""
    roll = rng.random()
    sign = rng.getrandbits(1)
    frac = rng.getrandbits(FRAC_W)
    if rng.random() < 0.15:
        frac = rng.choice((0, (1 << FRAC_W) - 1, 1, 1 << (FRAC_W - 1)))
    if roll < 0.05:
        return word(sign, 0, 0)
    if roll < 0.15:
        return word(sign, 0, frac >> rng.randrange(FRAC_W) or 1)
    if roll < 0.19:
        return word(sign, 0x7FFF, 0)
    if roll < 0.22:
        return word(sign, 0x7FFF, (1 << 111) | (frac >> 1))
    if roll < 0.25:
        return word(sign, 0x7FFF, (frac >> 1) or 1)
    if roll < 0.35:
        return word(sign, rng.choice((1, 2, EMAX, EMAX - 1, BIAS)), frac)
    return word(sign, rng.randrange(1, EMAX + 1), frac)


def rand_pair_near_range(rng):
    """Two normal operands whose product lies near the subnormal or overflow
    edge, so that tiny and huge results are frequent."""
    ea = rng.randrange(1, EMAX + 1)
    if rng.getrandbits(1):
        target = rng.randrange(-240, 40)
        eb = target + BIAS - ea + 1
    else:
        target = rng.randrange(-4, 4)
        eb = EMAX + target + BIAS - ea
    eb = min(max(eb, 1), EMAX)
    return (word(rng.getrandbits(1), ea, rng.getrandbits(FRAC_W)),
            word(rng.getrandbits(1), eb, rng.getrandbits(FRAC_W)))


# ----------------------------------------------------------------------------
# References
# ----------------------------------------------------------------------------
def reference(opcode, rm, a, b, c=0):
    outcome = execute(opcode, FMT_B128, rm, a, b, c)
    return outcome.result, outcome.flags


def fma_op(rm, a, b, c):
    return dict(opcode=OP_FMA, rm=rm, a=a, b=b, c=c, expect=reference(OP_FMA, rm, a, b, c),
                text=f"fma rm={rm} {a:#034x} * {b:#034x} + {c:#034x}")


def mul_op(rm, a, b):
    return dict(opcode=OP_MUL, rm=rm, a=a, b=b, expect=reference(OP_MUL, rm, a, b),
                text=f"mul rm={rm} {a:#034x} * {b:#034x}")


def window_of(a, b):
    """The exact product in the terms of the hand-over: window, sticky, exp."""
    sig_a, exp_a = normalized(a)
    sig_b, exp_b = normalized(b)
    product = sig_a * sig_b
    return (product >> WIN_LOW) & WIN_MASK, int(product & ((1 << WIN_LOW) - 1) != 0), \
        exp_a + exp_b - EXP_OFFSET


# ----------------------------------------------------------------------------
# Driver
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
IDLE = (("is_valid", 0), ("is_opcode", 0), ("is_format", FMT_B128), ("is_rm", 0),
        ("is_host", 0), ("is_src0", 0), ("is_src1", 0), ("is_src2", 0))


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    idle(dut)
    PINS.write(dut, "iss_flush", 0)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def idle(dut):
    for name, value in IDLE:
        PINS.write(dut, name, value)


def drive(dut, op):
    values = (1, op["opcode"], op.get("fmt", FMT_B128), op["rm"], op.get("host", 0), op["a"],
              op.get("b", 0), op.get("c", 0))
    for (name, _), value in zip(IDLE, values):
        PINS.write(dut, name, value)


async def run_stream(dut, ops, name, flush_at=None, on_e4=None, spacing=INTERVAL, inject=None):
    """Issues the operations spacing cycles apart and checks every hand-over
    cycle and every E8 result. flush_at maps a cycle number to a flush pulse;
    operations in flight at a flush are expected to vanish. bmul_chk_e6 must
    equal the operation's "chk" (0 unless given) two cycles after its
    hand-over and be 0 in every other cycle. inject(dut, cycle, issued) runs
    at each falling edge, with issued mapping an operation's index to its
    issue cycle."""
    flush_at = set(flush_at or ())
    issue_cycle = {}
    expect_e4 = {}
    expect_e8 = {}
    expect_chk = {}
    failures = []
    timing = []
    alarms = []
    checked = 0
    cycle = 0
    index = 0
    next_issue = 0
    horizon = len(ops) * spacing + K_FMA + 12
    while cycle < horizon:
        await FallingEdge(dut.clk)
        # Hand-over timing: the engine and the reservation agree in every cycle.
        valid_e4 = PINS.read(dut, "bmul_valid_e4")
        ctl_valid_e4 = PINS.read(dut, "ctl_valid_e4")
        want_e4 = cycle in expect_e4
        if valid_e4 != want_e4 or ctl_valid_e4 != want_e4:
            timing.append((cycle, valid_e4, ctl_valid_e4, want_e4))
        if want_e4 and on_e4 is not None:
            on_e4(dut, expect_e4[cycle], failures)
        # Residue checks: a bit only at the operation's E6 cycle
        chk = PINS.read(dut, "bmul_chk_e6")
        want_chk = expect_chk.pop(cycle, (0, None))
        if chk != want_chk[0]:
            alarms.append((cycle, chk, want_chk[0], want_chk[1]))
        if inject is not None:
            inject(dut, cycle, issue_cycle)
        if cycle in expect_e8:
            op = expect_e8.pop(cycle)
            checked += 1
            # Operations checked only at the hand-over carry no E8 result.
            if "expect" in op:
                got = (PINS.read(dut, "pak_data_e8"), PINS.read(dut, "pak_flags_e8"))
                if got != op["expect"]:
                    failures.append((op["text"], got, op["expect"]))
        idle(dut)
        flush = cycle in flush_at
        PINS.write(dut, "iss_flush", int(flush))
        if flush:
            for e4 in [e for e in expect_e4 if e > cycle]:
                expect_e8.pop(e4 + 4, None)
                del expect_e4[e4]
            for e6 in [e for e in expect_chk if e > cycle]:
                del expect_chk[e6]
        if index < len(ops) and cycle >= next_issue and not flush:
            op = ops[index]
            drive(dut, op)
            k = offset(op["opcode"])
            issue_cycle[index] = cycle
            expect_e4[cycle + k] = op
            expect_e8[cycle + k + 4] = op
            expect_chk[cycle + k + 2] = (op.get("chk", 0), op.get("text"))
            index += 1
            next_issue = cycle + spacing
        cycle += 1
    for text, got, exp in failures[:12]:
        dut._log.error("%s\n  got      %s\n  expected %s", text,
                       tuple(hex(v) for v in got), tuple(hex(v) for v in exp))
    for entry in timing[:5]:
        dut._log.error("hand-over timing at cycle %d: engine %d, reservation %d, expected %d",
                       *entry)
    for entry in alarms[:5]:
        dut._log.error("bmul_chk_e6 at cycle %d is %d, expected %d (%s)", *entry)
    dut._log.info("%s: %d results checked, %d mismatches, %d timing errors, %d check errors",
                  name, checked, len(failures), len(timing), len(alarms))
    assert not timing, f"{len(timing)} cycles with a wrong hand-over"
    assert not alarms, f"{len(alarms)} cycles with a wrong bmul_chk_e6"
    assert not failures, f"{len(failures)} of {checked} results differ"
    return checked
