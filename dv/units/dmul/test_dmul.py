# ============================================================================
# test_dmul.py : decimal multiplier chain testbench
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, decode, encode
from rdq_model.dpd import is_canonical
from rdq_model.ops import execute
from rdq_model.seeding import seeded

# E4 to E8 takes four cycles, so the hand-over offset is the latency less 4.
K = {defs.FMT_D64: defs.LAT_DMUL16 - 4, defs.FMT_D128: defs.LAT_DMUL34 - 4}
FORMATS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)
PIPE_TAIL = 4

IDLE = dict(iss_valid_e1=0, iss_opcode_e1=0, iss_format_e1=0, iss_rm_e1=0, iss_src0_e1=0,
            iss_src1_e1=0, iss_flush=0, iss_valid_e4=0, iss_opcode_e4=0, iss_format_e4=0,
            iss_rm_e4=0)

BUNDLE = ("dmul_sum_e4", "dmul_carry_e4", "dmul_cin_e4", "dmul_sticky_e4", "dmul_sign_e4",
          "dmul_exp_e4", "dmul_pref_e4", "dmul_spec_e4", "dmul_spec_class_e4",
          "dmul_spec_sign_e4", "dmul_spec_pay_e4", "dmul_spec_flags_e4")


# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------


def finite(fmt, sign, coef, q):
    return encode(FORMATS[fmt], DecRecord(FINITE, sign, coef, q))


def special(fmt, kind, sign=0, payload=0):
    return encode(FORMATS[fmt], DecRecord(kind, sign, payload=payload))


def noncanonical(rng, fmt, word):
    """Rewrite every declet of three 8-or-9 digits in its non-canonical
    form, which decodes to the same digits."""
    for index in range(FORMATS[fmt].declets):
        declet = (word >> (10 * index)) & 0x3FF
        if (declet & 0x06E) == 0x06E and is_canonical(declet) and rng.random() < 0.7:
            word |= rng.choice((1, 2, 3)) << (10 * index + 8)
    return word


def rand_coef(rng, p):
    digits = rng.choice((1, 1, 2, 3, p // 2, p - 1, p, p, p, p))
    coef = rng.randrange(10 ** (digits - 1) if digits > 1 else 0, 10**digits)
    roll = rng.random()
    if roll < 0.08:
        coef = 10**digits - 1
    elif roll < 0.14:
        # Runs of eights and nines, so that non-canonical declets appear
        coef = int("".join(rng.choice("89") for _ in range(digits)))
    elif roll < 0.18:
        coef = 10 ** (digits - 1)
    return coef


def rand_payload(rng, p):
    if rng.random() < 0.3:
        return 0
    return rng.randrange(10 ** rng.randrange(1, p))


def rand_operand(rng, fmt):
    spec = FORMATS[fmt]
    p, qmin, qmax = spec.digits, spec.qmin, spec.qmax
    roll = rng.random()
    sign = rng.getrandbits(1)
    if roll < 0.06:
        word = finite(fmt, sign, 0, rng.randrange(qmin, qmax + 1))
    elif roll < 0.10:
        word = special(fmt, INF, sign)
    elif roll < 0.14:
        word = special(fmt, QNAN, sign, rand_payload(rng, p))
    elif roll < 0.18:
        word = special(fmt, SNAN, sign, rand_payload(rng, p))
    elif roll < 0.22:
        # Subnormal: fewer than P digits at qmin or close to it
        coef = rng.randrange(1, 10 ** rng.randrange(1, p))
        word = finite(fmt, sign, coef, qmin + rng.randrange(0, 3))
    elif roll < 0.30:
        # Exponent extremes
        q = rng.choice((qmin, qmin + 1, qmax - 1, qmax))
        word = finite(fmt, sign, rand_coef(rng, p), q)
    else:
        word = finite(fmt, sign, rand_coef(rng, p), rng.randrange(qmin, qmax + 1))
    if rng.random() < 0.3:
        word = noncanonical(rng, fmt, word)
    if 0.06 <= roll < 0.18 and rng.random() < 0.3:
        # Bits that infinities and NaNs ignore: the whole field below the
        # combination of an infinity, the continuation below the signaling
        # bit of a NaN
        width = spec.bits
        if roll < 0.10:
            word |= rng.getrandbits(width - 6)
        else:
            ignored = ((1 << (width - 7)) - 1) & ~((1 << (10 * spec.declets)) - 1)
            word |= rng.getrandbits(width) & ignored
    return word


# ----------------------------------------------------------------------------
# Operations
# ----------------------------------------------------------------------------


def mul_op(fmt, rm, a, b, text=""):
    outcome = execute(defs.OP_MUL, fmt, rm, a, b)
    return dict(fmt=fmt, rm=rm, a=a, b=b, data=outcome.result, flags=outcome.flags,
                flush=None, text=text or f"fmt {fmt} rm {rm} {a:#x} * {b:#x}")


def other_op(rng):
    """A pipeline or engine operation that the multiplier must not take."""
    choice = rng.choice(((defs.OP_ADD, defs.FMT_D128), (defs.OP_MUL, defs.FMT_B128),
                         (defs.OP_MUL, defs.FMT_D32), (defs.OP_DIV, defs.FMT_D64),
                         (defs.OP_FMA, defs.FMT_D128), (defs.OP_MUL, defs.FMT_B64)))
    return dict(opcode=choice[0], fmt=choice[1], rm=rng.choice(ALL_RM),
                a=rng.getrandbits(128), b=rng.getrandbits(128))


def product_bin(op):
    """Placement case of a finite product, from the operands alone."""
    spec = FORMATS[op["fmt"]]
    a, b = decode(spec, op["a"]), decode(spec, op["b"])
    if a.kind != FINITE or b.kind != FINITE:
        return "special"
    if a.coefficient == 0 or b.coefficient == 0:
        return "zero"
    p = spec.digits
    ns = len(str(a.coefficient)) + len(str(b.coefficient))
    nd = len(str(a.coefficient * b.coefficient))
    q = a.exponent + b.exponent
    lead = q + nd - 1
    if lead < spec.qmin - 2:
        return "below subnormal range"
    if q + max(nd - p, 0) < spec.qmin:
        return "subnormal"
    if lead > spec.emax:
        return "above emax"
    if nd <= p:
        return "short"
    return "long, one digit short" if nd < ns else "long"


BINS = ("special", "zero", "below subnormal range", "subnormal", "above emax", "short", "long",
        "long, one digit short")


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.drive_e1 = {}
        self.drive_e4 = {}
        self.flushes = set()
        self.valid_expected = set()
        self.checks = {}
        self.failures = []
        self.checked = 0
        self.valid_seen = 0

        # Inputs are written only when they change, and outputs are read
        # from the simulator handles, because the bench otherwise spends
        # most of each cycle in the handle layer.
        self.inputs = {name: getattr(dut, name) for name in IDLE}
        self.outputs = {name: getattr(dut, name)._handle for name in
                        BUNDLE + ("dmul_valid_e4", "pak_data_e8", "pak_flags_e8")}
        self.driven = {}

    def read(self, name):
        return int(self.outputs[name].get_signal_val_binstr(), 2)

    def write(self, values):
        for name, value in values.items():
            if self.driven.get(name) != value:
                self.inputs[name].value = value
                self.driven[name] = value

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle_inputs(self):
        self.write(IDLE)

    def schedule(self, ops, gap=(0, 3), others=0.3):
        """Issue every operation as early as the busy rule allows, plus a
        random gap. Returns the first free cycle after the last one."""
        t = self.cycle + 2
        for op in ops:
            t += self.rng.randrange(gap[0], gap[1] + 1)
            k = K[op["fmt"]]
            self.drive_e1[t + 1] = dict(opcode=defs.OP_MUL, **op)
            flush = op.get("flush")
            if flush is None:
                self.drive_e4[t + k] = op
                self.valid_expected.add(t + k)
                self.checks[t + k + PIPE_TAIL] = op
            else:
                self.flushes.add(t + flush)
            # Other operations pass through E1 and E2 while the multiplier runs
            for cycle in range(t + 2, t + k):
                if self.rng.random() < others:
                    self.drive_e1[cycle] = other_op(self.rng)
            t += k
        return t

    async def run(self, name):
        end = max([0] + list(self.drive_e1) + list(self.checks) + list(self.flushes)) + 4
        dut = self.dut
        while self.cycle <= end:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.observe()
            self.drive()
        for text, got, exp in self.failures[:10]:
            dut._log.error("%s\n  got      %s\n  expected %s", text, got, exp)
        dut._log.info("%s: %d results checked, %d valid cycles seen, %d mismatches", name,
                      self.checked, self.valid_seen, len(self.failures))
        assert self.checked == len(self.checks), "not every result was checked"
        assert self.valid_seen == len(self.valid_expected), "hand-over count differs"
        assert not self.failures, f"{len(self.failures)} mismatches"

    def observe(self):
        cycle = self.cycle
        valid = self.read("dmul_valid_e4")
        self.valid_seen += valid
        if valid != (cycle in self.valid_expected):
            self.failures.append((f"cycle {cycle}", f"dmul_valid_e4 {valid}",
                                  f"dmul_valid_e4 {int(cycle in self.valid_expected)}"))
        if self.read("dmul_carry_e4") or self.read("dmul_cin_e4"):
            self.failures.append((f"cycle {cycle}", "carry or cin set", "both zero"))
        if not valid:
            busy = [name for name in BUNDLE if self.read(name)]
            if busy:
                self.failures.append((f"cycle {cycle}", f"{busy} set without valid",
                                      "bundle zero"))
        op = self.checks.get(cycle)
        if op is not None:
            self.checked += 1
            got = (self.read("pak_data_e8"), self.read("pak_flags_e8"))
            exp = (op["data"], op["flags"])
            if got != exp:
                self.failures.append((op["text"], f"data {got[0]:#x} flags {got[1]:#x}",
                                      f"data {exp[0]:#x} flags {exp[1]:#x}"))

    def drive(self):
        values = dict(IDLE)
        cycle = self.cycle
        e1 = self.drive_e1.get(cycle)
        if e1 is not None:
            values.update(iss_valid_e1=1, iss_opcode_e1=e1["opcode"], iss_format_e1=e1["fmt"],
                          iss_rm_e1=e1["rm"], iss_src0_e1=e1["a"], iss_src1_e1=e1["b"])
        e4 = self.drive_e4.get(cycle)
        if e4 is not None:
            values.update(iss_valid_e4=1, iss_opcode_e4=defs.OP_MUL, iss_format_e4=e4["fmt"],
                          iss_rm_e4=e4["rm"])
        if cycle in self.flushes:
            values["iss_flush"] = 1
        self.write(values)


async def run_ops(dut, key, ops, **kwargs):
    bench = Bench(dut, seeded(key + "/schedule", dut._log))
    await bench.start()
    bench.schedule(ops, **kwargs)
    await bench.run(key)
    counts = {name: 0 for name in BINS}
    for op in ops:
        if op.get("flush") is None:
            counts[product_bin(op)] += 1
    dut._log.info("%s placement cases: %s", key, counts)
    return counts


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------


def random_ops(rng, count):
    ops = []
    for _ in range(count):
        fmt = rng.choice((defs.FMT_D64, defs.FMT_D128))
        rm = rng.choice(ALL_RM)
        a = rand_operand(rng, fmt)
        b = rand_operand(rng, fmt)
        ops.append(mul_op(fmt, rm, a, b))
    return ops


def product_near(rng, fmt, target_q, digits_a=None, digits_b=None):
    """Two finite operands whose product exponent is target_q."""
    spec = FORMATS[fmt]
    p, qmin, qmax = spec.digits, spec.qmin, spec.qmax
    da = digits_a or rng.randrange(1, p + 1)
    db = digits_b or rng.randrange(1, p + 1)
    ca = rng.randrange(10 ** (da - 1), 10**da)
    cb = rng.randrange(10 ** (db - 1), 10**db)
    lo = max(qmin, target_q - qmax)
    hi = min(qmax, target_q - qmin)
    qa = rng.randrange(lo, hi + 1)
    return (rng.getrandbits(1), ca, qa), (rng.getrandbits(1), cb, target_q - qa)


def finite_pair(fmt, rm, a, b, label):
    wa = finite(fmt, *a)
    wb = finite(fmt, *b)
    return mul_op(fmt, rm, wa, wb, f"{label} fmt {fmt} rm {rm} {a} * {b}")


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_random(dut):
    """Random operands of every class in both formats and every attribute,
    issued as soon as the multiplier is free, with other operations between."""
    rng = seeded("test_random", dut._log)
    counts = await run_ops(dut, "test_random", random_ops(rng, 3000))
    missing = [name for name, count in counts.items() if count == 0]
    assert not missing, f"random stream never reached {missing}"


@cocotb.test()
async def test_full_length(dut):
    """Full-length coefficients at mid-range exponents, where every product
    rounds, including all-nines operands."""
    rng = seeded("test_full_length", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        p = FORMATS[fmt].digits
        nines = 10**p - 1
        for rm in ALL_RM:
            for sign in range(4):
                sa, sb = sign >> 1, sign & 1
                ops.append(finite_pair(fmt, rm, (sa, nines, 0), (sb, nines, 0), "nines"))
                ops.append(finite_pair(fmt, rm, (sa, nines, -5), (sb, 9, 3), "nines by 9"))
                ops.append(finite_pair(fmt, rm, (sa, nines, 7), (sb, 1, -7), "nines by 1"))
                ops.append(finite_pair(fmt, rm, (sa, 10 ** (p - 1), 0), (sb, 10 ** (p - 1), 0),
                                       "powers"))
            # Nines times Y leaves 10^P - Y in the low digits, so Y picks a
            # single non-zero digit just below the window, alone or under a
            # round digit of 5.
            for n in (3, 4, p // 2, p - 1, p):
                d = rng.randrange(1, 10)
                for low in (d * 10 ** (n - 3), 5 * 10 ** (n - 1) + d * 10 ** (n - 3)):
                    y = 10**n - low
                    ops.append(finite_pair(fmt, rm, (rng.getrandbits(1), nines, 1),
                                           (rng.getrandbits(1), y, -1), "below window"))
            for _ in range(30):
                a = (rng.getrandbits(1), rng.randrange(10 ** (p - 1), 10**p), rng.randrange(-50, 50))
                b = (rng.getrandbits(1), rng.randrange(10 ** (p - 1), 10**p), rng.randrange(-50, 50))
                ops.append(finite_pair(fmt, rm, a, b, "full"))
                # Half-way and near half-way products
                ca = rng.randrange(1, 10 ** (p // 2)) * 2
                ops.append(finite_pair(fmt, rm, (0, ca, 0), (1, 5 * 10 ** (p - 1) + 1, -3), "tie"))
    await run_ops(dut, "test_full_length", ops)


@cocotb.test()
async def test_exact_short(dut):
    """Exact products at the preferred exponent, with trailing zeros kept."""
    rng = seeded("test_exact_short", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p = spec.digits
        for rm in ALL_RM:
            for _ in range(30):
                da = rng.randrange(1, p)
                db = rng.randrange(1, p + 1 - da)
                ca = rng.randrange(10**da)
                cb = rng.randrange(10**db) * 10 ** rng.randrange(0, 2)
                cb %= 10**p
                qa = rng.randrange(spec.qmin // 2, spec.qmax // 2)
                qb = rng.randrange(spec.qmin // 2, spec.qmax // 2)
                ops.append(finite_pair(fmt, rm, (rng.getrandbits(1), ca, qa),
                                       (rng.getrandbits(1), cb, qb), "short"))
            # Products of exactly P and P + 1 digits
            ops.append(finite_pair(fmt, rm, (0, 10 ** (p // 2) - 1, 1),
                                   (0, 10 ** (p - p // 2), -1), "p digits"))
            ops.append(finite_pair(fmt, rm, (0, 99, 0), (0, 10 ** (p - 1) + 1, 0), "p+1 digits"))
    await run_ops(dut, "test_exact_short", ops)


@cocotb.test()
async def test_overflow_foldown(dut):
    """Overflow in every attribute and sign, and products above qmax that
    fold down by padding (the multiply half of test_foldown_clamp)."""
    rng = seeded("test_overflow_foldown", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p, qmax = spec.digits, spec.qmax
        for rm in ALL_RM:
            for sign in range(4):
                sa, sb = sign >> 1, sign & 1
                ops.append(finite_pair(fmt, rm, (sa, 10**p - 1, qmax), (sb, 10**p - 1, qmax),
                                       "overflow"))
                ops.append(finite_pair(fmt, rm, (sa, 10**p - 1, qmax), (sb, 1, 0), "largest"))
                ops.append(finite_pair(fmt, rm, (sa, 10**p - 1, qmax), (sb, 11, -1), "carry over"))
                ops.append(finite_pair(fmt, rm, (sa, 5, qmax), (sb, 2, 1), "foldown 10"))
                ops.append(finite_pair(fmt, rm, (sa, 10 ** (p - 1), 0), (sb, 1, qmax),
                                       "full at qmax"))
                ops.append(finite_pair(fmt, rm, (sa, 1, qmax), (sb, 1, p - 1), "pad to P"))
                ops.append(finite_pair(fmt, rm, (sa, 1, qmax), (sb, 1, p), "pad past P"))
            for _ in range(12):
                da = rng.randrange(1, 10 ** rng.randrange(1, p // 2))
                db = rng.randrange(1, 10 ** rng.randrange(1, p // 2))
                qa = rng.randrange(qmax // 2, qmax + 1)
                qb = qmax - qa + rng.randrange(-3, p + 3)
                ops.append(finite_pair(fmt, rm, (rng.getrandbits(1), da, qa),
                                       (rng.getrandbits(1), db, qb), "fold"))
                a, b = product_near(rng, fmt, qmax + rng.randrange(-2 * p, 3))
                ops.append(finite_pair(fmt, rm, a, b, "near qmax"))
    await run_ops(dut, "test_overflow_foldown", ops)


@cocotb.test()
async def test_underflow(dut):
    """Products that become subnormal, round up into the normal range,
    underflow to zero or lie far below the subnormal range."""
    rng = seeded("test_underflow", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p, qmin = spec.digits, spec.qmin
        for rm in ALL_RM:
            for _ in range(25):
                da = rng.randrange(1, p + 1)
                db = rng.randrange(1, p + 1)
                # Leading product digit from just above emin to 2P below qmin
                lead = qmin + p - 1 + rng.randrange(-3 * p, 3)
                target = lead - (da + db - 1)
                a, b = product_near(rng, fmt, max(target, 2 * qmin), da, db)
                ops.append(finite_pair(fmt, rm, a, b, "tiny"))
            for sign in range(4):
                sa, sb = sign >> 1, sign & 1
                ops.append(finite_pair(fmt, rm, (sa, 10**p - 1, qmin), (sb, 10**p - 1, qmin),
                                       "deepest"))
                ops.append(finite_pair(fmt, rm, (sa, 1, qmin), (sb, 1, qmin), "smallest squared"))
                ops.append(finite_pair(fmt, rm, (sa, 5, qmin), (sb, 1, -1), "half smallest"))
                ops.append(finite_pair(fmt, rm, (sa, 51, qmin), (sb, 1, -2), "above half"))
                ops.append(finite_pair(fmt, rm, (sa, 10**p - 1, qmin + p - 1), (sb, 1, -p),
                                       "rounds to normal"))
                ops.append(finite_pair(fmt, rm, (sa, 0, qmin), (sb, 7, qmin), "zero tiny"))
                ops.append(finite_pair(fmt, rm, (sa, 10**p - 1, qmin + 1), (sb, 10**p - 1, -p),
                                       "subnormal full"))
                # Just below qmin - 33, where the window moves down
                for gap in (31, 32, 33, 34, 35, 36, 70):
                    ops.append(finite_pair(fmt, rm, (sa, rng.randrange(1, 10**p), qmin),
                                           (sb, rng.randrange(1, 10**p), -gap), f"gap {gap}"))
    await run_ops(dut, "test_underflow", ops)


@cocotb.test()
async def test_specials(dut):
    """NaN operand order, payloads, 0 x infinity, infinity x finite."""
    rng = seeded("test_specials", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p = spec.digits

        def pick(kind):
            sign = rng.getrandbits(1)
            if kind == "zero":
                return finite(fmt, sign, 0, rng.randrange(spec.qmin, spec.qmax + 1))
            if kind == "fin":
                return finite(fmt, sign, rand_coef(rng, p), rng.randrange(spec.qmin, spec.qmax + 1))
            if kind == "inf":
                return special(fmt, INF, sign)
            if kind == "qnan":
                return special(fmt, QNAN, sign, rand_payload(rng, p))
            payload = int("9" * (p - 1)) if rng.random() < 0.3 else rand_payload(rng, p)
            return noncanonical(rng, fmt, special(fmt, SNAN, sign, payload))

        kinds = ("zero", "fin", "inf", "qnan", "snan")
        for rm in ALL_RM:
            for ka in kinds:
                for kb in kinds:
                    for _ in range(2):
                        ops.append(mul_op(fmt, rm, pick(ka), pick(kb)))
    await run_ops(dut, "test_specials", ops)


@cocotb.test()
async def test_back_to_back(dut):
    """Every operation issued in the first cycle the multiplier is free,
    alternating formats, with other operations in every cycle."""
    rng = seeded("test_back_to_back", dut._log)
    await run_ops(dut, "test_back_to_back", random_ops(rng, 300), gap=(0, 0), others=1.0)


@cocotb.test()
async def test_flush(dut):
    """A trap flush at E1, E2, an iteration, the window cycle and just before
    it, each followed by operations that must come out right."""
    rng = seeded("test_flush", dut._log)
    ops = []
    for _ in range(40):
        for fmt in (defs.FMT_D64, defs.FMT_D128):
            k = K[fmt]
            for at in (1, 2, 3, rng.randrange(4, k - 2), k - 2, k - 1):
                victim = mul_op(fmt, rng.choice(ALL_RM), rand_operand(rng, fmt),
                                rand_operand(rng, fmt))
                victim["flush"] = at
                ops.append(victim)
                ops.extend(random_ops(rng, 1))
    await run_ops(dut, "test_flush", ops)
