# ============================================================================
# xcvbench.py : driver and checks for the radix conversions
# ============================================================================

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from rdq_model import binfmt, defs
from rdq_model.decfmt import DEC32, DEC64, DEC128, FINITE, INF, QNAN, decode
from rdq_model.ops import execute

# The chain harness and its driver belong to the multiplier bench
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "bmul"))

from bmulbench import ALL_RM, PINS, drive, fma_op, idle, mul_op, rand_operand, start  # noqa: E402

__all__ = ["ALL_RM", "fma_op", "mul_op", "rand_operand", "start"]

# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------
TO_DECIMAL = {defs.OP_CVTD32: defs.FMT_D32, defs.OP_CVTD64: defs.FMT_D64,
              defs.OP_CVTD128: defs.FMT_D128}
TO_BINARY = {defs.OP_CVTB64: defs.FMT_B64, defs.OP_CVTB128: defs.FMT_B128}
DESTINATION = {**TO_DECIMAL, **TO_BINARY}
CONVERT_TO = {fmt: opcode for opcode, fmt in DESTINATION.items()}
BINARY_SOURCES = (defs.FMT_B64, defs.FMT_B128)
DECIMAL_SOURCES = (defs.FMT_D32, defs.FMT_D64, defs.FMT_D128)
PAIRS = [(opcode, fmt) for opcode in TO_DECIMAL for fmt in BINARY_SOURCES] + \
        [(opcode, fmt) for opcode in TO_BINARY for fmt in DECIMAL_SOURCES]

DECIMAL = {defs.FMT_D32: DEC32, defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
BINARY = {defs.FMT_B64: binfmt.BIN64, defs.FMT_B128: binfmt.BIN128}
WIDTH = {defs.FMT_D32: 32, defs.FMT_D64: 64, defs.FMT_D128: 128, defs.FMT_B64: 64,
         defs.FMT_B128: 128}

OPCODE_NAMES = {defs.OP_CVTD32: "CVTD32", defs.OP_CVTD64: "CVTD64", defs.OP_CVTD128: "CVTD128",
                defs.OP_CVTB64: "CVTB64", defs.OP_CVTB128: "CVTB128", defs.OP_MUL: "MUL",
                defs.OP_FMA: "FMA"}
FORMAT_NAMES = {defs.FMT_D32: "D32", defs.FMT_D64: "D64", defs.FMT_D128: "D128",
                defs.FMT_B64: "B64", defs.FMT_B128: "B128"}
RM_NAMES = {defs.RM_RNE: "RNE", defs.RM_RTZ: "RTZ", defs.RM_RUP: "RUP", defs.RM_RDN: "RDN",
            defs.RM_RNA: "RNA"}
FLAG_NAMES = ((defs.NV, "NV"), (defs.DZ, "DZ"), (defs.OF, "OF"), (defs.UF, "UF"),
              (defs.NX, "NX"))

# Latency, and the cycles the multiplier stays held after IS
LATENCY = {**{opcode: defs.LAT_CVBD for opcode in TO_DECIMAL},
           **{opcode: defs.LAT_CVDB for opcode in TO_BINARY},
           defs.OP_MUL: defs.LAT_BMUL, defs.OP_FMA: defs.LAT_FMA}
HOLD = {opcode: LATENCY[opcode] - 4 for opcode in DESTINATION}
HOLD.update({defs.OP_MUL: defs.II_BMUL, defs.OP_FMA: defs.II_BMUL})

MONITORED = ("bmul_valid_e4", "ctl_valid_e4", "ctl_valid_e8")
# Bench cycle of an operation's E2 (take) cycle after its IS drive
TAKE = 2
RESULT_LINES = 20
TIMING_LINES = 10


# ----------------------------------------------------------------------------
# Text
# ----------------------------------------------------------------------------
def flag_text(flags):
    names = [name for bit, name in FLAG_NAMES if flags & bit]
    return "|".join(names) if names else "none"


def value_text(fmt, word):
    """Short reading of an encoding: sign, coefficient and exponent for
    decimal, a hexadecimal significand and power of two for binary."""
    if fmt in DECIMAL:
        record = decode(DECIMAL[fmt], word)
        sign = "-" if record.sign else "+"
        if record.kind == FINITE:
            return f"{sign}{record.coefficient}E{record.exponent:+d}"
        if record.kind == INF:
            return f"{sign}Inf"
        return f"{sign}{'qNaN' if record.kind == QNAN else 'sNaN'}{record.payload or ''}"
    spec = BINARY[fmt]
    sign, exponent, fraction = binfmt.fields(spec, word)
    sign = "-" if sign else "+"
    if exponent == spec.exponent_max:
        if fraction == 0:
            return f"{sign}Inf"
        return f"{sign}{'qNaN' if fraction & spec.quiet_bit else 'sNaN'}"
    digits = (spec.fraction_bits + 3) // 4
    fraction <<= 4 * digits - spec.fraction_bits
    lead = 1 if exponent else 0
    power = max(exponent, 1) - spec.bias
    return f"{sign}0x{lead}.{fraction:0{digits}x}p{power:+d}"


def word_text(fmt, word):
    return f"{word:#0{WIDTH[fmt] // 4 + 2}x} ({value_text(fmt, word)})"


def op_label(op):
    if op["opcode"] not in DESTINATION:
        return op["text"]
    label = (f"{OPCODE_NAMES[op['opcode']]} {FORMAT_NAMES[op['fmt']]} "
             f"{RM_NAMES[op['rm']]} src {word_text(op['fmt'], op['a'])}")
    upper = op.get("src", op["a"]) >> WIDTH[op["fmt"]]
    return f"{label} with {upper:#x} above it" if upper else label


# ----------------------------------------------------------------------------
# Operations
# ----------------------------------------------------------------------------
def convert_op(opcode, fmt, rm, word, upper=0):
    """A conversion with its model result. upper fills the register bits
    above a 32 or 64-bit source, which a read ignores."""
    width = WIDTH[fmt]
    word &= (1 << width) - 1
    if width < 128:
        word |= (upper << width) & ((1 << 128) - 1)
    outcome = execute(opcode, fmt, rm, word)
    return dict(opcode=opcode, fmt=fmt, rm=rm, a=word & ((1 << width) - 1), src=word,
                expect=(outcome.result, outcome.flags))


def to_format(target, fmt, rm, word, upper=0):
    return convert_op(CONVERT_TO[target], fmt, rm, word, upper)


def result_format(op):
    return DESTINATION.get(op["opcode"], defs.FMT_B128)


# ----------------------------------------------------------------------------
# Sampling
# ----------------------------------------------------------------------------
def sample(dut, name):
    """Integer value of an output, None while any bit is X or Z."""
    bits = PINS.handle(dut, name)._handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        return None


class PulseLog:
    """Cycles in which a one-bit output is high, taken from its edges so that
    the bench does not wake up in every cycle. A change after the falling
    edge of cycle c - 1 is first sampled in cycle c, as in the multiplier
    bench, which samples every output at the falling edge."""

    def __init__(self, dut, name, origin, period):
        self.signal = getattr(dut, name)
        self.origin = origin
        self.period = period
        self.cycles = set()

    def cycle_now(self):
        return int((get_sim_time("step") - self.origin) // self.period) + 1

    async def watch(self):
        while True:
            if sample_handle(self.signal) != 1:
                await RisingEdge(self.signal)
            first = self.cycle_now()
            await FallingEdge(self.signal)
            self.cycles.update(range(first, self.cycle_now()))


class CheckLog:
    """Cycles in which bmul_chk_e6 is not zero, with its value, taken from
    its changes in the way PulseLog takes its edges."""

    def __init__(self, dut, origin, period):
        self.signal = dut.bmul_chk_e6
        self.origin = origin
        self.period = period
        self.cycles = {}

    def cycle_now(self):
        return int((get_sim_time("step") - self.origin) // self.period) + 1

    async def watch(self):
        value = sample_handle(self.signal)
        first = self.cycle_now()
        while True:
            await self.signal.value_change
            now = self.cycle_now()
            if value != 0:
                for cycle in range(first, now):
                    self.cycles[cycle] = value
            value = sample_handle(self.signal)
            first = now


def flip(dut, path, bit):
    handle = dut
    for part in path.split("."):
        handle = getattr(handle, part)
    handle.value = int(handle.value) ^ (1 << bit)


def sample_handle(signal):
    bits = signal._handle.get_signal_val_binstr()
    return int(bits, 2) if set(bits) <= {"0", "1"} else None


# ----------------------------------------------------------------------------
# Stream
# ----------------------------------------------------------------------------
def schedule(ops, first=2):
    """IS cycles at the smallest legal spacing, the multiplier being held by
    each operation for HOLD cycles."""
    cycles = []
    cycle = first
    for op in ops:
        cycles.append(cycle)
        cycle += HOLD[op["opcode"]]
    handover = [cycle + LATENCY[op["opcode"]] - 4 for cycle, op in zip(cycles, ops)]
    assert len(set(handover)) == len(handover), "two operations meet at E4"
    return cycles


async def run_conversions(dut, ops, name):
    """Issues the operations one multiplier hold apart and checks the packed
    result and flags at IS + latency, and that the multiplier's E4 valid and
    the harness control reach E4 and E8 in exactly the cycles of the class
    latency. Every mismatch is logged as one line."""
    issue = schedule(ops)
    events = {}
    for cycle, op in zip(issue, ops):
        events.setdefault(cycle, []).append(("issue", op))
        events.setdefault(cycle + 1, []).append(("idle", None))
        # A flipped operation is judged by its check bit alone
        if "flip" in op:
            offset = op["flip"][2]
            events.setdefault(cycle + TAKE, []).append(("take", op))
            events.setdefault(cycle + TAKE + offset, []).append(("flip", op))
        done = "wait" if "flip" in op else "check"
        events.setdefault(cycle + LATENCY[op["opcode"]], []).append((done, op))
        if "probe" in op:
            events.setdefault(cycle + TAKE + op["probe"][0], []).append(("probe", op))

    # Cycle 0 is the falling edge at which the stream starts
    await FallingEdge(dut.clk)
    origin = get_sim_time("step")
    await FallingEdge(dut.clk)
    period = get_sim_time("step") - origin
    logs = {signal: PulseLog(dut, signal, origin, period) for signal in MONITORED}
    watchers = [cocotb.start_soon(log.watch()) for log in logs.values()]
    checks = CheckLog(dut, origin, period)
    watchers.append(cocotb.start_soon(checks.watch()))

    failures = []
    cycle = 1
    for when in sorted(events):
        await ClockCycles(dut.clk, when - cycle, rising=False)
        cycle = when
        actions = events[when]
        for kind, op in actions:
            if kind == "check":
                check_result(dut, op, failures)
            elif kind == "take" and int(dut.u_bmul.bmul_take_e2.value) == 0 and \
                    int(dut.u_bmul.u_xcv.xcv_take_e2.value) == 0:
                failures.append(f"{op_label(op)}: no take cycle at IS+{TAKE}")
            elif kind == "flip":
                flip(dut, *op["flip"][:2])
            elif kind == "probe":
                op["probe"][1](dut)
        issues = [op for kind, op in actions if kind == "issue"]
        if issues:
            op = dict(issues[0])
            op["a"] = op.get("src", op["a"])
            drive(dut, op)
        elif any(kind == "idle" for kind, _ in actions):
            idle(dut)
    await ClockCycles(dut.clk, 8, rising=False)
    for watcher in watchers:
        watcher.cancel()

    timing = pulse_errors(logs, issue, ops) + check_errors(checks, issue, ops)
    for line in failures[:RESULT_LINES] + timing[:TIMING_LINES]:
        dut._log.error(line)
    summary = (f"{name}: {len(ops)} results checked, {len(failures)} mismatches, "
               f"{len(timing)} timing errors")
    dut._log.info(summary)
    assert not failures and not timing, summary
    return len(ops)


def check_result(dut, op, failures):
    data = sample(dut, "pak_data_e8")
    flags = sample(dut, "pak_flags_e8")
    if (data, flags) == op["expect"]:
        return
    fmt = result_format(op)
    expected = f"{word_text(fmt, op['expect'][0])} {flag_text(op['expect'][1])}"
    seen_data = "X" if data is None else word_text(fmt, data)
    seen_flags = "X" if flags is None else flag_text(flags)
    failures.append(f"{op_label(op)}: expected {expected}, seen {seen_data} {seen_flags}")


def pulse_errors(logs, issue, ops):
    """One line per cycle in which a monitored output was high without
    cause, or low where an operation was due."""
    due = {signal: {} for signal in MONITORED}
    for cycle, op in zip(issue, ops):
        handover = cycle + LATENCY[op["opcode"]] - 4
        due["bmul_valid_e4"][handover] = (cycle, op)
        due["ctl_valid_e4"][handover] = (cycle, op)
        due["ctl_valid_e8"][handover + 4] = (cycle, op)
    lines = []
    for signal, log in logs.items():
        wanted = due[signal]
        for cycle in sorted(set(wanted) - log.cycles):
            start, op = wanted[cycle]
            lines.append(f"{op_label(op)}: {signal} low at IS+{cycle - start}, "
                         f"where the class latency puts it")
        for cycle in sorted(log.cycles - set(wanted)):
            lines.append(f"{signal} high at {nearest_issue(cycle, issue, ops)}, "
                         f"where no operation is due")
    return lines


def check_errors(log, issue, ops):
    """bmul_chk_e6 must equal an operation's "chk" (0 unless given) two
    cycles after its hand-over and be 0 in every other cycle."""
    due = {}
    for cycle, op in zip(issue, ops):
        due[cycle + LATENCY[op["opcode"]] - 2] = (cycle, op)
    lines = []
    for cycle in sorted(set(log.cycles) | {c for c, (_, op) in due.items() if op.get("chk")}):
        seen = log.cycles.get(cycle, 0)
        start, op = due.get(cycle, (None, {}))
        if seen != op.get("chk", 0):
            where = f"IS+{cycle - start} of {op_label(op)}" if start is not None else \
                nearest_issue(cycle, issue, ops)
            lines.append(f"bmul_chk_e6 is {seen} at {where}, expected {op.get('chk', 0)}")
    return lines


def nearest_issue(cycle, issue, ops):
    """Offsets from the two latest IS cycles, since a multiply issued at the
    end of a conversion's hold overlaps the conversion's last stages."""
    before = [(start, op) for start, op in zip(issue, ops) if start <= cycle][-2:]
    if not before:
        return f"cycle {cycle}, before the first issue"
    return ", ".join(f"IS+{cycle - start} of {op_label(op)}" for start, op in reversed(before))
