# ============================================================================
# divbench.py : cycle driver and checker for the divide engine chain
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model import defs, ops

K_BDIV = 62
LAT_BDIV = 66
EC_DELAY = 3

# Offsets of the decimal divides through the same wrapper
K_DIV = {defs.FMT_B128: K_BDIV, defs.FMT_D128: 44, defs.FMT_D64: 24}
LAT_DIV = {defs.FMT_B128: LAT_BDIV, defs.FMT_D128: 48, defs.FMT_D64: 28}
FMT_B128 = defs.FMT_B128
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)
RM_NAME = {defs.RM_RNE: "RNE", defs.RM_RTZ: "RTZ", defs.RM_RUP: "RUP", defs.RM_RDN: "RDN",
           defs.RM_RNA: "RNA"}

# ----------------------------------------------------------------------------
# Binary128 operands
# ----------------------------------------------------------------------------
SIGN = 1 << 127
EXP_SHIFT = 112
FRAC_MASK = (1 << 112) - 1
EXP_MAX = 0x7FFF
QNAN_BIT = 1 << 111


def b128(sign, exp, frac):
    return (sign << 127) | (exp << EXP_SHIFT) | (frac & FRAC_MASK)


def zero(sign=0):
    return b128(sign, 0, 0)


def inf(sign=0):
    return b128(sign, EXP_MAX, 0)


def qnan(sign=0, payload=1):
    return b128(sign, EXP_MAX, QNAN_BIT | payload)


def snan(sign=0, payload=1):
    return b128(sign, EXP_MAX, (payload & (QNAN_BIT - 1)) or 1)


def subnormal(rng, sign=None, bits=None):
    sign = rng.getrandbits(1) if sign is None else sign
    bits = rng.randrange(1, 113) if bits is None else bits
    return b128(sign, 0, rng.getrandbits(bits) | (1 << (bits - 1)))


def normal(rng, sign=None, e_lo=1, e_hi=0x7FFE):
    sign = rng.getrandbits(1) if sign is None else sign
    frac = rng.getrandbits(112)
    roll = rng.random()
    if roll < 0.05:
        frac = FRAC_MASK
    elif roll < 0.1:
        frac = 0
    elif roll < 0.15:
        frac = rng.getrandbits(8) << rng.randrange(0, 104)
    return b128(sign, rng.randrange(e_lo, e_hi + 1), frac)


def class_name(word):
    e = (word >> EXP_SHIFT) & EXP_MAX
    frac = word & FRAC_MASK
    if e == EXP_MAX:
        if frac == 0:
            return "inf"
        return "qnan" if frac & QNAN_BIT else "snan"
    if e == 0:
        return "zero" if frac == 0 else "sub"
    return "norm"


# ----------------------------------------------------------------------------
# Operations
# ----------------------------------------------------------------------------
class DivOp:
    def __init__(self, opcode, rm, a, b=0, enables=0, fmt=FMT_B128):
        self.opcode = opcode
        self.fmt = fmt
        self.rm = rm
        self.a = a
        self.b = b if opcode == defs.OP_DIV else 0
        self.enables = enables
        self.issue = None
        self.cancelled = False
        # Fault injection: the check bits due in E6, and whether the result
        # may differ from the model
        self.chk_expect = 0
        self.faulty = False

    def expected(self):
        if self.opcode == defs.OP_DIV:
            return ops.execute(defs.OP_DIV, self.fmt, self.rm, self.a, self.b)
        return ops.execute(defs.OP_SQRT, self.fmt, self.rm, self.a)

    def text(self):
        name = "DIV" if self.opcode == defs.OP_DIV else "SQRT"
        operands = f"{self.a:#034x}" + (f" / {self.b:#034x}" if self.opcode == defs.OP_DIV else "")
        return f"{name} fmt {self.fmt} {RM_NAME[self.rm]} {operands} (IS {self.issue})"


# ----------------------------------------------------------------------------
# Bench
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
IDLE = (("iss_valid_e1", 0), ("iss_opcode_e1", 0), ("iss_format_e1", FMT_B128),
        ("iss_rm_e1", 0), ("iss_src0_e1", 0), ("iss_src1_e1", 0), ("iss_valid_e4", 0),
        ("iss_opcode_e4", 0), ("iss_format_e4", 0), ("iss_rm_e4", 0))


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    idle(dut)
    PINS.write(dut, "cr_enables", 0)
    PINS.write(dut, "iss_div_cancel", 0)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def idle(dut, values=None):
    """Drive the idle values, with values (name to value) over them."""
    for name, value in IDLE:
        if values is not None:
            value = values.get(name, value)
        PINS.write(dut, name, value)


class Timeline:
    """Operations placed on IS cycles, with cancel pulses, run cycle by cycle.

    The E1 inputs of an operation in IS in cycle t are driven in t + 1. The
    bench stands in for the issue unit at E4: it drives the control line in
    t + K_BDIV, the cycle the engine must present its result."""

    def __init__(self, ec_check=None):
        self.ops = []
        self.cancels = set()
        self.ec_check = ec_check
        self.hooks = {}
        self.end = 0
        self.alarms = 0
        # Final remainder signs at the hand-over, by divider, so that a
        # stream can show it took the residue checks through negative
        # remainders
        self.signs = {"decimal": [0, 0], "binary": [0, 0]}

    def hook(self, cycle, action):
        """action(dut) runs at the falling edge of cycle, after the outputs
        of that cycle are read."""
        self.hooks.setdefault(cycle, []).append(action)

    def add(self, op, issue):
        op.issue = issue
        self.ops.append(op)
        self.end = max(self.end, issue + LAT_DIV[op.fmt] + 2)

    def cancel(self, cycle):
        self.cancels.add(cycle)
        self.end = max(self.end, cycle + LAT_BDIV + 2)

    def resolve_cancels(self):
        # A cancel in cycle c drops every divide whose E2 is at or before c
        # and whose result has not reached E4, that is IS in [c - 61, c - 2].
        for op in self.ops:
            op.cancelled = any(op.issue + 2 <= c <= op.issue + K_DIV[op.fmt] - 1
                               for c in self.cancels)

    async def run(self, dut, name):
        self.resolve_cancels()
        by_e1 = {op.issue + 1: op for op in self.ops}
        by_ec = {op.issue + EC_DELAY: op for op in self.ops
                 if not any(op.issue + 2 == c for c in self.cancels)}
        by_e4 = {op.issue + K_DIV[op.fmt]: op for op in self.ops if not op.cancelled}
        by_e8 = {op.issue + LAT_DIV[op.fmt]: op for op in self.ops if not op.cancelled}
        # The residue checks report in E6, two cycles after the hand-over
        by_e6 = {cycle + 2: op for cycle, op in by_e4.items()}
        failures = []
        checked = 0
        ec_checked = 0
        for cycle in range(self.end):
            await FallingEdge(dut.clk)

            # Outputs of this cycle
            valid = PINS.read(dut, "div_valid_e4")
            if valid != int(cycle in by_e4):
                failures.append(f"cycle {cycle}: div_valid_e4 {valid}, expected "
                                f"{int(cycle in by_e4)}"
                                + (f" for {by_e4[cycle].text()}" if cycle in by_e4 else ""))
            ec_valid = PINS.read(dut, "div_ec_valid")
            if ec_valid != int(cycle in by_ec):
                failures.append(f"cycle {cycle}: div_ec_valid {ec_valid}, expected "
                                f"{int(cycle in by_ec)}")
            elif cycle in by_ec and self.ec_check is not None:
                ec_checked += 1
                op = by_ec[cycle]
                want = self.ec_check(op)
                got = PINS.read(dut, "div_ec_ok")
                if got != want:
                    failures.append(f"{op.text()} enables {op.enables:05b}: div_ec_ok {got}, "
                                    f"expected {want}")
            if cycle in by_e4:
                if by_e4[cycle].fmt == FMT_B128:
                    neg = dut.u_div.u_bdiv.bdiv_rem_neg._handle.get_signal_val_binstr()
                    self.signs["binary"][int(neg == "1")] += 1
                else:
                    neg = dut.u_div.u_ddiv.ddiv_rem_neg_t2._handle.get_signal_val_binstr()
                    self.signs["decimal"][int(neg == "1")] += 1
            chk = PINS.read(dut, "div_chk_e6")
            want_chk = by_e6[cycle].chk_expect if cycle in by_e6 else 0
            self.alarms += int(chk != 0)
            if chk != want_chk:
                failures.append(f"cycle {cycle}: div_chk_e6 {chk:02b}, expected {want_chk:02b}"
                                + (f" for {by_e6[cycle].text()}" if cycle in by_e6 else ""))
            if cycle in by_e8:
                op = by_e8[cycle]
                checked += 1
                outcome = op.expected()
                got_valid = PINS.read(dut, "chain_valid_e8")
                data = PINS.read(dut, "pak_data_e8")
                flags = PINS.read(dut, "pak_flags_e8")
                wrong = (got_valid, data, flags) != (1, outcome.result, outcome.flags)
                if wrong and not op.faulty:
                    failures.append(f"{op.text()}\n  got      {data:#034x} flags {flags:05b}"
                                    f"\n  expected {outcome.result:#034x} flags "
                                    f"{outcome.flags:05b}")

            for action in self.hooks.get(cycle, ()):
                action(dut)

            # Inputs of this cycle
            values = {}
            if cycle in by_e1:
                op = by_e1[cycle]
                values.update(iss_valid_e1=1, iss_opcode_e1=op.opcode, iss_format_e1=op.fmt,
                              iss_rm_e1=op.rm, iss_src0_e1=op.a, iss_src1_e1=op.b)
                PINS.write(dut, "cr_enables", op.enables)
            if cycle in by_e4:
                op = by_e4[cycle]
                values.update(iss_valid_e4=1, iss_opcode_e4=op.opcode, iss_format_e4=op.fmt,
                              iss_rm_e4=op.rm)
            idle(dut, values)
            PINS.write(dut, "iss_div_cancel", int(cycle in self.cancels))

        for text in failures[:12]:
            dut._log.error("%s", text)
        dut._log.info("%s: %d results checked, %d early-commit decisions checked, "
                      "%d mismatches, %d check reports, final remainders %s (other, negative)",
                      name, checked, ec_checked, len(failures), self.alarms, self.signs)
        assert checked == len(by_e8)
        assert not failures, f"{len(failures)} mismatches in {name}"
        return checked


def back_to_back(ops_list, rng, first=0, gap_max=3):
    """Places operations one engine occupancy apart, plus a random gap."""
    timeline = Timeline()
    issue = first
    for op in ops_list:
        timeline.add(op, issue)
        issue += LAT_DIV[op.fmt] + rng.randrange(0, gap_max + 1)
    return timeline
