# =============================================================================
# test_pipe.py : pipeline chain testbench against the reference model
# =============================================================================
# Operations enter E1 back to back, with the control line kept by the harness
# as the issue unit keeps it, and every E8 result is checked bit for bit
# against rdq_model.ops.execute.

from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rdq_model import decfmt, defs
from rdq_model.ops import execute
from rdq_model.seeding import seeded

import stimulus

E1_TO_E8 = 7
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)
DEC_FMTS = (defs.FMT_D64, defs.FMT_D128)
ALL_FMTS = DEC_FMTS + (defs.FMT_B128,)
WIDTH = {defs.FMT_D32: 32, defs.FMT_D64: 64, defs.FMT_D128: 128, defs.FMT_B64: 64,
         defs.FMT_B128: 128}
WIDER = {defs.FMT_D32: defs.FMT_D64, defs.FMT_D64: defs.FMT_D128, defs.FMT_B64: defs.FMT_B128}
NARROWER = {value: key for key, value in WIDER.items()}

HOST_OPS = {defs.OP_CMPQ, defs.OP_CMPS, defs.OP_CLASS, defs.OP_SAMEQ, defs.OP_CVTFS,
            defs.OP_CVTFU}
FROM_HOST = {defs.OP_CVTSF, defs.OP_CVTUF, defs.OP_SCALEB}
TWO_SOURCE = {defs.OP_ADD, defs.OP_SUB, defs.OP_CMPQ, defs.OP_CMPS, defs.OP_MIN, defs.OP_MAX,
              defs.OP_SAMEQ, defs.OP_QUANT}
OP_NAMES = {value: name[3:] for name, value in vars(defs).items() if name.startswith("OP_")}
FMT_NAMES = {defs.FMT_D32: "D32", defs.FMT_D64: "D64", defs.FMT_D128: "D128", defs.FMT_B64: "B64",
             defs.FMT_B128: "B128"}

# Operations built in the pipeline, with their formats
BUILT = {
    defs.OP_ADD: ALL_FMTS,
    defs.OP_SUB: ALL_FMTS,
    defs.OP_CMPQ: ALL_FMTS,
    defs.OP_CMPS: ALL_FMTS,
    defs.OP_MIN: ALL_FMTS,
    defs.OP_MAX: ALL_FMTS,
    defs.OP_CLASS: ALL_FMTS,
    defs.OP_SAMEQ: DEC_FMTS,
    defs.OP_RINT: ALL_FMTS,
    defs.OP_RINTX: ALL_FMTS,
    defs.OP_QUANT: DEC_FMTS,
    defs.OP_SCALEB: DEC_FMTS,
    defs.OP_LOGB: DEC_FMTS,
    defs.OP_CVTW: (defs.FMT_D32, defs.FMT_D64, defs.FMT_B64),
    defs.OP_CVTN: (defs.FMT_D64, defs.FMT_D128, defs.FMT_B128),
    defs.OP_CVTFS: (defs.FMT_B128,),
    defs.OP_CVTFU: (defs.FMT_B128,),
    defs.OP_CVTSF: (defs.FMT_B128,),
    defs.OP_CVTUF: (defs.FMT_B128,),
}

# Multiplier hand-over bundle, all fields
MUL_FIELDS = ("mul_valid_e4", "mul_sum_e4", "mul_carry_e4", "mul_cin_e4", "mul_sticky_e4",
              "mul_sign_e4", "mul_exp_e4", "mul_pref_e4", "mul_spec_e4", "mul_spec_class_e4",
              "mul_spec_sign_e4", "mul_spec_pay_e4", "mul_spec_flags_e4")
CL_INF, CL_QNAN = 3, 4
INT_UNIT = 30


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------
class Slot:
    def __init__(self, opcode, fmt, rm, a, b=0, c=0, host=0):
        self.opcode, self.fmt, self.rm = opcode, fmt, rm
        self.a, self.b, self.c, self.host = a, b, c, host
        outcome = execute(opcode, fmt, rm, a, b, c, host)
        if opcode in HOST_OPS:
            self.data = outcome.host & ((1 << 64) - 1)
        else:
            width = WIDTH[WIDER[fmt] if opcode == defs.OP_CVTW else
                          NARROWER[fmt] if opcode == defs.OP_CVTN else fmt]
            self.data = outcome.result & ((1 << width) - 1)
        self.flags = outcome.flags

    def __str__(self):
        text = f"{OP_NAMES[self.opcode]} {FMT_NAMES[self.fmt]} rm={self.rm} a={self.a:#x}"
        if self.opcode in TWO_SOURCE:
            text += f" b={self.b:#x}"
        if self.opcode in FROM_HOST:
            text += f" h={self.host:#x}"
        return text


def decimal_int_bundle(fmt, word):
    """The hand-over of a decimal integer conversion as the binary
    multiplier gives it: the integer part from window bit 30 up and the
    fraction coded in bits 29:28."""
    dec = stimulus.DEC_FORMATS[fmt]
    record = decfmt.decode(dec, word)
    bundle = {name: 0 for name in MUL_FIELDS}
    bundle["mul_valid_e4"] = 1
    if record.kind in (decfmt.QNAN, decfmt.SNAN):
        bundle.update(mul_spec_e4=1, mul_spec_class_e4=CL_QNAN)
        return bundle
    if record.kind == decfmt.INF:
        bundle.update(mul_spec_e4=1, mul_spec_class_e4=CL_INF, mul_spec_sign_e4=record.sign)
        return bundle
    value = Fraction(record.coefficient) * Fraction(10) ** record.exponent
    whole = value.numerator // value.denominator
    part = value - whole
    if whole >= 1 << 65:
        bundle.update(mul_spec_e4=1, mul_spec_class_e4=CL_INF, mul_spec_sign_e4=record.sign)
        return bundle
    code = 0 if part == 0 else 1 if part < Fraction(1, 2) else 2 if part == Fraction(1, 2) else 3
    bundle.update(mul_sum_e4=(whole << INT_UNIT) | (code << (INT_UNIT - 2)),
                  mul_sign_e4=record.sign)
    return bundle


def scale_count(rng, fmt):
    limit = 800 if fmt == defs.FMT_D64 else 12356
    pick = rng.random()
    if pick < 0.4:
        count = rng.randint(-60, 60)
    elif pick < 0.6:
        count = rng.choice((-1, 1)) * (limit + rng.randint(-40, 40))
    elif pick < 0.7:
        count = rng.choice((-1, 1)) * rng.getrandbits(rng.randint(16, 63))
    else:
        count = rng.randint(-limit, limit)
    return count & ((1 << 64) - 1)


def host_integer(rng):
    pick = rng.random()
    if pick < 0.2:
        return rng.choice((0, 1, (1 << 63) - 1, 1 << 63, (1 << 64) - 1, (1 << 63) + 1))
    return rng.getrandbits(rng.randint(1, 64)) * rng.choice((1, -1)) & ((1 << 64) - 1)


def integer_operand(rng, fmt, top=66):
    """Mostly values near the 64-bit range (or 2^top) and near halves of a
    unit."""
    if fmt == defs.FMT_B128 and rng.random() < 0.6:
        field = 16383 + rng.randint(-3, top)
        return stimulus.bin_word(fmt, rng.getrandbits(1), field,
                                 stimulus.bin_fraction(rng, 112))
    if fmt in stimulus.DEC_FORMATS and rng.random() < 0.6:
        dec = stimulus.DEC_FORMATS[fmt]
        coef = stimulus.dec_digits(rng, rng.randint(1, dec.digits))
        exponent = rng.randint(-len(str(coef)) - 1, 21 - len(str(coef)))
        return decfmt.encode(dec, decfmt.DecRecord(decfmt.FINITE, rng.getrandbits(1), coef,
                                                   exponent))
    return stimulus.operand(rng, fmt)


def random_slot(rng, opcode, fmt):
    if opcode in (defs.OP_CVTSF, defs.OP_CVTUF):
        return Slot(opcode, fmt, rng.choice(ALL_RM), 0, host=host_integer(rng))
    if opcode in (defs.OP_RINT, defs.OP_RINTX) and rng.random() < 0.5:
        return Slot(opcode, fmt, rng.choice(ALL_RM), integer_operand(rng, fmt, top=116))
    if opcode in (defs.OP_CVTFS, defs.OP_CVTFU):
        slot = Slot(opcode, fmt, rng.choice(ALL_RM), integer_operand(rng, fmt))
        if fmt in stimulus.DEC_FORMATS:
            slot.bundle = decimal_int_bundle(fmt, slot.a)
        return slot
    if opcode == defs.OP_QUANT and rng.random() < 0.6:
        a = stimulus.operand(rng, fmt)
        return Slot(opcode, fmt, rng.choice(ALL_RM), a, stimulus.quantum_near(rng, fmt, a))
    if opcode == defs.OP_CVTN and rng.random() < 0.6:
        return Slot(opcode, fmt, rng.choice(ALL_RM), stimulus.narrow_operand(rng, fmt))
    if opcode == defs.OP_SCALEB:
        return Slot(opcode, fmt, rng.choice(ALL_RM), stimulus.operand(rng, fmt),
                    host=scale_count(rng, fmt))
    a = stimulus.operand(rng, fmt)
    b = stimulus.partner(rng, fmt, a) if rng.random() < 0.5 else stimulus.operand(rng, fmt)
    if rng.random() < 0.5:
        a, b = b, a
    return Slot(opcode, fmt, rng.choice(ALL_RM), a, b)


def class_slots(rng, opcode, fmt):
    """Every pair of operand kinds, in both orders."""
    if fmt in (defs.FMT_B64, defs.FMT_B128):
        kinds = ("zero", "sub", "norm", "inf", "qnan", "snan")
    else:
        kinds = ("zero", stimulus.FINITE, stimulus.INF, stimulus.QNAN, stimulus.SNAN)
    slots = []
    for first in kinds:
        for second in kinds:
            for _ in range(3):
                a = stimulus.operand(rng, fmt, first)
                b = stimulus.operand(rng, fmt, second)
                host = (scale_count(rng, fmt) if opcode == defs.OP_SCALEB else
                        host_integer(rng) if opcode in (defs.OP_CVTSF, defs.OP_CVTUF) else 0)
                slots.append(Slot(opcode, fmt, rng.choice(ALL_RM), a, b, host=host))
    return slots


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
class Inputs:
    """Writes an input only when its value changes, and reads outputs from
    their simulator handles. The handle layer otherwise costs more than the
    rest of the bench, at twenty inputs a cycle. Every write to these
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

    def bits(self, dut, name):
        return self.handle(dut, name)._handle.get_signal_val_binstr()

    def read(self, dut, name):
        return int(self.bits(dut, name), 2)


PINS = Inputs()
ISSUE_FIELDS = ("iss_valid_e1", "iss_opcode_e1", "iss_format_e1", "iss_rm_e1", "iss_src0_e1",
                "iss_src1_e1", "iss_src2_e1", "iss_host_e1")


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    idle(dut)
    for name in MUL_FIELDS:
        PINS.write(dut, name, 0)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def idle(dut):
    for name in ISSUE_FIELDS:
        PINS.write(dut, name, 0)


def drive(dut, slot):
    values = (1, slot.opcode, slot.fmt, slot.rm, slot.a, slot.b, slot.c, slot.host)
    for name, value in zip(ISSUE_FIELDS, values):
        PINS.write(dut, name, value)


def drive_mul(dut, bundle):
    for name in MUL_FIELDS:
        PINS.write(dut, name, bundle.get(name, 0) if bundle else 0)


async def run_stream(dut, slots, rng, bubble=0.1):
    """Drive the slots one per cycle with a few empty cycles, and return the
    mismatches as text."""
    pending = []
    errors = []
    checked = 0
    cycle = 0
    queue = list(slots)
    handover = {}
    while queue or pending:
        if PINS.bits(dut, "valid_e8") == "1":
            if not pending:
                errors.append(f"cycle {cycle}: E8 valid with nothing in flight")
            else:
                start, slot = pending.pop(0)
                checked += 1
                got_data = PINS.read(dut, "pak_data_e8")
                got_flags = PINS.read(dut, "pak_flags_e8")
                if cycle - start != E1_TO_E8:
                    errors.append(f"{slot}: E8 after {cycle - start} cycles")
                if got_data != slot.data or got_flags != slot.flags:
                    errors.append(f"{slot}: expected {slot.data:#x} flags {slot.flags:#x}, "
                                  f"got {got_data:#x} flags {got_flags:#x}")
        elif pending and cycle - pending[0][0] > E1_TO_E8:
            errors.append(f"{pending[0][1]}: no E8 result")
            pending.pop(0)
        if queue and rng.random() >= bubble:
            slot = queue.pop(0)
            drive(dut, slot)
            pending.append((cycle, slot))
            if getattr(slot, "bundle", None):
                handover[cycle + 3] = slot.bundle
        else:
            idle(dut)
        drive_mul(dut, handover.pop(cycle, None))
        await FallingEdge(dut.clk)
        cycle += 1
    idle(dut)
    return checked, errors


def report(dut, name, checked, errors):
    for line in errors[:12]:
        dut._log.error(line)
    dut._log.info(f"{name}: {checked} results checked, {len(errors)} mismatches")
    assert checked > 0, f"{name}: no result was checked"
    assert not errors, f"{name}: {len(errors)} mismatches"


async def run_ops(dut, key, opcodes, count, directed=True):
    rng = seeded(key, dut._log)
    await reset(dut)
    slots = []
    for opcode in opcodes:
        for fmt in BUILT[opcode]:
            if directed:
                slots += class_slots(rng, opcode, fmt)
            slots += [random_slot(rng, opcode, fmt) for _ in range(count)]
    rng.shuffle(slots)
    checked, errors = await run_stream(dut, slots, rng)
    report(dut, key, checked, errors)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_compare(dut):
    await run_ops(dut, "pipe/compare", (defs.OP_CMPQ, defs.OP_CMPS), 400)


@cocotb.test()
async def test_min_max(dut):
    await run_ops(dut, "pipe/min_max", (defs.OP_MIN, defs.OP_MAX), 400)


@cocotb.test()
async def test_class_sameq(dut):
    await run_ops(dut, "pipe/class_sameq", (defs.OP_CLASS, defs.OP_SAMEQ), 400)


@cocotb.test()
async def test_rint(dut):
    await run_ops(dut, "pipe/rint", (defs.OP_RINT, defs.OP_RINTX), 600)


@cocotb.test()
async def test_quantize(dut):
    await run_ops(dut, "pipe/quantize", (defs.OP_QUANT,), 1200)


@cocotb.test()
async def test_scaleb_logb(dut):
    await run_ops(dut, "pipe/scaleb_logb", (defs.OP_SCALEB, defs.OP_LOGB), 800)


@cocotb.test()
async def test_widen(dut):
    await run_ops(dut, "pipe/widen", (defs.OP_CVTW,), 800)


# -----------------------------------------------------------------------------
# Narrowing cases
# -----------------------------------------------------------------------------
FLAG_UF, FLAG_OF, FLAG_NV, FLAG_NX = 1 << 1, 1 << 2, 1 << 4, 1 << 0
NARROW_BINS = ("overflow", "underflow", "to zero", "subnormal", "tie", "invalid", "infinity",
               "zero", "payload kept", "payload dropped", "fold-down")
B64_MIN_EXP, B128_MIN_EXP = -1074, -16494


def bin_value(word, ebits, fbits, low):
    field = (word >> fbits) & ((1 << ebits) - 1)
    fraction = word & ((1 << fbits) - 1)
    significand = fraction | ((1 << fbits) if field else 0)
    sign = -1 if word >> (ebits + fbits) & 1 else 1
    return field, sign * Fraction(significand) * Fraction(2) ** (max(field, 1) - 1 + low)


def narrow_bins(slot):
    """The cases a narrowing slot exercises, from its operand and the model
    result."""
    bins = set()
    if slot.flags & FLAG_OF:
        bins.add("overflow")
    if slot.flags & FLAG_UF:
        bins.add("underflow")
    if slot.flags & FLAG_NV:
        bins.add("invalid")
    if slot.fmt == defs.FMT_B128:
        field_a, value_a = bin_value(slot.a, 15, 112, B128_MIN_EXP)
        field_r, value_r = bin_value(slot.data, 11, 52, B64_MIN_EXP)
        if field_a == 0x7FFF:
            bins.add("infinity" if slot.a & ((1 << 112) - 1) == 0 else "nan")
            return bins
        if field_a == 0 and value_a == 0:
            bins.add("zero")
        if field_r == 0x7FF:
            return bins
        ulp = Fraction(2) ** (max(field_r, 1) - 1 + B64_MIN_EXP)
        if field_r == 0 and value_r != 0:
            bins.add("subnormal")
    else:
        wide = stimulus.DEC_FORMATS[slot.fmt]
        narrow = stimulus.DEC_FORMATS[NARROWER[slot.fmt]]
        record_a = decfmt.decode(wide, slot.a)
        record_r = decfmt.decode(narrow, slot.data)
        if record_a.kind == decfmt.INF:
            bins.add("infinity")
        if record_a.kind in (decfmt.QNAN, decfmt.SNAN):
            if record_a.payload:
                bins.add("payload kept" if record_r.payload else "payload dropped")
        if record_a.kind != decfmt.FINITE or record_r.kind != decfmt.FINITE:
            return bins
        if record_a.coefficient == 0:
            bins.add("zero")
        if (record_a.exponent > narrow.qmax and record_r.coefficient and
                record_r.exponent == narrow.qmax and not slot.flags):
            bins.add("fold-down")
        if record_r.coefficient and record_r.coefficient < 10 ** (narrow.digits - 1) and \
                record_r.exponent == narrow.qmin:
            bins.add("subnormal")
        value_a = Fraction(record_a.coefficient) * Fraction(10) ** record_a.exponent
        value_r = Fraction(record_r.coefficient) * Fraction(10) ** record_r.exponent
        ulp = Fraction(10) ** record_r.exponent
        if record_a.sign:
            value_a = -value_a
        if record_r.sign:
            value_r = -value_r
    if slot.flags & FLAG_NX and value_r == 0:
        bins.add("to zero")
    if slot.flags & FLAG_NX and 2 * abs(value_a - value_r) == ulp:
        bins.add("tie")
    return bins


@cocotb.test()
async def test_narrow(dut):
    """Every narrowing, with each case of the narrower range seen a few
    times per source format before the stream is checked."""
    key = "pipe/narrow"
    rng = seeded(key, dut._log)
    await reset(dut)
    slots = []
    for fmt in BUILT[defs.OP_CVTN]:
        slots += class_slots(rng, defs.OP_CVTN, fmt)
        slots += [random_slot(rng, defs.OP_CVTN, fmt) for _ in range(1500)]
    rng.shuffle(slots)
    for fmt in BUILT[defs.OP_CVTN]:
        counts = {name: 0 for name in NARROW_BINS}
        for slot in slots:
            if slot.fmt == fmt:
                for name in narrow_bins(slot) & set(counts):
                    counts[name] += 1
        dut._log.info(f"{key} {FMT_NAMES[fmt]}: {counts}")
        wanted = NARROW_BINS if fmt != defs.FMT_B128 else tuple(
            name for name in NARROW_BINS
            if name not in ("payload kept", "payload dropped", "fold-down"))
        missing = [name for name in wanted if counts[name] < 3]
        assert not missing, f"{key} {FMT_NAMES[fmt]}: too few cases of {missing}"
    checked, errors = await run_stream(dut, slots, rng)
    report(dut, key, checked, errors)


@cocotb.test()
async def test_binary_integer(dut):
    await run_ops(dut, "pipe/binary_integer", (defs.OP_CVTFS, defs.OP_CVTFU, defs.OP_CVTSF,
                                               defs.OP_CVTUF), 800)


@cocotb.test()
async def test_decimal_integer_handover(dut):
    """Decimal integer conversions as the binary multiplier hands them over,
    through the integer mode of the adder, rounder and pack."""
    rng = seeded("pipe/decimal_integer", dut._log)
    await reset(dut)
    slots = []
    for opcode in (defs.OP_CVTFS, defs.OP_CVTFU):
        for fmt in DEC_FMTS:
            for _ in range(700):
                slot = Slot(opcode, fmt, rng.choice(ALL_RM), integer_operand(rng, fmt))
                slot.bundle = decimal_int_bundle(fmt, slot.a)
                slots.append(slot)
    rng.shuffle(slots)
    checked, errors = await run_stream(dut, slots, rng)
    report(dut, "pipe/decimal_integer", checked, errors)


@cocotb.test()
async def test_mixed_with_add(dut):
    """New operations interleaved with ADD and SUB, so that a stale select
    in any stage shows on its neighbour."""
    await run_ops(dut, "pipe/mixed", tuple(BUILT), 150, directed=False)


@cocotb.test()
async def test_rint_whole(dut):
    """Binary128 round to integral of operands that are already integral
    (exponent from 2^112 up) and of zeros, which pass through, next to
    operands just below 2^112, which are rounded."""
    rng = seeded("pipe/rint_whole", dut._log)
    await reset(dut)
    bias = 16383
    slots = []
    for opcode in (defs.OP_RINT, defs.OP_RINTX):
        for rm in ALL_RM:
            for sign in (0, 1):
                slots.append(Slot(opcode, defs.FMT_B128, rm, sign << 127))
                for exponent in (bias + 110, bias + 111, bias + 112, bias + 113, bias + 200,
                                 2 * bias):
                    for fraction in (0, 1, (1 << 112) - 1, rng.getrandbits(112)):
                        word = (sign << 127) | (exponent << 112) | fraction
                        slots.append(Slot(opcode, defs.FMT_B128, rm, word))
    rng.shuffle(slots)
    checked, errors = await run_stream(dut, slots, rng)
    report(dut, "pipe/rint_whole", checked, errors)
