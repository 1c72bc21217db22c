# ============================================================================
# test_aln.py : unit testbench for the swap and align stages
# ============================================================================

import re
from collections import Counter, deque
from dataclasses import dataclass
from decimal import Context, Decimal, Inexact, Rounded
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rdq_model.seeding import seeded

# ----------------------------------------------------------------------------
# Encodings from the shared include
# ----------------------------------------------------------------------------
DEFS_FILE = Path(__file__).resolve().parents[3] / "rtl" / "include" / "rdq_defs.vh"


def read_defs(path):
    defs = {}
    pattern = re.compile(r"localparam\s+(?:integer|\[\d+:\d+\])\s+(RDQ_\w+)\s*=\s*([^;]+);")
    for line in path.read_text().splitlines():
        match = pattern.search(line)
        if not match:
            continue
        text = match.group(2).strip()
        sized = re.fullmatch(r"\d+'([hd])([0-9A-Fa-f_]+)", text)
        if sized:
            defs[match.group(1)] = int(sized.group(2), 16 if sized.group(1) == "h" else 10)
        else:
            defs[match.group(1)] = int(text)
    return defs


D = read_defs(DEFS_FILE)

OP_ADD = D["RDQ_OP_ADD"]
OP_SUB = D["RDQ_OP_SUB"]
OTHER_OPS = [D[name] for name in ("RDQ_OP_CMPQ", "RDQ_OP_MIN", "RDQ_OP_QUANT", "RDQ_OP_MUL", "RDQ_OP_MVHL")]
FMT_D64 = D["RDQ_FMT_D64"]
FMT_D128 = D["RDQ_FMT_D128"]
FMT_B128 = D["RDQ_FMT_B128"]
CL_ZERO = D["RDQ_CL_ZERO"]
CL_SUB = D["RDQ_CL_SUB"]
CL_NORM = D["RDQ_CL_NORM"]
CL_INF = D["RDQ_CL_INF"]
CL_QNAN = D["RDQ_CL_QNAN"]
CL_SNAN = D["RDQ_CL_SNAN"]
FLAG_NV = 1 << D["RDQ_FLAG_NV"]

WIN_BITS = 144
WIN_DIGITS = 36
EXP_BITS = 16
BIN_P = 113
BIN_LOW = 30
BIN_TOP = 142

# Decimal format: digits, bias, largest biased exponent, Emin
DEC_FORMATS = {
    FMT_D64: (16, D["RDQ_D64_BIAS"], D["RDQ_D64_QMAX"] + D["RDQ_D64_BIAS"], -383),
    FMT_D128: (34, D["RDQ_D128_BIAS"], D["RDQ_D128_QMAX"] + D["RDQ_D128_BIAS"], -6143),
}
B128_BIAS = D["RDQ_B128_BIAS"]
B128_EMAXB = D["RDQ_B128_EMAXB"]

EXACT = Context(prec=40000, Emax=10**7, Emin=-(10**7), traps=[Inexact, Rounded])


# ----------------------------------------------------------------------------
# Operands in unpacked form
# ----------------------------------------------------------------------------
@dataclass
class Operand:
    sign: int
    cls: int
    coef: int  # integer value: decimal coefficient or payload, binary significand
    exp: int  # biased, 0 for NaN and infinity
    lzc: int


def to_bcd(value, digits):
    assert 0 <= value < 10**digits, "value does not fit the BCD field"
    word = 0
    for position in range(digits):
        word |= (value % 10) << (4 * position)
        value //= 10
    return word


def from_bcd(word, digits):
    value = 0
    for position in reversed(range(digits)):
        nibble = (word >> (4 * position)) & 0xF
        assert nibble <= 9, f"BCD digit {position} holds {nibble:#x}"
        value = value * 10 + nibble
    return value


def is_dec(fmt):
    return fmt in DEC_FORMATS


def coef_field(fmt, op):
    return to_bcd(op.coef, 34) if is_dec(fmt) else op.coef


def random_digits(rng, ndigits, tz):
    """A coefficient of exactly ndigits digits with exactly tz trailing zeros."""
    if ndigits == 0:
        return 0
    tz = min(tz, ndigits - 1)
    body = ndigits - tz
    if body == 1:
        head = rng.randint(1, 9)
    else:
        head = rng.randint(10 ** (body - 1), 10**body - 1)
        while head % 10 == 0:
            head = rng.randint(10 ** (body - 1), 10**body - 1)
    return head * 10**tz


def dec_finite(rng, fmt, ndigits=None, tz=None, exp=None, sign=None):
    prec, bias, emaxb, emin = DEC_FORMATS[fmt]
    if ndigits is None:
        ndigits = rng.choice([0, 1, rng.randint(1, prec), prec, prec, rng.randint(1, prec)])
    if tz is None:
        tz = rng.choice([0, 0, rng.randint(0, prec), rng.randint(0, 3)])
    if exp is None:
        exp = rng.randint(0, emaxb)
    coef = random_digits(rng, ndigits, tz)
    ndig = len(str(coef)) if coef else 0
    if coef == 0:
        cls = CL_ZERO
    elif exp - bias + ndig - 1 < emin:
        cls = CL_SUB
    else:
        cls = CL_NORM
    return Operand(rng.randint(0, 1) if sign is None else sign, cls, coef, exp, prec - ndig)


def dec_special(rng, fmt, cls):
    prec = DEC_FORMATS[fmt][0]
    coef = 0
    if cls in (CL_QNAN, CL_SNAN):
        coef = rng.choice([0, rng.randint(1, 10 ** (prec - 1) - 1), rng.randint(1, 999)])
    ndig = len(str(coef)) if coef else 0
    return Operand(rng.randint(0, 1), cls, coef, 0, prec - ndig)


def bin_finite(rng, nbits=None, tz=None, exp=None, sign=None):
    if exp is None:
        exp = rng.choice([1, rng.randint(1, B128_EMAXB), rng.randint(1, 200)])
    if nbits is None:
        if exp == 1 and rng.random() < 0.5:
            nbits = rng.randint(0, BIN_P - 1)
        else:
            nbits = BIN_P
    if exp != 1:
        nbits = BIN_P
    if tz is None:
        tz = rng.choice([0, rng.randint(0, BIN_P), rng.randint(0, 8)])
    if nbits == 0:
        sig = 0
    else:
        tz = min(tz, nbits - 1)
        top = 1 << (nbits - 1)
        sig = top | (rng.getrandbits(nbits - 1) if nbits > 1 else 0)
        sig = (sig >> tz) << tz | (1 << tz)
        sig &= (1 << nbits) - 1
        sig |= top
    cls = CL_ZERO if sig == 0 else (CL_NORM if sig >> (BIN_P - 1) else CL_SUB)
    return Operand(rng.randint(0, 1) if sign is None else sign, cls, sig, exp, BIN_P - sig.bit_length())


def bin_special(rng, cls):
    frac = 0
    if cls == CL_QNAN:
        frac = (1 << 111) | rng.getrandbits(111)
    elif cls == CL_SNAN:
        frac = rng.getrandbits(111) or 1
    return Operand(rng.randint(0, 1), cls, frac, 0, BIN_P - frac.bit_length())


# ----------------------------------------------------------------------------
# Reference computation from the stage contract
# ----------------------------------------------------------------------------
@dataclass
class Expect:
    x: int
    y: int
    sticky: int
    sub: int
    sign: int
    exp: int
    pref: int
    rsh: int
    spec: int
    spec_class: int
    spec_sign: int
    spec_pay: int
    spec_flags: int
    tags: tuple


def expect_aln(opcode, fmt, a, b):
    tags = []
    sign0 = a.sign
    sign1 = b.sign ^ (1 if opcode == OP_SUB else 0)
    if a.exp >= b.exp:
        big, small, sign_x = a, b, sign0
        tags.append("equal" if a.exp == b.exp else "x_is_op0")
    else:
        big, small, sign_x = b, a, sign1
        tags.append("x_is_op1")
    dist = big.exp - small.exp

    if is_dec(fmt):
        bias = DEC_FORMATS[fmt][1]
        if big.cls == CL_ZERO:
            lshift = dist
            tags.append("x_zero")
        else:
            lshift = min(dist, big.lzc)
            tags.append("x_fits" if dist < big.lzc else "x_full")
        rshift = dist - lshift
        x_val = big.coef * 10 ** (lshift + 2) if big.coef else 0
        y_full = small.coef * 100
        y_val = y_full // 10**rshift
        sticky = int(y_full % 10**rshift != 0)
        x_word = to_bcd(x_val, WIN_DIGITS)
        y_word = to_bcd(y_val, WIN_DIGITS)
        exp = big.exp - bias - lshift - 2
        pref = min(big.exp, small.exp) - bias
    else:
        rshift = dist
        x_word = big.coef << BIN_LOW
        y_full = small.coef << BIN_LOW
        y_word = y_full >> rshift
        sticky = int(y_full & ((1 << rshift) - 1) != 0)
        exp = big.exp - B128_BIAS - BIN_TOP
        pref = min(big.exp, small.exp) - B128_BIAS

    tags.append("sticky" if sticky else "exact")
    if rshift == 0:
        tags.append("r_zero")
    elif rshift >= (WIN_DIGITS if is_dec(fmt) else WIN_BITS):
        tags.append("r_past_window")
    if rshift > 255:
        tags.append("r_saturated")
    if small.cls == CL_ZERO:
        tags.append("y_zero")

    # Special results
    nan0 = a.cls in (CL_QNAN, CL_SNAN)
    nan1 = b.cls in (CL_QNAN, CL_SNAN)
    inf0 = a.cls == CL_INF
    inf1 = b.cls == CL_INF
    spec, spec_class, spec_sign, spec_pay, flags = 0, 0, 0, 0, 0
    if nan0 or nan1:
        spec, spec_class = 1, CL_QNAN
        if CL_SNAN in (a.cls, b.cls):
            flags = FLAG_NV
        if is_dec(fmt):
            if a.cls == CL_SNAN:
                chosen = a
            elif b.cls == CL_SNAN:
                chosen = b
            else:
                chosen = a if nan0 else b
            spec_sign, spec_pay = chosen.sign, to_bcd(chosen.coef, 34)
        tags.append("spec_nan")
    elif inf0 or inf1:
        spec = 1
        if inf0 and inf1 and sign0 != sign1:
            spec_class, flags = CL_QNAN, FLAG_NV
            tags.append("spec_inf_minus_inf")
        else:
            spec_class = CL_INF
            spec_sign = sign0 if inf0 else sign1
            tags.append("spec_inf")

    return Expect(
        x=x_word,
        y=y_word,
        sticky=sticky,
        sub=sign0 ^ sign1,
        sign=sign_x,
        exp=exp,
        pref=pref,
        rsh=min(rshift, 255),
        spec=spec,
        spec_class=spec_class,
        spec_sign=spec_sign,
        spec_pay=spec_pay,
        spec_flags=flags,
        tags=tuple(tags),
    )


def check_value_identity(opcode, fmt, a, b, got):
    """The aligned windows must carry the exact sum: x +/- (y + sticky*eps)."""
    if is_dec(fmt):
        bias = DEC_FORMATS[fmt][1]
        v0 = Decimal((a.sign, tuple(int(c) for c in str(a.coef)), a.exp - bias))
        sign1 = b.sign ^ (1 if opcode == OP_SUB else 0)
        v1 = Decimal((sign1, tuple(int(c) for c in str(b.coef)), b.exp - bias))
        exact = EXACT.add(v0, v1)
        x_val = from_bcd(got["x"], WIN_DIGITS)
        y_val = from_bcd(got["y"], WIN_DIGITS)
        unit = EXACT.scaleb(Decimal(1), Decimal(got["exp"]))
        x_part = EXACT.multiply(Decimal(x_val), unit)
        y_low = EXACT.multiply(Decimal(y_val), unit)
        y_high = EXACT.multiply(Decimal(y_val + 1), unit)
        sign_x = -1 if got["sign"] else 1
        sign_y = -sign_x if got["sub"] else sign_x
        # what remains of the exact sum once X is taken out, as a magnitude of Y
        rest = EXACT.multiply(EXACT.subtract(exact, EXACT.multiply(Decimal(sign_x), x_part)), Decimal(sign_y))
        if got["sticky"]:
            assert y_low < rest < y_high, f"sticky window misses the exact sum: {rest} vs {y_low}"
        else:
            assert rest == y_low, f"exact window misses the exact sum: {rest} vs {y_low}"
    else:
        low = min(a.exp, b.exp, 1) - B128_BIAS - BIN_TOP - 2

        def scaled(value, exp2):
            return value << (exp2 - low)

        q0 = a.exp - B128_BIAS - (BIN_P - 1)
        q1 = b.exp - B128_BIAS - (BIN_P - 1)
        sign1 = b.sign ^ (1 if opcode == OP_SUB else 0)
        exact = (-1) ** a.sign * scaled(a.coef, q0) + (-1) ** sign1 * scaled(b.coef, q1)
        sign_x = -1 if got["sign"] else 1
        sign_y = -sign_x if got["sub"] else sign_x
        rest = (exact - sign_x * scaled(got["x"], got["exp"])) * sign_y
        y_low = scaled(got["y"], got["exp"])
        y_high = scaled(got["y"] + 1, got["exp"])
        if got["sticky"]:
            assert y_low < rest < y_high, "sticky window misses the exact sum"
        else:
            assert rest == y_low, "exact window misses the exact sum"


# ----------------------------------------------------------------------------
# Pipeline driver and checker
# ----------------------------------------------------------------------------
OUTPUTS = [
    "aln_x_e4",
    "aln_y_e4",
    "aln_sticky_e4",
    "aln_sub_e4",
    "aln_sign_e4",
    "aln_exp_e4",
    "aln_pref_e4",
    "aln_rsh_e4",
    "aln_spec_e4",
    "aln_spec_class_e4",
    "aln_spec_sign_e4",
    "aln_spec_pay_e4",
    "aln_spec_flags_e4",
]


@dataclass
class Slot:
    valid: int
    opcode: int
    fmt: int
    a: Operand
    b: Operand
    killed: int = 0  # valid in E2, then dropped from E3 by a flush


def bubble(rng):
    fmt = rng.choice([FMT_D64, FMT_D128, FMT_B128])
    a, b = special_pair(rng, fmt)
    return Slot(0, OP_ADD, fmt, a, b)


def drive(dut, slot, valid_e3):
    dut.iss_valid_e2.value = slot.valid
    dut.iss_opcode_e2.value = slot.opcode
    dut.iss_format_e2.value = slot.fmt
    dut.iss_valid_e3.value = valid_e3
    dut.iss_host_e2.value = 0
    for prefix, op in (("op0", slot.a), ("op1", slot.b)):
        getattr(dut, f"{prefix}_sign_e2").value = op.sign
        getattr(dut, f"{prefix}_class_e2").value = op.cls
        getattr(dut, f"{prefix}_coef_e2").value = coef_field(slot.fmt, op)
        getattr(dut, f"{prefix}_exp_e2").value = op.exp
        getattr(dut, f"{prefix}_lzc_e2").value = op.lzc


def sample(dut):
    values = {}
    for name in OUTPUTS:
        bits = str(getattr(dut, name).value)
        values[name] = int(bits, 2) if set(bits) <= {"0", "1"} else None
    return values


def signed16(value):
    return value - (1 << EXP_BITS) if value >> (EXP_BITS - 1) else value


class Checker:
    def __init__(self, dut):
        self.dut = dut
        self.tags = Counter()
        self.checked = 0
        self.errors = []

    def fail(self, slot, message):
        text = f"fmt {slot.fmt} op {slot.opcode} a={slot.a} b={slot.b}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)

    def check(self, slot, values):
        unknown = [name for name, value in values.items() if value is None]
        if not slot.valid or slot.killed:
            if values["aln_spec_e4"] != 0 or values["aln_spec_flags_e4"] != 0:
                self.fail(slot, "empty slot raised spec or flags")
            self.tags["killed" if slot.valid else "bubble"] += 1
            return
        if unknown:
            self.fail(slot, f"unknown output bits in {unknown}")
            return
        if slot.opcode not in (OP_ADD, OP_SUB):
            self.tags["other_opcode"] += 1
            return

        exp = expect_aln(slot.opcode, slot.fmt, slot.a, slot.b)
        got = {
            "x": values["aln_x_e4"],
            "y": values["aln_y_e4"],
            "sticky": values["aln_sticky_e4"],
            "sub": values["aln_sub_e4"],
            "sign": values["aln_sign_e4"],
            "exp": signed16(values["aln_exp_e4"]),
            "pref": signed16(values["aln_pref_e4"]),
            "rsh": values["aln_rsh_e4"],
            "spec": values["aln_spec_e4"],
            "spec_class": values["aln_spec_class_e4"],
            "spec_sign": values["aln_spec_sign_e4"],
            "spec_pay": values["aln_spec_pay_e4"],
            "spec_flags": values["aln_spec_flags_e4"],
        }
        fields = ["x", "y", "sticky", "sub", "sign", "exp", "pref", "rsh", "spec", "spec_pay", "spec_flags"]
        # class and sign of the special result mean nothing without spec
        if exp.spec:
            fields += ["spec_class", "spec_sign"]
        for field in fields:
            if got[field] != getattr(exp, field):
                self.fail(slot, f"{field}: got {got[field]:#x} expected {getattr(exp, field):#x}")
                return

        finite = all(op.cls in (CL_ZERO, CL_SUB, CL_NORM) for op in (slot.a, slot.b))
        if finite:
            try:
                check_value_identity(slot.opcode, slot.fmt, slot.a, slot.b, got)
            except AssertionError as error:
                self.fail(slot, f"value identity: {error}")
                return
            self.tags["identity"] += 1

        self.checked += 1
        fmt_name = {FMT_D64: "d64", FMT_D128: "d128", FMT_B128: "b128"}[slot.fmt]
        self.tags[fmt_name] += 1
        self.tags["sub_op" if slot.opcode == OP_SUB else "add_op"] += 1
        self.tags["effective_sub" if got["sub"] else "effective_add"] += 1
        for tag in exp.tags:
            self.tags[tag] += 1
            self.tags[f"{fmt_name}:{tag}"] += 1


async def reset(dut, rng):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    drive(dut, bubble(rng), 0)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    values = sample(dut)
    assert values["aln_spec_e4"] == 0 and values["aln_spec_flags_e4"] == 0, "spec or flags set out of reset"


async def run_stream(dut, slots, rng):
    """One slot per cycle; each result is checked two cycles after its inputs."""
    checker = Checker(dut)
    in_flight = deque()
    previous_valid = 0
    padded = list(slots) + [bubble(rng), bubble(rng)]
    for slot in padded:
        await FallingEdge(dut.clk)
        if len(in_flight) == 2:
            checker.check(in_flight.popleft(), sample(dut))
        drive(dut, slot, previous_valid)
        previous_valid = slot.valid & ~slot.killed
        in_flight.append(slot)
    await FallingEdge(dut.clk)
    checker.check(in_flight.popleft(), sample(dut))
    return checker


def report(dut, checker, required):
    dut._log.info(f"checked {checker.checked} operations, {len(checker.errors)} mismatches")
    for tag, count in sorted(checker.tags.items()):
        dut._log.info(f"  {tag:28s} {count}")
    missing = [tag for tag in required if checker.tags[tag] == 0]
    assert not checker.errors, f"{len(checker.errors)} mismatches, first: {checker.errors[0]}"
    assert not missing, f"stimulus never reached: {missing}"


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def dec_pair(rng, fmt):
    """Two finite decimal operands with a chosen exponent difference."""
    emaxb = DEC_FORMATS[fmt][2]
    big = dec_finite(rng, fmt, exp=0)
    lzc = big.lzc
    mode = rng.choice(["equal", "small", "around_lzc", "window_edge", "beyond", "huge"])
    if mode == "equal":
        dist = 0
    elif mode == "small":
        dist = rng.randint(1, 5)
    elif mode == "around_lzc":
        dist = max(0, lzc + rng.randint(-2, 2))
    elif mode == "window_edge":
        dist = lzc + rng.randint(33, 39)
    elif mode == "beyond":
        dist = lzc + rng.randint(40, 200)
    else:
        dist = rng.randint(0, emaxb)
    dist = min(dist, emaxb)
    big.exp = rng.randint(dist, emaxb)
    small = dec_finite(rng, fmt, exp=big.exp - dist)
    big = refresh_dec(fmt, big)
    return (big, small) if rng.random() < 0.5 else (small, big)


def refresh_dec(fmt, op):
    prec, bias, _, emin = DEC_FORMATS[fmt]
    ndig = prec - op.lzc
    if op.coef == 0:
        op.cls = CL_ZERO
    else:
        op.cls = CL_SUB if op.exp - bias + ndig - 1 < emin else CL_NORM
    return op


# A few random binary pairs hold a zero, because the other modes almost never
# make a zero the smaller-exponent operand.
ZERO_SHARE = 0.04


def bin_zero(sign):
    return Operand(sign, CL_ZERO, 0, 1, BIN_P)


def bin_zero_pair(rng):
    """A signed zero against a finite operand at the same or a larger exponent."""
    dist = rng.choice([0, 1, rng.randint(2, 200), rng.randint(0, B128_EMAXB - 1)])
    zero = bin_zero(rng.randint(0, 1))
    other = bin_finite(rng, exp=1 + dist)
    return (other, zero) if rng.random() < 0.5 else (zero, other)


def bin_pair(rng):
    if rng.random() < ZERO_SHARE:
        return bin_zero_pair(rng)
    mode = rng.choice(["equal", "small", "near_p", "window_edge", "beyond", "huge", "subnormal"])
    if mode == "subnormal":
        a, b = bin_finite(rng, exp=1), bin_finite(rng, exp=rng.choice([1, 2, 3, 50, 113, 200]))
        return (a, b) if rng.random() < 0.5 else (b, a)
    dist = {
        "equal": 0,
        "small": rng.randint(1, 4),
        "near_p": rng.randint(108, 118),
        "window_edge": rng.randint(140, 148),
        "beyond": rng.randint(149, 300),
        "huge": rng.randint(0, B128_EMAXB - 1),
    }[mode]
    big = bin_finite(rng, exp=rng.randint(1 + dist, B128_EMAXB) if dist < B128_EMAXB else B128_EMAXB)
    small = bin_finite(rng, exp=big.exp - dist)
    return (big, small) if rng.random() < 0.5 else (small, big)


def sticky_pair(rng, fmt):
    """Y with trailing zeros placed just around the right shift."""
    if is_dec(fmt):
        prec, _, emaxb, _ = DEC_FORMATS[fmt]
        big = dec_finite(rng, fmt, ndigits=rng.randint(1, prec), exp=0)
        tz = rng.randint(0, prec - 1)
        small = dec_finite(rng, fmt, ndigits=rng.randint(tz + 1, prec), tz=tz, exp=0)
        rshift = max(0, tz + 2 + rng.choice([-1, 0, 0, 1]))
        dist = big.lzc + rshift
        big.exp = rng.randint(dist, emaxb)
        small.exp = big.exp - dist
        refresh_dec(fmt, big)
        refresh_dec(fmt, small)
    else:
        tz = rng.randint(0, BIN_P - 1)
        dist = tz + BIN_LOW + rng.choice([-1, 0, 0, 1])
        big = bin_finite(rng, exp=rng.randint(dist + 1, B128_EMAXB))
        small = bin_finite(rng, nbits=BIN_P, tz=tz, exp=big.exp - dist)
    return (big, small) if rng.random() < 0.5 else (small, big)


def random_slot(rng, fmt, pair_source):
    a, b = pair_source(rng)
    roll = rng.random()
    if roll < 0.05:
        return bubble(rng)
    if roll < 0.08:
        return Slot(1, rng.choice(OTHER_OPS), fmt, a, b)
    if roll < 0.10:
        a, b = special_pair(rng, fmt)
        return Slot(1, OP_ADD, fmt, a, b, killed=1)
    return Slot(1, rng.choice([OP_ADD, OP_SUB]), fmt, a, b)


def special_pair(rng, fmt):
    """An sNaN against an infinity, so a dropped slot would show spec and NV."""
    if is_dec(fmt):
        return dec_special(rng, fmt, CL_SNAN), dec_special(rng, fmt, CL_INF)
    return bin_special(rng, CL_SNAN), bin_special(rng, CL_INF)


def special_slots(rng, fmt):
    classes = [CL_ZERO, CL_NORM, CL_INF, CL_QNAN, CL_SNAN]
    slots = []
    for cls0 in classes:
        for cls1 in classes:
            for opcode in (OP_ADD, OP_SUB):
                for signs in ((0, 0), (0, 1), (1, 0), (1, 1)):
                    ops = []
                    for cls, sign in zip((cls0, cls1), signs):
                        if cls in (CL_ZERO, CL_NORM):
                            if is_dec(fmt):
                                op = dec_finite(rng, fmt, ndigits=0 if cls == CL_ZERO else None, sign=sign)
                                if cls == CL_NORM and op.coef == 0:
                                    op = dec_finite(rng, fmt, ndigits=1, sign=sign)
                            else:
                                if cls == CL_ZERO:
                                    op = bin_finite(rng, nbits=0, exp=1, sign=sign)
                                else:
                                    op = bin_finite(rng, nbits=BIN_P, sign=sign)
                        else:
                            op = dec_special(rng, fmt, cls) if is_dec(fmt) else bin_special(rng, cls)
                            op.sign = sign
                        ops.append(op)
                    slots.append(Slot(1, opcode, fmt, ops[0], ops[1]))
    rng.shuffle(slots)
    return slots


def directed_dec(fmt):
    prec, bias, emaxb, _ = DEC_FORMATS[fmt]

    def op(coef, q, sign=0):
        ndig = len(str(coef)) if coef else 0
        cls = CL_ZERO if coef == 0 else CL_NORM
        return Operand(sign, cls, coef, q + bias, prec - ndig)

    full = 10**prec - 1
    cases = [
        (OP_ADD, op(1, 0), op(1, 0)),  # equal exponents
        (OP_SUB, op(1, 0), op(1, 0)),  # exact zero difference
        (OP_ADD, op(123, 5), op(45, 0)),  # X fits the whole difference
        (OP_ADD, op(full, 3), op(7, 0)),  # X full, Y shifted into guard and round
        (OP_ADD, op(full, 40), op(1, 0)),  # Y lost to sticky
        (OP_SUB, op(0, 100), op(5, 0)),  # X zero takes the whole difference
        (OP_ADD, op(5, 0), op(0, 100)),  # zero operand 1 with larger exponent
        (OP_ADD, op(0, 0), op(0, 0)),  # two zeros
        (OP_SUB, op(1, 0, 1), op(full, 1)),  # swap, both signs
        (OP_ADD, op(full, emaxb - bias), op(full, -bias)),  # full exponent range
        (OP_ADD, op(10 ** (prec - 1), prec + 2), op(10**prec - 10 ** (prec - 3), 0)),  # zeros at the edge
    ]
    return [Slot(1, opcode, fmt, a, b) for opcode, a, b in cases]


def directed_bin():
    def op(sig, exp, sign=0):
        cls = CL_ZERO if sig == 0 else (CL_NORM if sig >> (BIN_P - 1) else CL_SUB)
        return Operand(sign, cls, sig, exp, BIN_P - sig.bit_length())

    one = 1 << (BIN_P - 1)
    full = (1 << BIN_P) - 1
    cases = [
        (OP_ADD, op(one, B128_BIAS), op(one, B128_BIAS)),
        (OP_SUB, op(one, B128_BIAS), op(one, B128_BIAS)),
        (OP_ADD, op(full, 200), op(full, 200 - 113)),
        (OP_ADD, op(full, 200), op(full, 200 - 143)),
        (OP_ADD, op(full, 200), op(full, 200 - 144)),
        (OP_ADD, op(one, 1000), op(1, 1)),  # subnormal far below
        (OP_SUB, op(5, 1), op(one, 1)),  # two subnormal-range operands
        (OP_ADD, op(0, 1), op(0, 1)),
        (OP_ADD, op(full, B128_EMAXB), op(1, 1)),
    ]
    return [Slot(1, opcode, FMT_B128, a, b) for opcode, a, b in cases]


CORE_TAGS = [
    "equal",
    "x_is_op0",
    "x_is_op1",
    "sticky",
    "exact",
    "r_zero",
    "r_saturated",
    "y_zero",
    "effective_sub",
    "effective_add",
]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_directed(dut):
    rng = seeded("test_directed", dut._log)
    await reset(dut, rng)
    slots = directed_dec(FMT_D128) + directed_dec(FMT_D64) + directed_bin()
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, ["d128", "d64", "b128", "x_zero", "x_fits", "x_full", "r_past_window"])


@cocotb.test()
async def test_random_decimal128(dut):
    rng = seeded("test_random_decimal128", dut._log)
    await reset(dut, rng)
    slots = [random_slot(rng, FMT_D128, lambda r: dec_pair(r, FMT_D128)) for _ in range(3000)]
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, CORE_TAGS + ["x_zero", "x_fits", "x_full", "r_past_window", "bubble", "killed", "other_opcode"])


@cocotb.test()
async def test_random_decimal64(dut):
    rng = seeded("test_random_decimal64", dut._log)
    await reset(dut, rng)
    slots = [random_slot(rng, FMT_D64, lambda r: dec_pair(r, FMT_D64)) for _ in range(2000)]
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, CORE_TAGS + ["x_zero", "x_fits", "x_full", "r_past_window", "bubble", "killed", "other_opcode"])


@cocotb.test()
async def test_random_binary128(dut):
    rng = seeded("test_random_binary128", dut._log)
    await reset(dut, rng)
    slots = [random_slot(rng, FMT_B128, bin_pair) for _ in range(3000)]
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, CORE_TAGS + ["r_past_window", "bubble", "killed", "other_opcode"])


@cocotb.test()
async def test_binary_zero_smaller(dut):
    """A binary128 zero against a normal operand at distances up to the
    largest, in both orders and all signs, with bubbles between the slots."""
    rng = seeded("test_binary_zero_smaller", dut._log)
    await reset(dut, rng)
    one = 1 << (BIN_P - 1)
    full = (1 << BIN_P) - 1
    significands = (one, full, one | rng.getrandbits(BIN_P - 1))
    slots = []
    for dist in (0, 1, 112, 113, 148, 149, 300, B128_EMAXB - 1):
        for sig in significands:
            for zero_sign in (0, 1):
                for other_sign in (0, 1):
                    zero = bin_zero(zero_sign)
                    other = Operand(other_sign, CL_NORM, sig, 1 + dist, 0)
                    for a, b in ((other, zero), (zero, other)):
                        for opcode in (OP_ADD, OP_SUB):
                            slots.append(Slot(1, opcode, FMT_B128, a, b))
                            slots += [bubble(rng) for _ in range(rng.randint(0, 2))]
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, ["y_zero", "x_is_op0", "x_is_op1", "equal", "r_zero", "r_past_window",
                          "r_saturated", "exact", "effective_sub", "effective_add", "bubble"])


@cocotb.test()
async def test_sticky_edges(dut):
    rng = seeded("test_sticky_edges", dut._log)
    await reset(dut, rng)
    slots = []
    for _ in range(1500):
        fmt = rng.choice([FMT_D64, FMT_D128, FMT_B128])
        a, b = sticky_pair(rng, fmt)
        slots.append(Slot(1, rng.choice([OP_ADD, OP_SUB]), fmt, a, b))
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, ["d64:sticky", "d64:exact", "d128:sticky", "d128:exact", "b128:sticky", "b128:exact"])


@cocotb.test()
async def test_specials(dut):
    rng = seeded("test_specials", dut._log)
    await reset(dut, rng)
    slots = []
    for fmt in (FMT_D64, FMT_D128, FMT_B128):
        slots += special_slots(rng, fmt)
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, ["spec_nan", "spec_inf", "spec_inf_minus_inf", "b128:spec_nan", "d64:spec_inf_minus_inf"])


@cocotb.test()
async def test_mixed_formats(dut):
    rng = seeded("test_mixed_formats", dut._log)
    await reset(dut, rng)
    sources = {
        FMT_D64: lambda r: dec_pair(r, FMT_D64),
        FMT_D128: lambda r: dec_pair(r, FMT_D128),
        FMT_B128: bin_pair,
    }
    slots = []
    for _ in range(2000):
        fmt = rng.choice(list(sources))
        slots.append(random_slot(rng, fmt, sources[fmt]))
    checker = await run_stream(dut, slots, rng)
    report(dut, checker, CORE_TAGS + ["d64", "d128", "b128"])
