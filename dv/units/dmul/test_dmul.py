# ============================================================================
# test_dmul.py : decimal multiplier chain testbench
# ============================================================================

import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, INF, QNAN, SNAN, DecRecord, decode, encode
from rdq_model.dpd import is_canonical
from rdq_model.ops import execute
from rdq_model.seeding import seeded

# E4 to E8 takes four cycles, so the hand-over offset is the latency less 4.
K = {(defs.OP_MUL, defs.FMT_D64): defs.LAT_DMUL16 - 4,
     (defs.OP_MUL, defs.FMT_D128): defs.LAT_DMUL34 - 4,
     (defs.OP_FMA, defs.FMT_D64): defs.LAT_DFMA16 - 4,
     (defs.OP_FMA, defs.FMT_D128): defs.LAT_DFMA34 - 4}
FORMATS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
ALL_RM = (defs.RM_RNE, defs.RM_RTZ, defs.RM_RUP, defs.RM_RDN, defs.RM_RNA)
PIPE_TAIL = 4

# The FMA streams and grids run whole when RDQ_RANDOM_OPS is at the sweep
# length (make test-unit UNIT=dmul RDQ_RANDOM_OPS=20000) and in proportion
# below it, so CI at 6000 runs about a third of them.
RANDOM_OPS = int(os.environ.get("RDQ_RANDOM_OPS", 6000))
FULL_OPS = 20000

IDLE = dict(iss_valid_e1=0, iss_opcode_e1=0, iss_format_e1=0, iss_rm_e1=0, iss_src0_e1=0,
            iss_src1_e1=0, iss_src2_e1=0, iss_flush=0, iss_valid_e4=0, iss_opcode_e4=0,
            iss_format_e4=0, iss_rm_e4=0)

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
    return dict(opcode=defs.OP_MUL, fmt=fmt, rm=rm, a=a, b=b, c=0, data=outcome.result,
                flags=outcome.flags, flush=None,
                text=text or f"fmt {fmt} rm {rm} {a:#x} * {b:#x}")


def fma_op(fmt, rm, a, b, c, text=""):
    outcome = execute(defs.OP_FMA, fmt, rm, a, b, c)
    label = f"{text} " if text else ""
    return dict(opcode=defs.OP_FMA, fmt=fmt, rm=rm, a=a, b=b, c=c, data=outcome.result,
                flags=outcome.flags, flush=None,
                text=f"{label}FMA fmt {fmt} rm {rm} {a:#x} * {b:#x} + {c:#x}")


def other_op(rng):
    """A pipeline or engine operation that the multiplier must not take."""
    choice = rng.choice(((defs.OP_ADD, defs.FMT_D128), (defs.OP_MUL, defs.FMT_B128),
                         (defs.OP_MUL, defs.FMT_D32), (defs.OP_DIV, defs.FMT_D64),
                         (defs.OP_FMA, defs.FMT_B128), (defs.OP_MUL, defs.FMT_B64),
                         (defs.OP_FMA, defs.FMT_D32), (defs.OP_FMA, defs.FMT_B64),
                         (defs.OP_SQRT, defs.FMT_D128)))
    return dict(opcode=choice[0], fmt=choice[1], rm=rng.choice(ALL_RM),
                a=rng.getrandbits(128), b=rng.getrandbits(128), c=rng.getrandbits(128))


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


def digits(coef):
    return len(str(coef)) if coef else 0


def fold_bins(op):
    """Fold cases of an FMA: where the addend lies against the product, the
    effective operation and the kind of result."""
    spec = FORMATS[op["fmt"]]
    p = spec.digits
    a, b, c = (decode(spec, op[name]) for name in ("a", "b", "c"))
    if any(x.kind != FINITE for x in (a, b, c)):
        return ["special"]
    product = a.coefficient * b.coefficient
    names = []
    if product == 0 and c.coefficient == 0:
        names.append("both zero")
    elif product == 0:
        names.append("zero product")
    elif c.coefficient == 0:
        names.append("zero addend")
    else:
        lead = a.exponent + b.exponent + digits(product) - 1
        last = a.exponent + b.exponent
        addend = c.exponent + digits(c.coefficient) - 1
        distance = addend - lead
        if distance > p + 2:
            names.append("addend far above")
        elif distance > 0:
            names.append("addend above")
        elif addend >= last:
            names.append("overlap")
        elif distance >= -(2 * p + 2):
            names.append("addend below product")
        else:
            names.append("addend far below")
        names.append("effective subtraction" if a.sign ^ b.sign ^ c.sign else
                     "effective addition")
    result = decode(spec, op["data"])
    if result.kind == FINITE:
        if result.coefficient == 0 and product | c.coefficient:
            names.append("exact zero sum" if not op["flags"] else "rounded to zero")
        elif result.coefficient and result.exponent == spec.qmin and \
                digits(result.coefficient) < p:
            names.append("subnormal result")
    if op["flags"] & (1 << defs.FLAG_OF):
        names.append("overflow")
    if op["flags"] & (1 << defs.FLAG_UF):
        names.append("underflow")
    return names


FOLD_BINS = ("special", "both zero", "zero product", "zero addend", "addend far above",
             "addend above", "overlap", "addend below product", "addend far below",
             "effective subtraction", "effective addition", "exact zero sum", "rounded to zero",
             "subnormal result", "overflow", "underflow")


def sized(full, least):
    """A count that is full at the sweep length, never below least."""
    return max(least, full * RANDOM_OPS // FULL_OPS)


def stride():
    """Step through a grid: 1 at the sweep length, 3 at 6000."""
    return max(1, FULL_OPS // max(RANDOM_OPS, 1))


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
        self.idle = {name: value for name, value in IDLE.items() if hasattr(dut, name)}
        self.inputs = {name: getattr(dut, name) for name in self.idle}
        self.outputs = {name: getattr(dut, name)._handle for name in
                        BUNDLE + ("dmul_valid_e4", "pak_data_e8", "pak_flags_e8")}
        self.monitor = dut.chain_mon_e4._handle
        self.check = dut.dmul_chk_e6._handle
        self.alarms = []
        self.valid_cycles = []
        self.fault = None
        self.driven = {}
        self.idle_driven = False

    def read(self, name):
        text = self.outputs[name].get_signal_val_binstr()
        try:
            return int(text, 2)
        except ValueError:
            self.failures.append((f"cycle {self.cycle}", f"{name} {text}", "no X or Z bit"))
            return 0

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
        self.write(self.idle)

    def schedule(self, ops, gap=(0, 3), others=0.3):
        """Issue every operation as early as the busy rule allows, plus a
        random gap. Returns the first free cycle after the last one."""
        t = self.cycle + 2
        for op in ops:
            t += self.rng.randrange(gap[0], gap[1] + 1)
            k = K[op["opcode"], op["fmt"]]
            self.drive_e1[t + 1] = op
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
        if self.fault is None:
            for cycle, value in self.alarms[:10]:
                dut._log.error("cycle %d: dmul_chk_e6 %s in a run without a fault", cycle,
                               format(value, "02b"))
            assert not self.alarms, f"{len(self.alarms)} false residue alarms"

    def observe(self):
        # Valid and the OR of the carry and of the whole bundle come in one
        # read. Only a cycle that is not clean reads the signals one by one,
        # which records exactly the failures it would have found anyway.
        cycle = self.cycle
        check = self.check.get_signal_val_binstr()
        if check != "00":
            self.alarms.append((cycle, int(check.replace("x", "1").replace("z", "1"), 2)))
        if self.fault is not None:
            self.fault.step(cycle)
        monitor = self.monitor.get_signal_val_binstr()
        expected = cycle in self.valid_expected
        if expected:
            self.valid_cycles.append(cycle)
        if monitor == ("100" if expected else "000") or (expected and monitor == "101"):
            self.valid_seen += expected
        else:
            self.observe_signals()
        op = self.checks.get(cycle)
        if op is not None and op.get("faulted"):
            self.checked += 1
            op = None
        if op is not None:
            self.checked += 1
            got = (self.read("pak_data_e8"), self.read("pak_flags_e8"))
            exp = (op["data"], op["flags"])
            if got != exp:
                self.failures.append((op["text"], f"data {got[0]:#x} flags {got[1]:#x}",
                                      f"data {exp[0]:#x} flags {exp[1]:#x}"))

    def observe_signals(self):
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

    def drive(self):
        cycle = self.cycle
        e1 = self.drive_e1.get(cycle)
        e4 = self.drive_e4.get(cycle)
        flush = cycle in self.flushes
        if e1 is None and e4 is None and not flush:
            if not self.idle_driven:
                self.write(self.idle)
                self.idle_driven = True
            return
        self.idle_driven = False
        values = dict(self.idle)
        if e1 is not None:
            values.update(iss_valid_e1=1, iss_opcode_e1=e1["opcode"], iss_format_e1=e1["fmt"],
                          iss_rm_e1=e1["rm"], iss_src0_e1=e1["a"], iss_src1_e1=e1["b"])
            if "iss_src2_e1" in self.idle:
                values["iss_src2_e1"] = e1["c"]
        if e4 is not None:
            values.update(iss_valid_e4=1, iss_opcode_e4=e4["opcode"], iss_format_e4=e4["fmt"],
                          iss_rm_e4=e4["rm"])
        if flush:
            values["iss_flush"] = 1
        self.write(values)


async def run_ops(dut, key, ops, **kwargs):
    bench = Bench(dut, seeded(key + "/schedule", dut._log))
    if any(op["opcode"] == defs.OP_FMA for op in ops):
        assert "iss_src2_e1" in bench.idle, "the harness has no third operand (iss_src2_e1)"
    await bench.start()
    bench.schedule(ops, **kwargs)
    await bench.run(key)
    counts = {name: 0 for name in BINS}
    fold = {name: 0 for name in FOLD_BINS}
    for op in ops:
        if op.get("flush") is not None:
            continue
        if op["opcode"] == defs.OP_FMA:
            for name in fold_bins(op):
                fold[name] += 1
        else:
            counts[product_bin(op)] += 1
    if any(counts.values()):
        dut._log.info("%s placement cases: %s", key, counts)
    if any(fold.values()):
        dut._log.info("%s fold cases: %s", key, fold)
    return counts, fold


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
    counts, _ = await run_ops(dut, "test_random", random_ops(rng, 3000))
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
            k = K[defs.OP_MUL, fmt]
            for at in (1, 2, 3, rng.randrange(4, k - 2), k - 2, k - 1):
                victim = mul_op(fmt, rng.choice(ALL_RM), rand_operand(rng, fmt),
                                rand_operand(rng, fmt))
                victim["flush"] = at
                ops.append(victim)
                ops.extend(random_ops(rng, 1))
    await run_ops(dut, "test_flush", ops)


# ----------------------------------------------------------------------------
# FMA stimulus
# ----------------------------------------------------------------------------


def fma_finite(fmt, rm, a, b, c, label):
    return fma_op(fmt, rm, finite(fmt, *a), finite(fmt, *b), finite(fmt, *c),
                  f"{label} {a} * {b} + {c}")


def coef_of(rng, count):
    """A coefficient of exactly count digits: random, a power of ten or all nines."""
    roll = rng.random()
    if roll < 0.15:
        return 10 ** (count - 1)
    if roll < 0.25:
        return 10**count - 1
    return rng.randrange(10 ** (count - 1), 10**count)


def split_exponent(rng, fmt, total):
    spec = FORMATS[fmt]
    qa = rng.randrange(max(spec.qmin, total - spec.qmax), min(spec.qmax, total - spec.qmin) + 1)
    return qa, total - qa


def placed(rng, fmt, rm, da, db, dc, distance, subtract, label):
    """An FMA whose addend's leading digit lies distance places above the
    product's leading digit, both well inside the normal range."""
    spec = FORMATS[fmt]
    p = spec.digits
    ca, cb, cc = coef_of(rng, da), coef_of(rng, db), coef_of(rng, dc)
    nd = digits(ca * cb)
    lo = max(spec.qmin + 2 * p + max(0, -distance), spec.qmin + dc - 1 - distance,
             2 * spec.qmin + nd - 1)
    hi = min(spec.emax - 2 - max(0, distance), spec.qmax + dc - 1 - distance)
    lead = rng.randrange(lo, hi + 1)
    qa, qb = split_exponent(rng, fmt, lead - nd + 1)
    qc = lead + distance - dc + 1
    sa, sb = rng.getrandbits(1), rng.getrandbits(1)
    sc = sa ^ sb ^ subtract
    return fma_finite(fmt, rm, (sa, ca, qa), (sb, cb, qb), (sc, cc, qc),
                      f"{label} distance {distance}")


def related_addend(rng, fmt, a, b):
    """An addend cut from the product, so that an effective subtraction
    cancels most or all of it."""
    spec = FORMATS[fmt]
    p = spec.digits
    x, y = decode(spec, a), decode(spec, b)
    if x.kind != FINITE or y.kind != FINITE or x.coefficient * y.coefficient == 0:
        return rand_operand(rng, fmt)
    product = x.coefficient * y.coefficient
    q = x.exponent + y.exponent
    keep = max(1, p - rng.randrange(0, 4))
    cut = max(0, digits(product) - keep)
    coef = product // 10**cut + rng.choice((0, 0, 1, -1))
    qc = q + cut
    if not 0 < coef < 10**p or not spec.qmin <= qc <= spec.qmax:
        return rand_operand(rng, fmt)
    return finite(fmt, x.sign ^ y.sign ^ rng.choice((1, 1, 1, 0)), coef, qc)


def random_fma_ops(rng, count, fmts=(defs.FMT_D64, defs.FMT_D128)):
    ops = []
    for _ in range(count):
        fmt = rng.choice(fmts)
        rm = rng.choice(ALL_RM)
        a = rand_operand(rng, fmt)
        b = rand_operand(rng, fmt)
        c = related_addend(rng, fmt, a, b) if rng.random() < 0.3 else rand_operand(rng, fmt)
        ops.append(fma_op(fmt, rm, a, b, c, "random"))
    return ops


def check_spec_case(op, fmt, value, flags):
    """The model against a result that the specification states."""
    data = finite(fmt, *value) if isinstance(value, tuple) else value
    assert (op["data"], op["flags"]) == (data, flags), \
        f"model disagrees with the specification: {op['text']} gives {op['data']:#x} " \
        f"flags {op['flags']:#x}, the specification {data:#x} flags {flags:#x}"


NX = 1 << defs.FLAG_NX
UF = 1 << defs.FLAG_UF
OF = 1 << defs.FLAG_OF
NV = 1 << defs.FLAG_NV


# ----------------------------------------------------------------------------
# FMA tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_fma_spec_examples(dut):
    """Results that the specification states, every attribute, both formats."""
    ops = []
    for rm in ALL_RM:
        d64 = defs.FMT_D64
        for a, b, c, value in (((0, 1, -20), (0, 1, -20), (0, 0, 0), (0, 1, -40)),
                               ((0, 0, 0), (0, 1, 0), (0, 1, -40), (0, 1, -40)),
                               ((0, 1, 0), (0, 1, 0), (0, 1, -5), (0, 100001, -5))):
            op = fma_finite(d64, rm, a, b, c, "specified")
            check_spec_case(op, d64, value, 0)
            ops.append(op)
        for fmt in (defs.FMT_D64, defs.FMT_D128):
            p = FORMATS[fmt].digits
            for a, b, c, value in (((0, 0, -5), (0, 1, 0), (0, 7, 0), (0, 700000, -5)),
                                   ((0, 2, 0), (0, 3, 0), (0, 0, 5), (0, 6, 0))):
                op = fma_finite(fmt, rm, a, b, c, "specified")
                check_spec_case(op, fmt, value, 0)
                ops.append(op)
            # 1 - 10^-40 x 10^-40 (10^-20 x 10^-20 in decimal64) toward zero
            tiny = -40 if fmt == defs.FMT_D128 else -20
            op = fma_finite(fmt, rm, (1, 1, tiny), (0, 1, tiny), (0, 1, 0), "addend far above")
            if rm in (defs.RM_RTZ, defs.RM_RDN):
                check_spec_case(op, fmt, (0, 10**p - 1, -p), NX)
            else:
                check_spec_case(op, fmt, (0, 10 ** (p - 1), 1 - p), NX)
            ops.append(op)
    await run_ops(dut, "test_fma_spec_examples", ops)


@cocotb.test()
async def test_fma_short_coefficients(dut):
    """Multiplicands of 1 to P digits against addends from P + 3 places above
    the product's leading digit to 2P + 2 below it. At the sweep length
    every distance meets every length of the first multiplicand in
    decimal64 and every third length in decimal128, rotating with the
    distance. CI steps three times as far. The other length moves with the
    distance, and the two swap at random, so that most length pairs occur
    too."""
    rng = seeded("test_fma_short_coefficients", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        p = FORMATS[fmt].digits
        step = (1 if fmt == defs.FMT_D64 else 3) * stride()
        for distance in range(p + 3, -(2 * p + 3), -1):
            for da in range(1 + distance % step, p + 1, step):
                db = (da + distance) % p + 1
                if rng.random() < 0.5:
                    da, db = db, da
                dc = rng.choice((1, 1, rng.randrange(1, p + 1), p))
                ops.append(placed(rng, fmt, ALL_RM[(da + distance) % 5], da, db, dc, distance,
                                  rng.getrandbits(1), f"short {da}x{db}"))
    _, fold = await run_ops(dut, "test_fma_short_coefficients", ops, gap=(0, 0), others=0.2)
    missing = [name for name in ("addend above", "overlap", "addend below product",
                                 "effective subtraction", "effective addition") if not fold[name]]
    assert not missing, f"never reached {missing}"


@cocotb.test()
async def test_fma_alignment(dut):
    """Full-length and random operands with the addend far above the
    product, up to P + 2 above, overlapping, below its last digit and far
    below, in effective addition and subtraction, every attribute."""
    rng = seeded("test_fma_alignment", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p = spec.digits
        far = (p + 3, p + 4, 2 * p, 3 * p + 5, 120, -(2 * p + 3), -(2 * p + 4), -3 * p, -150)
        for distance in list(range(p + 2, -(2 * p + 3), -1)) + list(far):
            for subtract in (0, 1):
                rm = rng.choice(ALL_RM)
                full = rng.random() < 0.5
                da = p if full else rng.randrange(1, p + 1)
                db = p if full else rng.randrange(1, p + 1)
                dc = p if full else rng.randrange(1, p + 1)
                ops.append(placed(rng, fmt, rm, da, db, dc, distance, subtract, "aligned"))
        # Far above and far below in every attribute and sign
        for rm in ALL_RM:
            for distance in (p + 3, 3 * p, -(2 * p + 3), -4 * p):
                for subtract in (0, 1):
                    ops.append(placed(rng, fmt, rm, p, p, p, distance, subtract, "far"))
                    ops.append(placed(rng, fmt, rm, 1, 1, 1, distance, subtract, "far short"))
    _, fold = await run_ops(dut, "test_fma_alignment", ops, gap=(0, 1))
    missing = [name for name in ("addend far above", "addend above", "overlap",
                                 "addend below product", "addend far below") if not fold[name]]
    assert not missing, f"never reached {missing}"


def cancel_ops(rng, fmt, rm):
    spec = FORMATS[fmt]
    p, qmin = spec.digits, spec.qmin
    ops = []

    # Exact zero: a short product and its negation at another exponent
    for _ in range(4):
        da = rng.randrange(1, p)
        db = rng.randrange(1, p + 1 - da)
        ca, cb = coef_of(rng, da), coef_of(rng, db)
        product = ca * cb
        if digits(product) > p:
            continue
        total = rng.randrange(-2 * p, 2 * p)
        qa, qb = split_exponent(rng, fmt, total)
        shift = rng.randrange(0, p - digits(product) + 1)
        sa, sb = rng.getrandbits(1), rng.getrandbits(1)
        ops.append(fma_finite(fmt, rm, (sa, ca, qa), (sb, cb, qb),
                              (1 - (sa ^ sb), product * 10**shift, total - shift), "exact zero"))

    # Zero whose preferred exponent lies below qmin
    qa = qmin // 2
    ops.append(fma_finite(fmt, rm, (0, 100, qa), (0, 1, qmin - 2 - qa), (1, 1, qmin),
                          "zero below qmin"))
    ops.append(fma_finite(fmt, rm, (1, 100, qa), (0, 1, qmin - 2 - qa), (0, 1, qmin),
                          "zero below qmin"))

    # Long products less the addend cut from them: a small or subnormal rest
    for low in (False, False, True, True, True):
        ca = coef_of(rng, p) if rng.random() < 0.7 else rng.randrange(10 ** (p - 2), 10**p)
        cb = coef_of(rng, p)
        product = ca * cb
        keep = p - rng.choice((0, 0, 1, 2, 3))
        cut = digits(product) - keep
        if low:
            total = rng.randrange(qmin - cut, qmin + 3)
        else:
            total = rng.randrange(-3 * p, 3 * p)
        qa, qb = split_exponent(rng, fmt, total)
        sa, sb = rng.getrandbits(1), rng.getrandbits(1)
        coef = product // 10**cut + rng.choice((0, 1))
        if coef >= 10**p:
            continue
        ops.append(fma_finite(fmt, rm, (sa, ca, qa), (sb, cb, qb),
                              (1 - (sa ^ sb), coef, total + cut),
                              "subnormal rest" if low else "small rest"))

    # Rests next to the smallest subnormal
    nines = 10**p - 1
    for sign in (0, 1):
        for b, c in (((1, 0), nines - 1), ((1, -1), nines // 10), ((1, -1), nines // 10 - 1),
                     ((5, -1), 5 * nines // 10), ((3, -1), 3 * nines // 10 - 1),
                     ((1, -2), nines // 100 - 1), ((1, 0), nines), ((6, -1), 6 * nines // 10)):
            ops.append(fma_finite(fmt, rm, (sign, nines, qmin), (0, *b), (1 - sign, c, qmin),
                                  "smallest subnormal"))
    return ops


@cocotb.test()
async def test_fma_cancellation(dut):
    """Effective subtractions that cancel to a small number, to a subnormal,
    to the smallest subnormal and to exact zero, every attribute. Each
    attribute takes two sets at the sweep length and one in CI."""
    rng = seeded("test_fma_cancellation", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        for rm in ALL_RM:
            for _ in range(sized(2, 1)):
                ops.extend(cancel_ops(rng, fmt, rm))
    _, fold = await run_ops(dut, "test_fma_cancellation", ops)
    missing = [name for name in ("exact zero sum", "subnormal result", "underflow")
               if not fold[name]]
    assert not missing, f"never reached {missing}"


def zero_operand(rng, fmt, sign, where):
    spec = FORMATS[fmt]
    q = {"low": spec.qmin, "high": spec.qmax}.get(where, rng.randrange(-30, 30))
    return (sign, 0, q)


@cocotb.test()
async def test_fma_zeros(dut):
    """Zero products and zero addends of both signs in every place and
    attribute, at middle and extreme exponents."""
    rng = seeded("test_fma_zeros", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p = spec.digits
        for rm in ALL_RM:
            for case in range(64):
                kinds = [(case >> shift) & 3 for shift in (0, 2, 4)]
                if all(kind >= 2 for kind in kinds):
                    continue
                operands = []
                for kind in kinds:
                    sign = kind & 1
                    if kind < 2:
                        operands.append(zero_operand(rng, fmt, sign,
                                                     rng.choice(("mid", "mid", "low", "high"))))
                    else:
                        count = rng.randrange(1, p + 1)
                        operands.append((sign, coef_of(rng, count),
                                         rng.randrange(-2 * p, 2 * p)))
                ops.append(fma_finite(fmt, rm, *operands, "zeros"))
            # The addend's value at the preferred exponent, padded as far as it fits
            for total in (-5, -p + 1, -p, -3 * p, 2 * spec.qmin, spec.qmax):
                qa, qb = split_exponent(rng, fmt, total)
                c = (rng.getrandbits(1), coef_of(rng, rng.randrange(1, p + 1)),
                     rng.randrange(-p, p))
                ops.append(fma_finite(fmt, rm, (rng.getrandbits(1), 0, qa),
                                      (rng.getrandbits(1), coef_of(rng, 3), qb), c,
                                      "zero product"))
            # The product at the zero addend's exponent, padded as far as it fits
            for qc in (-5, 0, 5, spec.qmin, spec.qmax):
                a = (rng.getrandbits(1), coef_of(rng, rng.randrange(1, p + 1)),
                     rng.randrange(-p, p))
                b = (rng.getrandbits(1), coef_of(rng, rng.randrange(1, p + 1)),
                     rng.randrange(-p, p))
                ops.append(fma_finite(fmt, rm, a, b, (rng.getrandbits(1), 0, qc), "zero addend"))
    _, fold = await run_ops(dut, "test_fma_zeros", ops)
    missing = [name for name in ("both zero", "zero product", "zero addend") if not fold[name]]
    assert not missing, f"never reached {missing}"


@cocotb.test()
async def test_fma_range(dut):
    """Products far above and below the format, overflow, fold-down, and a
    rounding carry into digit P + 1 at the top exponent. Each attribute
    takes six random products near each end at the sweep length and two in
    CI."""
    rng = seeded("test_fma_range", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p, qmin, qmax = spec.digits, spec.qmin, spec.qmax
        nines = 10**p - 1
        for rm in ALL_RM:
            for sign in range(4):
                sa, sc = sign >> 1, sign & 1
                # Rounding carry into digit P + 1 at qmax and one place lower
                for half in (5, 4, 6):
                    ops.append(fma_finite(fmt, rm, (sa, nines, qmax), (0, 1, 0),
                                          (sc, half, qmax - 1), "carry at qmax"))
                    ops.append(fma_finite(fmt, rm, (sa, nines, qmax - 1), (0, 1, 0),
                                          (sc, half, qmax - 2), "carry below qmax"))
                ops.append(fma_finite(fmt, rm, (sa, nines, qmax), (0, nines, -p),
                                      (sc, nines, qmax - p - 1), "nines at qmax"))
                # A product above the format that the addend brings back
                ops.append(fma_finite(fmt, rm, (sa, 1, qmax), (0, 1, p), (1 - sa, nines, qmax),
                                      "back into range"))
                ops.append(fma_finite(fmt, rm, (sa, 1, qmax), (0, 1, p), (sa, nines, qmax),
                                      "above range"))
                # Products far above and far below
                ops.append(fma_finite(fmt, rm, (sa, coef_of(rng, p), qmax), (0, 1, qmax),
                                      (sc, coef_of(rng, p), rng.randrange(qmin, qmax)), "far above"))
                ops.append(fma_finite(fmt, rm, (sa, coef_of(rng, p), qmin), (0, 1, qmin),
                                      (sc, coef_of(rng, p), rng.randrange(-20, 20)), "far below"))
                ops.append(fma_finite(fmt, rm, (sa, coef_of(rng, p), qmin), (0, 1, qmin),
                                      (sc, 0, rng.randrange(qmin, qmax)), "far below, zero"))
                ops.append(fma_finite(fmt, rm, (sa, coef_of(rng, p), qmin), (0, 1, qmin),
                                      (sc, coef_of(rng, rng.randrange(1, p)), qmin),
                                      "far below, subnormal"))
                ops.append(fma_finite(fmt, rm, (sa, coef_of(rng, p), qmin), (0, 1, -p),
                                      (sc, coef_of(rng, rng.randrange(1, p)), qmin),
                                      "below qmin"))
                # Fold-down of exact results above qmax
                for up in (1, p - 1, p):
                    ops.append(fma_finite(fmt, rm, (sa, 1, qmax), (0, 1, up), (sc, 0, qmax),
                                          "fold"))
                    ops.append(fma_finite(fmt, rm, (sa, 1, qmax), (0, 1, up), (sc, 0, 0),
                                          "fold to preferred"))
                ops.append(fma_finite(fmt, rm, (sa, 5, qmax), (0, 2, 0), (sa, 1, qmax),
                                      "fold sum"))
            for _ in range(sized(6, 2)):
                a, b = product_near(rng, fmt, qmax + rng.randrange(-2 * p, 2 * p))
                c = (rng.getrandbits(1), coef_of(rng, rng.randrange(1, p + 1)),
                     rng.randrange(qmax - 2 * p, qmax + 1))
                ops.append(fma_finite(fmt, rm, a, b, c, "near qmax"))
                a, b = product_near(rng, fmt, qmin - rng.randrange(0, 2 * p))
                c = (rng.getrandbits(1), coef_of(rng, rng.randrange(1, p + 1)),
                     rng.randrange(qmin, qmin + 2 * p))
                ops.append(fma_finite(fmt, rm, a, b, c, "near qmin"))
    _, fold = await run_ops(dut, "test_fma_range", ops)
    missing = [name for name in ("overflow", "underflow", "subnormal result") if not fold[name]]
    assert not missing, f"never reached {missing}"


@cocotb.test()
async def test_fma_specials(dut):
    """NaNs in each place, 0 x infinity with every addend kind, infinity
    minus infinity, and infinities with finite operands."""
    rng = seeded("test_fma_specials", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        spec = FORMATS[fmt]
        p = spec.digits

        def pick(kind, sign=None):
            sign = rng.getrandbits(1) if sign is None else sign
            if kind == "zero":
                return finite(fmt, sign, 0, rng.randrange(spec.qmin, spec.qmax + 1))
            if kind == "fin":
                return finite(fmt, sign, rand_coef(rng, p), rng.randrange(-50, 50))
            if kind == "inf":
                return special(fmt, INF, sign)
            if kind == "qnan":
                return special(fmt, QNAN, sign, rand_payload(rng, p))
            payload = int("9" * (p - 1)) if rng.random() < 0.3 else rand_payload(rng, p)
            return noncanonical(rng, fmt, special(fmt, SNAN, sign, payload))

        kinds = ("zero", "fin", "inf", "qnan", "snan")
        for ka in kinds:
            for kb in kinds:
                for kc in kinds:
                    ops.append(fma_op(fmt, rng.choice(ALL_RM), pick(ka), pick(kb), pick(kc),
                                      f"{ka} {kb} {kc}"))
        for rm in ALL_RM:
            for kc in kinds:
                ops.append(fma_op(fmt, rm, pick("zero"), pick("inf"), pick(kc), f"0 x inf + {kc}"))
                ops.append(fma_op(fmt, rm, pick("inf"), pick("zero"), pick(kc), f"inf x 0 + {kc}"))
            for sa in (0, 1):
                for sc in (0, 1):
                    ops.append(fma_op(fmt, rm, pick("inf", sa), pick("fin", 0), pick("inf", sc),
                                      "inf x fin + inf"))
                    ops.append(fma_op(fmt, rm, pick("fin", sa), pick("inf", 1), pick("inf", sc),
                                      "fin x inf + inf"))
                    ops.append(fma_op(fmt, rm, pick("fin", sa), pick("fin"), pick("inf", sc),
                                      "fin x fin + inf"))
    await run_ops(dut, "test_fma_specials", ops)


@cocotb.test()
async def test_fma_random(dut):
    """Random operands of every class in both formats and every attribute,
    a third of the addends cut from the product. The stream holds 800
    operations at the sweep length and 240 in CI."""
    rng = seeded("test_fma_random", dut._log)
    _, fold = await run_ops(dut, "test_fma_random", random_fma_ops(rng, sized(800, 200)))
    missing = [name for name in ("special", "zero product", "zero addend", "addend far above",
                                 "overlap", "addend far below", "effective subtraction",
                                 "effective addition", "overflow") if not fold[name]]
    assert not missing, f"random stream never reached {missing}"


@cocotb.test()
async def test_fma_mixed(dut):
    """Multiplies and FMAs of both formats back to back, each issued in the
    first cycle the multiplier is free, with other operations in every cycle.
    The stream holds 300 operations at the sweep length and 90 in CI."""
    rng = seeded("test_fma_mixed", dut._log)
    ops = []
    for _ in range(sized(300, 90)):
        ops.extend(random_fma_ops(rng, 1) if rng.random() < 0.5 else random_ops(rng, 1))
    await run_ops(dut, "test_fma_mixed", ops, gap=(0, 0), others=1.0)


@cocotb.test()
async def test_fma_flush(dut):
    """A trap flush of an FMA at E1, E2, an iteration and the last cycles
    before E4, each followed by an operation that must come out right. Each
    point is met 12 times at the sweep length and 4 times in CI."""
    rng = seeded("test_fma_flush", dut._log)
    ops = []
    for _ in range(sized(12, 4)):
        for fmt in (defs.FMT_D64, defs.FMT_D128):
            k = K[defs.OP_FMA, fmt]
            for at in (1, 2, 3, rng.randrange(4, k - 4), k - 4, k - 3, k - 2, k - 1):
                victim = random_fma_ops(rng, 1, (fmt,))[0]
                victim["flush"] = at
                ops.append(victim)
                ops.extend(random_fma_ops(rng, 1) if rng.random() < 0.7 else random_ops(rng, 1))
    await run_ops(dut, "test_fma_flush", ops)


# ----------------------------------------------------------------------------
# FMA case table
# ----------------------------------------------------------------------------
CASE_TABLE = Path(__file__).resolve().parents[2] / "tests" / "cases" / "dfma_cases.txt"
FORMAT_NAMES = {"D64": defs.FMT_D64, "D128": defs.FMT_D128}
RM_NAMES = {"RNE": defs.RM_RNE, "RTZ": defs.RM_RTZ, "RUP": defs.RM_RUP, "RDN": defs.RM_RDN,
            "RNA": defs.RM_RNA}
FLAG_NAMES = {"NX": NX, "UF": UF, "OF": OF, "DZ": 1 << defs.FLAG_DZ, "NV": NV}


def read_fma_cases():
    """Lines of <format> <attribute> <s0> <s1> <s2> <result> <flags> <note>.
    A missing table or a line that cannot be read fails the test."""
    if not CASE_TABLE.is_file():
        raise FileNotFoundError(f"{CASE_TABLE.name} is missing, so its cases cannot run")
    cases = []
    for number, line in enumerate(CASE_TABLE.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        where = f"{CASE_TABLE.name}:{number}"
        if len(fields) < 7 or fields[0] not in FORMAT_NAMES or fields[1] not in RM_NAMES:
            raise ValueError(f"{where}: cannot read {line!r}")
        flags = 0
        if fields[6] != "-":
            for name in fields[6].split("|"):
                if name not in FLAG_NAMES:
                    raise ValueError(f"{where}: unknown flag {name}")
                flags |= FLAG_NAMES[name]
        a, b, c, data = (int(text, 16) for text in fields[2:6])
        cases.append((FORMAT_NAMES[fields[0]], RM_NAMES[fields[1]], a, b, c, data, flags,
                      f"{where} {' '.join(fields[7:])}"))
    if not cases:
        raise ValueError(f"{CASE_TABLE.name} holds no case")
    return cases


@cocotb.test()
async def test_fma_case_table(dut):
    """Every line of the directed FMA case table, whose results come from an
    exact integer reference; the model must agree with the table too."""
    ops = []
    disagree = []
    for fmt, rm, a, b, c, data, flags, where in read_fma_cases():
        op = fma_op(fmt, rm, a, b, c, where)
        if (op["data"], op["flags"]) != (data, flags):
            disagree.append(f"{where}: model {op['data']:#x} flags {op['flags']:#x}, "
                            f"table {data:#x} flags {flags:#x}")
        op["data"], op["flags"] = data, flags
        ops.append(op)
    assert not disagree, f"{len(disagree)} table lines differ from the model: {disagree[:5]}"
    await run_ops(dut, "test_fma_case_table", ops, gap=(0, 0), others=0.2)


# ----------------------------------------------------------------------------
# Residue checks
# ----------------------------------------------------------------------------
CHK_DMUL = 1
CHK_DFMA = 2
CHK_PRODUCT = 4


@cocotb.test()
async def test_residue_clean(dut):
    """Cases that push the residue checks to their edges, none of which may
    raise dmul_chk_e6: every pair of coefficient lengths, all-nines
    products that fill every saved carry, zero and one coefficients,
    clamped addends, cancellation to exact zero, differences with and
    without a carry out of sum + 1, and specials."""
    rng = seeded("test_residue_clean", dut._log)
    ops = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        p = FORMATS[fmt].digits
        nines = 10**p - 1
        step = 1 if fmt == defs.FMT_D64 else 3
        for da in range(1, p + 1, step):
            for db in range(1, p + 1, step):
                ops.append(finite_pair(fmt, rng.choice(ALL_RM), (0, coef_of(rng, da), 0),
                                       (1, coef_of(rng, db), 0), f"lengths {da}x{db}"))
        for rm in ALL_RM:
            ops.append(finite_pair(fmt, rm, (0, nines, 0), (0, nines, 0), "nines"))
            ops.append(finite_pair(fmt, rm, (0, nines, 0), (1, 0, 0), "zero"))
            ops.append(finite_pair(fmt, rm, (1, 1, 0), (0, 1, 0), "ones"))
            ops.append(finite_pair(fmt, rm, (0, int("9" * (p - 1) + "8"), 0),
                                   (0, int("89" * (p // 2)), 0), "eights and nines"))
            for sign in (0, 1):
                # Addends far above the product clamp it to its sticky digit
                ops.append(fma_finite(fmt, rm, (0, nines, -3 * p), (0, nines, 0),
                                      (sign, nines, 0), "clamped"))
                ops.append(fma_finite(fmt, rm, (0, 0, 0), (0, nines, 0), (sign, nines, 0),
                                      "zero product"))
                # Cancellation to zero and differences on both sides of zero
                ops.append(fma_finite(fmt, rm, (0, nines, 0), (0, 1, 0), (1, nines, 0),
                                      "full cancellation"))
                ops.append(fma_finite(fmt, rm, (0, nines, 0), (sign, nines, 0),
                                      (1 - sign, nines, p), "difference"))
                ops.append(fma_finite(fmt, rm, (0, nines, 0), (sign, nines, 0),
                                      (1 - sign, 1, 2 * p - 1), "difference, addend larger"))
                ops.append(fma_finite(fmt, rm, (0, nines, 0), (sign, nines, 0),
                                      (1 - sign, nines, -p), "difference, addend below"))
                ops.append(fma_finite(fmt, rm, (0, nines, 0), (sign, nines, 0),
                                      (1 - sign, nines, -3 * p), "sticky addend"))
        for kind in (INF, QNAN, SNAN):
            ops.append(mul_op(fmt, defs.RM_RNE, special(fmt, kind, 0, 7), finite(fmt, 0, 3, 0)))
            ops.append(fma_op(fmt, defs.RM_RNE, finite(fmt, 0, nines, 0), special(fmt, kind, 1, 9),
                              finite(fmt, 0, nines, 0)))
    await run_ops(dut, "test_residue_clean", ops, gap=(0, 0), others=0.5)


class Fault:
    """One bit of one flop of the multiplier, flipped once, in the first cycle
    from `armed` on in which `when` holds for the unit's control state. The
    product and fold residues are read in their compare cycles, so that a
    test can show that the residue alone misses the fault."""

    CONTROL = ("dmul_run", "dmul_count", "dmul_last", "dmul_fold")

    def __init__(self, dut, path, bit, when, armed):
        handle = dut
        for name in path.split("."):
            handle = getattr(handle, name)
        self.handle = handle
        self.path = path
        self.bit = bit
        self.when = when
        self.armed = armed
        self.cycle = None
        self.control = {name: getattr(dut.u_dmul, name) for name in self.CONTROL}
        self.res = dut.u_dmul.u_res
        self.product_seen = None
        self.field_seen = None

    def state(self):
        return {name: int(handle.value) for name, handle in self.control.items()}

    def step(self, cycle):
        if cycle < self.armed:
            return
        state = self.state()
        if self.cycle is not None:
            res = self.res
            if int(res.res_last_q.value) and self.product_seen is None:
                self.product_seen = int(res.res_product.value) == int(res.res_prod.value)
            if int(res.res_sel_m_q.value) and self.field_seen is None:
                self.field_seen = int(res.res_wide.value) == int(res.res_expect.value)
            return
        if self.when(state):
            value = int(self.handle.value)
            self.handle.value = value ^ (1 << self.bit)
            self.cycle = cycle


class FaultBench(Bench):
    """Runs operations one after another, each with at most one fault, and
    keeps the faults in order of their operations."""

    def __init__(self, dut, rng):
        super().__init__(dut, rng)
        self.plan = []
        self.fault = self

    def step(self, cycle):
        for fault in self.plan:
            fault.step(cycle)


def run_at(count):
    return lambda state: state["dmul_run"] == 1 and state["dmul_count"] == count


def fold_at(step):
    return lambda state: (state["dmul_fold"] >> step) & 1 == 1


def first_run(fmt):
    return run_at(defs.LAT_DMUL34 - 4 - 6 if fmt == defs.FMT_D128 else 14)


async def run_faults(dut, key, cases):
    """cases: (op, path or None, bit, when, expected bits). Every operation
    is followed by a clean one, whose check must stay low."""
    rng = seeded(key + "/schedule", dut._log)
    bench = FaultBench(dut, rng)
    await bench.start()
    ops = []
    for case in cases:
        op, path, bit, when, expected = case[:5]
        op = dict(op, faulted=path is not None, expected=expected, fault=None,
                  cancel=case[5] if len(case) > 5 else None)
        ops.append(op)
        if path is not None:
            op["fault"] = (path, bit, when)
        clean = dict(mul_op(op["fmt"], defs.RM_RNE, finite(op["fmt"], 0, 7, 0),
                            finite(op["fmt"], 0, 8, 0)), expected=0, fault=None)
        ops.append(clean)
    t = bench.cycle + 2
    for op in ops:
        t += 2
        k = K[op["opcode"], op["fmt"]]
        bench.drive_e1[t + 1] = op
        bench.drive_e4[t + k] = op
        bench.valid_expected.add(t + k)
        bench.checks[t + k + PIPE_TAIL] = op
        op["valid"] = t + k
        if op.get("cancel") is not None:
            bench.flushes.add(t + k + op["cancel"])
        if op["fault"] is not None:
            path, bit, when = op["fault"]
            fault = Fault(dut, path, bit, when, t + 1)
            op["probe"] = fault
            bench.plan.append(fault)
        t += k
    await bench.run(key)
    alarms = dict(bench.alarms)
    problems = []
    for op in ops:
        got = alarms.pop(op["valid"] + 2, 0)
        probe = op.get("probe")
        if op["expected"] == CHK_PRODUCT:
            # A product that the fault changed also leaves the fold's product
            # field off its prediction
            op["expected"] = CHK_DMUL | (CHK_DFMA if probe and probe.product_seen is False else 0)
        where = f"{probe.path}[{probe.bit}]" if probe else "no fault"
        if probe is not None and probe.cycle is None:
            problems.append(f"{op['text']}: fault {where} never injected")
        elif got != op["expected"]:
            problems.append(f"{op['text']}: fault {where}, dmul_chk_e6 {got:02b}, "
                            f"expected {op['expected']:02b}")
        if probe is not None:
            dut._log.info("fault %s at cycle %s: dmul_chk_e6 %s, product residue %s, "
                          "fold residue %s", where, probe.cycle, format(got, "02b"),
                          {None: "not compared", True: "agrees", False: "differs"}[
                              probe.product_seen],
                          {None: "not compared", True: "agrees", False: "differs"}[
                              probe.field_seen])
    for cycle, value in sorted(alarms.items()):
        problems.append(f"dmul_chk_e6 {value:02b} in cycle {cycle}, which ends no operation")
    for text in problems:
        dut._log.error(text)
    assert not problems, f"{len(problems)} injection results differ"
    return ops


def full_mul(rng, fmt):
    p = FORMATS[fmt].digits
    return mul_op(fmt, defs.RM_RNE, finite(fmt, 0, coef_of(rng, p), 0),
                  finite(fmt, 1, coef_of(rng, p), 0))


def overlap_fma(rng, fmt):
    p = FORMATS[fmt].digits
    return fma_finite(fmt, defs.RM_RNE, (0, coef_of(rng, p), 0), (0, coef_of(rng, p), 0),
                      (rng.getrandbits(1), coef_of(rng, p), p), "overlap")


MULTIPLES = ("dmul_x1", "dmul_x2", "dmul_x3", "dmul_x4", "dmul_x5", "dmul_x6", "dmul_x7",
             "dmul_x8", "dmul_x9")


@cocotb.test()
async def test_residue_inject_product(dut):
    """One bit of the accumulator, its saved carries, the low digits, every
    multiple and the multiplier digits, flipped in the middle of the
    iterations of a multiply and of an FMA in both formats. Each must raise
    the DMUL bit in the operation's E6 cycle and nothing else."""
    rng = seeded("test_residue_inject_product", dut._log)
    cases = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        mid = run_at(8 if fmt == defs.FMT_D64 else 20)
        for make, expected in ((full_mul, CHK_DMUL), (overlap_fma, CHK_PRODUCT)):
            for path, bit in (("dmul_acc_sum", 4 * 10 + 1), ("dmul_acc_carry", 5),
                              ("dmul_low", 4 * 33), ("dmul_mplr", 4 * 30 + 2)):
                cases.append((make(rng, fmt), f"u_dmul.{path}", bit, mid, expected))
        for name in MULTIPLES:
            cases.append((full_mul(rng, fmt), f"u_dmul.{name}", 4 * 3 + 1, mid, CHK_DMUL))
        cases.append((overlap_fma(rng, fmt), "u_dmul.dmul_x7", 4 * 12, mid, CHK_PRODUCT))
    await run_faults(dut, "test_residue_inject_product", cases)


@cocotb.test()
async def test_residue_inject_held(dut):
    """Faults that the product residue cannot see. A multiplier whose digits
    1 to 9 are ones and whose digit 0 (taken in the multiples cycle) is zero
    uses the held 1x multiple nine times, so a flip in it changes the
    product by a multiple of 9. A multiplicand of residue 0 hides a flip in
    the multiplier digits. The held factor checks must raise DMUL while the
    product residue agrees."""
    cases = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        mid = run_at(8 if fmt == defs.FMT_D64 else 20)
        ones = mul_op(fmt, defs.RM_RNE, finite(fmt, 0, 123456789, 0),
                      finite(fmt, 0, 1111111110, 0), "ones multiplier")
        cases.append((ones, "u_dmul.dmul_x1", 4 * 2, first_run(fmt), CHK_DMUL))
        cases.append((ones, "u_dmul.dmul_x1", 4 * 5 + 3, first_run(fmt), CHK_DMUL))
        zero = mul_op(fmt, defs.RM_RNE, finite(fmt, 0, 181818, 0),
                      finite(fmt, 1, 123456789012345, 0), "residue 0 multiplicand")
        cases.append((zero, "u_dmul.dmul_mplr", 4 * 3 + 1, mid, CHK_DMUL))
        fma_zero = fma_finite(fmt, defs.RM_RNE, (0, 909, 0), (0, 1234567, 0), (1, 55, 3),
                              "residue 0 multiplicand")
        cases.append((fma_zero, "u_dmul.dmul_mplr", 4 * 2, first_run(fmt), CHK_DMUL))
    ops = await run_faults(dut, "test_residue_inject_held", cases)
    blind = [op["text"] for op in ops if op.get("probe") and op["probe"].product_seen is not True]
    assert not blind, f"the product residue already differs, so these prove nothing: {blind}"


@cocotb.test()
async def test_residue_inject_fold(dut):
    """One bit of the product field, the registered digit sums, the
    magnitude and the addend operand of the fold, and of the split register
    of each carry tree. The carry case flips the generate of node 80 under
    an addend of nines, which changes digit 81 from 9 to 0 without a carry
    out, so the fold residue agrees and only the carry tree copy sees it."""
    rng = seeded("test_residue_inject_fold", dut._log)
    cases = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        digit = 30 if fmt == defs.FMT_D64 else 40
        cases.append((overlap_fma(rng, fmt), "u_dmul.u_fold.fold_x", 4 * digit, fold_at(0),
                      CHK_DFMA))
        cases.append((overlap_fma(rng, fmt), "u_dmul.u_fold.fold_raw", 4 * digit + 2,
                      fold_at(1), CHK_DFMA))
        cases.append((overlap_fma(rng, fmt), "u_dmul.u_fold.fold_mag", 4 * digit + 1,
                      fold_at(2), CHK_DFMA))
        cases.append((overlap_fma(rng, fmt), "u_dmul.fma_ystar", 4 * (digit + 20) + 3, fold_at(0),
                      CHK_DFMA))
    nines = 10**34 - 1
    for path in ("u_dmul.u_fold.u_pfx.pfx_gen_reg", "u_dmul.u_fold.u_pfx_copy.pfx_gen_reg"):
        op = fma_finite(defs.FMT_D128, defs.RM_RNE, (0, 0, 0), (0, 5, 0), (0, nines, 0),
                        "nines addend")
        cases.append((op, path, 80, fold_at(1), CHK_DFMA))
    ops = await run_faults(dut, "test_residue_inject_fold", cases)
    main = [op for op in ops if op.get("probe") and op["probe"].path.endswith("u_pfx.pfx_gen_reg")]
    assert main and all(op["probe"].field_seen is True for op in main), \
        "the carry node case must be one that the fold residue misses"


@cocotb.test()
async def test_residue_inject_cancel(dut):
    """A fault that the checks find, in an operation that a flush cancels in
    its E4 or E5 cycle, must leave dmul_chk_e6 low, and the next operation
    must come out clean."""
    rng = seeded("test_residue_inject_cancel", dut._log)
    cases = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        mid = run_at(8 if fmt == defs.FMT_D64 else 20)
        for cancel in (0, 1):
            cases.append((full_mul(rng, fmt), "u_dmul.dmul_acc_sum", 4 * 10 + 1, mid, 0, cancel))
            cases.append((overlap_fma(rng, fmt), "u_dmul.u_fold.fold_mag", 4 * 30 + 1,
                          fold_at(2), 0, cancel))
    await run_faults(dut, "test_residue_inject_cancel", cases)
