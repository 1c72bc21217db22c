# ============================================================================
# test_div_fault.py : residue check fault injection on the divide engine
# ============================================================================
# Built with RDQ_FAULT_RUN, so that the datapath assertions stay out. Each
# operation gets one bit inverted by a deposit on a divider flop, and the
# bench checks that div_chk_e6 reports it in that operation's E6 cycle and
# in no other cycle. A flip of a quotient or root bit is seen through the
# running sum of the selected digits even where the divide or root relation
# aliases, so only a cancelled operation expects no report.

import math

import cocotb

import bdivref
from divbench import ALL_RM, LAT_DIV, K_DIV, DivOp, Timeline, b128, start
from rdq_model import defs
from rdq_model.decfmt import DEC64, DEC128, FINITE, DecRecord, decode, encode
from rdq_model.seeding import seeded

DIV = defs.OP_DIV
SQRT = defs.OP_SQRT
DDIV_BIT = 0b01
BDIV_BIT = 0b10
FORMS = {defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}

# Schedules of rdq_ddiv.v and rdq_bdiv.v: steps, and the bundle count
DEC_ITERS = {(DIV, defs.FMT_D128): 36, (DIV, defs.FMT_D64): 18,
             (SQRT, defs.FMT_D128): 34, (SQRT, defs.FMT_D64): 16}
DEC_LAST = {defs.FMT_D128: 40, defs.FMT_D64: 20}
BIN_LAST = 58
MULT_W = 140
DDIV = "u_div.u_ddiv."
BDIV = "u_div.u_bdiv."


class Case:
    """One operation and one flip. count is the divider's cycle count in
    which the bits are inverted, in every flop group of paths."""

    def __init__(self, op, paths, bits, count, expect, note, result_ok=False, cancel=None):
        self.op = op
        self.paths = paths
        self.bits = bits
        self.count = count
        self.expect = expect
        self.note = note
        self.result_ok = result_ok
        self.cancel = cancel


# ----------------------------------------------------------------------------
# Operands and predictions
# ----------------------------------------------------------------------------
def dec_operand(rng, fmt):
    form = FORMS[fmt]
    coef = rng.randrange(10 ** (form.digits - 1), 10 ** form.digits)
    return coef, encode(form, DecRecord(FINITE, 0, coef, rng.randrange(-30, 30)))


def dec_root(fmt, coef, word):
    """The truncated root as the decimal divider holds it, a window integer
    whose last digit sits at window digit 1."""
    q = decode(FORMS[fmt], word).exponent
    length = len(str(coef))
    norm = coef * 10 ** (34 - length)
    odd = (q + length - 1) % 2
    target = norm * (10 if odd else 1) * (10 ** 37 if fmt == defs.FMT_D128 else 10)
    return 10 * math.isqrt(target // 100)


def bin_normal(rng):
    exp = rng.randrange(16383 - 100, 16383 + 100)
    frac = rng.getrandbits(112)
    return (1 << 112) | frac, exp, b128(0, exp, frac)


def bin_root(sig, exp):
    """The truncated root as the binary divider holds it, in units of 2^-116."""
    odd = exp % 2 == 0
    return math.isqrt((sig * (8 if odd else 4)) << 116)


def root_flip(root, unit, decimal, candidates):
    """A bit whose flip in both root registers must fail the check, whether
    the uncorrected root is root or root + unit. The relation moves by
    delta (2 S + delta), and delta is a unit modulo the check, so it fails
    unless 2 S + delta is 0 modulo the check. A bit whose digit differs
    across root - unit, root and root + unit is skipped."""
    modulus = 9 if decimal else 15
    for bit in candidates:
        if decimal:
            place, weight = divmod(bit, 4)
            scale = 10 ** place
            digit = (root // scale) % 10
            delta = (-1 if (digit >> weight) & 1 else 1) * (1 << weight) * scale
        else:
            scale = 1 << bit
            delta = -scale if (root >> bit) & 1 else scale
        if len({(root + shift) // scale for shift in (-unit, 0, unit)}) != 1:
            continue
        if all((2 * raw + delta) % modulus for raw in (root, root + unit)):
            return bit
    return None


def root_alias(root, unit, decimal, candidates, raw_up):
    """A bit whose flip in both root registers leaves the root relation
    unchanged when the uncorrected root is root + raw_up * unit: the change
    delta has 2 raw + delta equal to 0 modulo the check. The flipped digit
    must be the same across root - unit, root and root + unit, so that delta
    does not depend on the register picked."""
    modulus = 9 if decimal else 15
    raw = root + raw_up * unit
    for bit in candidates:
        if decimal:
            place, weight = divmod(bit, 4)
            scale = 10 ** place
            digit = (root // scale) % 10
            delta = (-1 if (digit >> weight) & 1 else 1) * (1 << weight) * scale
        else:
            scale = 1 << bit
            delta = -scale if (root >> bit) & 1 else scale
        if len({(root + shift) // scale for shift in (-unit, 0, unit)}) != 1:
            continue
        if (2 * raw + delta) % modulus == 0:
            return bit
    return None


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
def flip(path, bits):
    def action(dut):
        handle = dut
        for name in path.split("."):
            handle = getattr(handle, name)
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value
    return action


async def run_cases(dut, cases, name, rng):
    timeline = Timeline()
    issue = 0
    for case in cases:
        timeline.add(case.op, issue)
        case.op.chk_expect = case.expect
        case.op.faulty = not case.result_ok
        for path in case.paths:
            timeline.hook(issue + 3 + case.count, flip(path, case.bits))
        if case.cancel is not None:
            timeline.cancel(issue + K_DIV[case.op.fmt] + case.cancel)
        issue += LAT_DIV[case.op.fmt] + 2 + rng.randrange(3)
    for case in cases:
        dut._log.info(f"{case.note:52s} count {case.count:2d}, expects {case.expect:02b}")
    await timeline.run(dut, name)
    reported = sum(1 for case in cases if case.expect)
    dut._log.info("%s: %d flips, %d reports expected and seen, %d predicted silent", name,
                  len(cases), reported, len(cases) - reported)


# ----------------------------------------------------------------------------
# Decimal cases
# ----------------------------------------------------------------------------
def decimal_cases(rng, fmt):
    cases = []
    label = "d128" if fmt == defs.FMT_D128 else "d64"
    iters = DEC_ITERS[DIV, fmt]
    root_iters = DEC_ITERS[SQRT, fmt]
    last = DEC_LAST[fmt]
    lead = 35 if fmt == defs.FMT_D128 else 17

    def divide(zero_mod9=False):
        while True:
            _, a = dec_operand(rng, fmt)
            coef_b, b = dec_operand(rng, fmt)
            if (coef_b % 9 == 0) == zero_mod9:
                return DivOp(DIV, rng.choice(ALL_RM), a, b, fmt=fmt)

    def root():
        coef, a = dec_operand(rng, fmt)
        return DivOp(SQRT, rng.choice(ALL_RM), a, fmt=fmt), coef, a

    rem_dig = [DDIV + "ddiv_rem_dig_it"]
    rem_car = [DDIV + "ddiv_rem_car_it"]
    quo_pair = [DDIV + "ddiv_quo_it", DDIV + "ddiv_quom_it"]

    # Remainder digits and carries, during the steps and after the last
    for count in (1, iters // 2, iters, last - 1):
        cases.append(Case(divide(), rem_dig, [4 * 5 + count % 4], count, DDIV_BIT,
                          f"{label} divide remainder digit"))
    cases.append(Case(divide(), rem_car, [9], iters // 2, DDIV_BIT,
                      f"{label} divide remainder carry"))
    for count in (1, root_iters // 2, root_iters):
        cases.append(Case(root()[0], rem_dig, [4 * 7 + 2], count, DDIV_BIT,
                          f"{label} root remainder digit"))
    cases.append(Case(root()[0], rem_car, [11], root_iters // 2, DDIV_BIT,
                      f"{label} root remainder carry"))

    # Quotient and quotient - 1 at one digit, after the steps. A divisor
    # that is 0 modulo 9 hides the flip from the divide relation, and the
    # digit sum still sees it.
    place = lead - 5
    for bit in range(4):
        cases.append(Case(divide(), quo_pair, [4 * place + bit], last - 1, DDIV_BIT,
                          f"{label} quotient digit {place} bit {bit}"))
    cases.append(Case(divide(zero_mod9=True), quo_pair, [4 * place], last - 1, DDIV_BIT,
                      f"{label} quotient digit, divisor 0 modulo 9"))

    # The remainder sign that picks the quotient, in the cycle it picks it
    for _ in range(2):
        cases.append(Case(divide(), [DDIV + "ddiv_rem_neg_t2"], [0], last, DDIV_BIT,
                          f"{label} quotient select"))

    # Root and root - 1 at one digit, after the steps and the decimal64 move
    for _ in range(4):
        op, coef, word = root()
        value = dec_root(fmt, coef, word)
        bit = root_flip(value, 10, True, range(4 * (lead - 1), 4 * (lead - 12), -1))
        assert bit is not None, "no root digit to flip"
        cases.append(Case(op, quo_pair, [bit], last - 1, DDIV_BIT,
                          f"{label} root digit {bit // 4} bit {bit % 4}"))

    # Held operands after their last use, which leave the result right
    cases.append(Case(divide(), [DDIV + "ddiv_norm1_e3"], [4 * 30], iters // 2, DDIV_BIT,
                      f"{label} held divisor", result_ok=True))
    cases.append(Case(divide(), [DDIV + "ddiv_norm0_e3"], [4 * 31 + 1], 3, DDIV_BIT,
                      f"{label} held dividend", result_ok=True))
    cases.append(Case(root()[0], [DDIV + "ddiv_norm0_e3"], [4 * 28 + 2], root_iters // 2,
                      DDIV_BIT, f"{label} held radicand", result_ok=True))
    for factor in (1, 5, 9):
        bit = (factor - 1) * MULT_W + 4 * 12
        cases.append(Case(divide(), [DDIV + "ddiv_mult_it"], [bit], iters + 1, DDIV_BIT,
                          f"{label} multiple {factor} after its last use", result_ok=True))

    # Multiples while the steps use them
    for factor in range(1, 10):
        bit = (factor - 1) * MULT_W + 4 * (3 + factor) + factor % 4
        cases.append(Case(divide(), [DDIV + "ddiv_mult_it"], [bit], iters // 2, DDIV_BIT,
                          f"{label} multiple {factor} during the steps"))

    # A cancel in the hand-over cycle or in E5 drops the report
    for delay in (0, 1):
        cases.append(Case(divide(), rem_dig, [4 * 6], iters // 2, 0,
                          f"{label} divide remainder digit, cancel at E4 + {delay}",
                          cancel=delay))
    return cases


# ----------------------------------------------------------------------------
# Binary cases
# ----------------------------------------------------------------------------
def binary_cases(rng):
    cases = []

    def divide():
        while True:
            _, _, a = bin_normal(rng)
            sig_b, _, b = bin_normal(rng)
            if sig_b % 15:
                return DivOp(DIV, rng.choice(ALL_RM), a, b)

    def root():
        sig, exp, a = bin_normal(rng)
        return DivOp(SQRT, rng.choice(ALL_RM), a), sig, exp

    ws = [BDIV + "bdiv_ws"]
    wc = [BDIV + "bdiv_wc"]
    q_pair = [BDIV + "bdiv_q", BDIV + "bdiv_qm"]

    # Remainder sum and carry, during the steps and after the last
    for count in (0, 29, BIN_LAST - 1, BIN_LAST):
        cases.append(Case(divide(), ws, [40 + count % 4], count, BDIV_BIT,
                          "b128 divide remainder sum"))
    for bit in (41, 86):
        cases.append(Case(divide(), wc, [bit], 29, BDIV_BIT, "b128 divide remainder carry"))
    for count in (2, 30, BIN_LAST):
        cases.append(Case(root()[0], ws, [50 + count % 4], count, BDIV_BIT,
                          "b128 root remainder sum"))
    cases.append(Case(root()[0], wc, [63], 30, BDIV_BIT, "b128 root remainder carry"))

    # Quotient and quotient - 1, root and root - 1, after the steps
    for bit in (100, 101, 102, 103):
        cases.append(Case(divide(), q_pair, [bit], BIN_LAST, BDIV_BIT,
                          f"b128 quotient bit {bit}"))
    for _ in range(4):
        op, sig, exp = root()
        bit = root_flip(bin_root(sig, exp), 1, False, range(110, 80, -1))
        assert bit is not None, "no root bit to flip"
        cases.append(Case(op, q_pair, [bit], BIN_LAST, BDIV_BIT, f"b128 root bit {bit}"))

    # Held divisor during the steps, and after its last use
    cases.append(Case(divide(), [BDIV + "bdiv_d"], [60], 29, BDIV_BIT,
                      "b128 held divisor during the steps"))
    cases.append(Case(divide(), [BDIV + "bdiv_d"], [61], BIN_LAST, BDIV_BIT,
                      "b128 held divisor after its last use", result_ok=True))

    # A cancel in the hand-over cycle or in E5 drops the report
    for delay in (0, 1):
        cases.append(Case(divide(), ws, [44], 29, 0,
                          f"b128 divide remainder sum, cancel at E4 + {delay}", cancel=delay))
    return cases


# ----------------------------------------------------------------------------
# Capture-cycle and aliasing cases
# ----------------------------------------------------------------------------
def capture_cases(rng):
    """A held operand flipped in the cycle the divider first reads it,
    which is also the cycle the check used to take its residue. The result
    is wrong and the report is expected."""
    cases = []
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        label = "d128" if fmt == defs.FMT_D128 else "d64"
        for name, operand in (("divisor", "ddiv_norm1_e3"), ("dividend", "ddiv_norm0_e3"),
                              ("radicand", "ddiv_norm0_e3")):
            _, a = dec_operand(rng, fmt)
            _, b = dec_operand(rng, fmt)
            if name == "radicand":
                op = DivOp(SQRT, rng.choice(ALL_RM), a, fmt=fmt)
            else:
                op = DivOp(DIV, rng.choice(ALL_RM), a, b, fmt=fmt)
            # The flip moves the operand by 2^weight units of its digit, which
            # is never 0 modulo 9, so the operand the divider reads differs
            # from the one the reference took.
            weight = rng.randrange(4)
            cases.append(Case(op, [DDIV + operand], [4 * 21 + weight], 0, DDIV_BIT,
                              f"{label} held {name} in its capture cycle"))

    for _ in range(2):
        _, _, a = bin_normal(rng)
        _, _, b = bin_normal(rng)
        # Bits 4 to 115 hold the significand below its leading one, and a
        # flip moves it by a power of 2, never 0 modulo 15
        bit = rng.randrange(4, 116)
        cases.append(Case(DivOp(DIV, rng.choice(ALL_RM), a, b), [BDIV + "bdiv_d"], [bit], 0,
                          BDIV_BIT, "b128 held divisor in its first step"))
    return cases


def alias_cases(rng):
    """Quotient and root flips that the divide and root relations cannot
    see: a divisor 0 modulo the check, or 2 S + delta 0 modulo the check.
    Each root case aliases for one of the two possible uncorrected roots,
    alternately the truncated root and the one above it."""
    cases = []
    quo_pair = [DDIV + "ddiv_quo_it", DDIV + "ddiv_quom_it"]
    q_pair = [BDIV + "bdiv_q", BDIV + "bdiv_qm"]
    for fmt in (defs.FMT_D64, defs.FMT_D128):
        label = "d128" if fmt == defs.FMT_D128 else "d64"
        iters = DEC_ITERS[DIV, fmt]
        last = DEC_LAST[fmt]
        lead = 35 if fmt == defs.FMT_D128 else 17

        def divide():
            while True:
                _, a = dec_operand(rng, fmt)
                coef_b, b = dec_operand(rng, fmt)
                if coef_b % 9 == 0:
                    return DivOp(DIV, rng.choice(ALL_RM), a, b, fmt=fmt)

        # Digit 5 holds a digit selected several steps before the flip
        for count in (iters // 2, last - 1):
            for bit in (0, 3):
                cases.append(Case(divide(), quo_pair, [4 * 5 + bit], count, DDIV_BIT,
                                  f"{label} quotient digit 5 bit {bit}, divisor 0 mod 9"))

        for index in range(4):
            while True:
                coef, word = dec_operand(rng, fmt)
                value = dec_root(fmt, coef, word)
                bit = root_alias(value, 10, True, range(4 * (lead - 1), 4 * (lead - 12), -1),
                                 index % 2)
                if bit is not None:
                    break
            op = DivOp(SQRT, rng.choice(ALL_RM), word, fmt=fmt)
            cases.append(Case(op, quo_pair, [bit], last - 1, DDIV_BIT,
                              f"{label} root digit {bit // 4} bit {bit % 4}, 2S aliasing"))

    def bin_divide():
        while True:
            _, _, a = bin_normal(rng)
            sig_b, _, b = bin_normal(rng)
            if sig_b % 15 == 0:
                return DivOp(DIV, rng.choice(ALL_RM), a, b)

    # At count 29 the digits sit at bit 56 and up, so bit 100 is settled
    for count in (29, BIN_LAST):
        for bit in (100, 103):
            cases.append(Case(bin_divide(), q_pair, [bit], count, BDIV_BIT,
                              f"b128 quotient bit {bit}, divisor 0 mod 15"))

    for index in range(4):
        while True:
            sig, exp, a = bin_normal(rng)
            bit = root_alias(bin_root(sig, exp), 1, False, range(110, 80, -1), index % 2)
            if bit is not None:
                break
        cases.append(Case(DivOp(SQRT, rng.choice(ALL_RM), a), q_pair, [bit], BIN_LAST,
                          BDIV_BIT, f"b128 root bit {bit}, 2S aliasing"))
    return cases


# ----------------------------------------------------------------------------
# Root register bits below the digit place
# ----------------------------------------------------------------------------
def root_free_flip(sig, exp, flip):
    """Runs the binary root with one bit of Q or QM inverted ahead of a step
    and returns (wrong, relation, digit_sum): whether the root differs from
    the fault-free one, and whether the root relation and the digit-sum
    compare of the tail move, both modulo 15."""
    odd = exp % 2 == 0
    x = sig * (8 if odd else 4)
    start = bdivref.root_start(x >> (bdivref.FRAC - 10))

    def root(flip):
        digits = []
        q, qm, w = bdivref.run(sig, 0, True, odd, flip=flip, digits=digits)
        quot = (qm if w < 0 else q) % (1 << bdivref.FRAC)
        raw = quot + int(w < 0)
        total = (start << 112) + sum(digit << (114 - 2 * count)
                                     for count, digit in enumerate(digits, start=2))
        return quot, (x << 116) - raw * raw - w, raw - total

    good, _, _ = root(None)
    quot, relation, digit_sum = root(flip)
    return quot != good, relation % 15 != 0, digit_sum % 15 != 0


def free_bit_cases(rng):
    """A bit below the digit place of the root registers feeds the remainder
    through 2S in every step until the digits reach it, and the OR of the
    digits can then absorb it. The root relation moves by the remainder
    error alone, which is 0 modulo 15 for about one flip in fifteen. The
    first case repeats the campaign flip into bdiv_qm bit 59 that ended
    silent, and the others are drawn so that the tail relations stay
    unchanged and the root is wrong."""
    sqrt_rtz = DivOp(SQRT, defs.RM_RTZ, 0x400bfb6c24755eb444fe15b70ab0d12a)
    cases = [Case(sqrt_rtz, [BDIV + "bdiv_qm"], [59], 14, BDIV_BIT,
                  "b128 root qm bit 59 below the digits")]
    found = {"q": 0, "qm": 0}
    while min(found.values()) < 3:
        sig, exp, a = bin_normal(rng)
        count = rng.randrange(4, 40)
        name = rng.choice(("q", "qm"))
        place = 114 - 2 * count
        bit = rng.randrange(max(place - 40, 0), place - 2)
        wrong, relation, digit_sum = root_free_flip(sig, exp, (count, name, bit))
        if not wrong or relation or digit_sum or found[name] == 3:
            continue
        found[name] += 1
        cases.append(Case(DivOp(SQRT, rng.choice(ALL_RM), a), [BDIV + "bdiv_" + name], [bit],
                          count, BDIV_BIT, f"b128 root {name} bit {bit} below the digits"))
    return cases


def free_digit_cases():
    """The same flips in the decimal root, where a digit below the place
    feeds 2S and is replaced when the steps reach it. These two were found
    by a sweep of such flips, with a wrong root and both tail relations
    unchanged modulo 9."""
    return [
        Case(DivOp(SQRT, defs.RM_RTZ, 0x3dd739ff76971d07, fmt=defs.FMT_D64),
             [DDIV + "ddiv_quom_it"], [100], 5, DDIV_BIT, "d64 root qm digit 25 bit 0"),
        Case(DivOp(SQRT, defs.RM_RNA, 0x2eaf1f259e1d8bcf, fmt=defs.FMT_D64),
             [DDIV + "ddiv_quom_it"], [107], 7, DDIV_BIT, "d64 root qm digit 26 bit 3"),
    ]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_div_fault_decimal(dut):
    """Flips in every covered flop group of the decimal divider, decimal64
    and decimal128, divide and square root."""
    rng = seeded("test_div_fault_decimal", dut._log)
    await start(dut)
    cases = decimal_cases(rng, defs.FMT_D64) + decimal_cases(rng, defs.FMT_D128)
    await run_cases(dut, cases, "decimal flips", rng)


@cocotb.test()
async def test_div_fault_binary(dut):
    """Flips in every covered flop group of the binary divider."""
    rng = seeded("test_div_fault_binary", dut._log)
    await start(dut)
    await run_cases(dut, binary_cases(rng), "binary flips", rng)


@cocotb.test()
async def test_div_fault_capture(dut):
    """Held operands of both dividers flipped in the cycle they are first
    read."""
    rng = seeded("test_div_fault_capture", dut._log)
    await start(dut)
    await run_cases(dut, capture_cases(rng), "capture-cycle flips", rng)


@cocotb.test()
async def test_div_fault_alias(dut):
    """Quotient and root flips that the divide and root relations alias."""
    rng = seeded("test_div_fault_alias", dut._log)
    await start(dut)
    await run_cases(dut, alias_cases(rng), "aliasing flips", rng)


@cocotb.test()
async def test_div_fault_free_bits(dut):
    """Root register bits below the digit place, which feed the remainder
    and leave no trace in the tail relations."""
    rng = seeded("test_div_fault_free_bits", dut._log)
    await start(dut)
    await run_cases(dut, free_bit_cases(rng), "free root bit flips", rng)


@cocotb.test()
async def test_div_fault_free_digits_decimal(dut):
    """Decimal root register digits below the digit place. The decimal
    check has no step compare, so these flips end with no report."""
    rng = seeded("test_div_fault_free_digits_decimal", dut._log)
    await start(dut)
    await run_cases(dut, free_digit_cases(), "free decimal root digit flips", rng)
