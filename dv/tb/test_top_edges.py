# ============================================================================
# test_top_edges.py : alignment and rounding window edges of add and subtract
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.bench import open_bench
from rdq_tb.encodings import FMT, OP, RM, control_value
from rdq_tb.operands import (B128, D64, D128, NONCANONICAL_DECLETS, binary_word,
                             decimal_finite, decimal_with_declet)
from rdq_tb.program import (ATTRIBUTES, Case, arith, attribute_text, move_in,
                            read_out, write_control)

DECIMAL_FORMS = ((FMT.D64, D64), (FMT.D128, D128))
STATIC_ATTRIBUTES = ATTRIBUTES[:5]
DYNAMIC_ATTRIBUTES = ATTRIBUTES[5:]

# ----------------------------------------------------------------------------
# Binary128 fields
# ----------------------------------------------------------------------------
HIDDEN = 1 << 112
FRACTION_MASK = HIDDEN - 1
BIAS = 16383
MAX_FIELD = B128.max_biased - 1
LEAST_EXPONENT = -16494


# ----------------------------------------------------------------------------
# Encoding helpers
# ----------------------------------------------------------------------------
def negate(word, bits):
    return word ^ (1 << (bits - 1))


def binary_parts(sign, field, significand):
    """Encoding from the exponent field and the significand with its hidden
    bit, which must be absent exactly when the field is 0."""
    assert (field == 0) == (significand < HIDDEN)
    return binary_word(B128, sign, field, significand & FRACTION_MASK)


def binary_exact(sign, mantissa, exponent):
    """Encoding of mantissa x 2^exponent, None when it is not representable."""
    if mantissa == 0:
        return sign << 127
    shift = exponent - LEAST_EXPONENT
    if shift < 0:
        if mantissa & ((1 << -shift) - 1):
            return None
        units = mantissa >> -shift
    else:
        units = mantissa << shift
    width = units.bit_length()
    if width <= 113:
        return binary_word(B128, sign, 1 if width == 113 else 0, units & FRACTION_MASK)
    drop = width - 113
    if units & ((1 << drop) - 1) or drop + 1 > MAX_FIELD:
        return None
    return binary_word(B128, sign, drop + 1, (units >> drop) & FRACTION_MASK)


def with_junk_above(rng, fmt, word):
    """Decimal64 reads ignore register bits 127:64, so half of the decimal64
    operands carry random bits there."""
    if fmt == FMT.D64 and rng.random() < 0.5:
        return word | (rng.getrandbits(64) << 64)
    return word


def edge_attributes(index):
    """The five static attributes and one dynamic mode in rotation."""
    return list(STATIC_ATTRIBUTES) + [DYNAMIC_ATTRIBUTES[index % len(DYNAMIC_ATTRIBUTES)]]


def signed_case(rng, fmt, attribute, magnitude_a, magnitude_b, effective_sub, bits, name):
    """A case with random opcode and signs that give the wanted effective
    operation on the two magnitudes."""
    opcode = rng.choice((OP.ADD, OP.SUB))
    sign_a = rng.getrandbits(1)
    sign_b = sign_a ^ int(effective_sub) ^ int(opcode == OP.SUB)
    a = magnitude_a | (sign_a << (bits - 1))
    b = magnitude_b | (sign_b << (bits - 1))
    return Case(opcode, fmt, attribute, with_junk_above(rng, fmt, a),
                with_junk_above(rng, fmt, b), name)


def both_orders(rng, first, second):
    return (first, second) if rng.getrandbits(1) else (second, first)


def edge_program(cases, batch=12):
    """Operands and results share two registers per case, and all low half
    moves go ahead of the high ones. A high half move reads the register
    that its low half move wrote, so this order keeps issue from waiting a
    full pipeline latency on every operand."""
    def mode_of(case):
        rm, mode = case.attribute
        return mode if rm == RM.DYN else -1

    program = []
    ordered = sorted(cases, key=mode_of)
    current = None
    start = 0
    while start < len(ordered):
        mode = mode_of(ordered[start])
        group = [case for case in ordered[start:start + batch] if mode_of(case) == mode]
        start += len(group)
        if mode >= 0 and mode != current:
            program.append(write_control(control_value(0, 0, mode), note="dynamic mode"))
            current = mode
        for half in (0, 1):
            for index, case in enumerate(group):
                for reg, value in ((2 * index, case.a), (2 * index + 1, case.b)):
                    program.append(move_in(reg, value)[half])
        for index, case in enumerate(group):
            note = f"{case.name} {attribute_text(case.attribute)}"
            program.append(arith(case.opcode, case.fmt, case.attribute[0], 2 * index,
                                 2 * index + 1, 2 * index, note=note))
        for index in range(len(group)):
            program += read_out(2 * index)
    return program


async def run_cases(dut, name, cases, gap=0.05, ready=0.9):
    bench = await open_bench(dut, name, gap=gap, ready=ready)
    bench.log.info(f"CASES test={name} n={len(cases)}")
    await bench.run(edge_program(cases))
    await bench.finish()


# ----------------------------------------------------------------------------
# Decimal operand shapes
# ----------------------------------------------------------------------------
def decimal_tail(rng, form, style):
    """A coefficient of up to P digits for the smaller-exponent operand."""
    digits = form.digits
    top = 10 ** digits
    half = top // 2
    if style == "one":
        return 1
    if style == "nines":
        return top - 1
    if style == "half":
        return half
    if style == "below_half":
        return half - 1
    if style == "above_half":
        return half + 1
    if style == "four":
        return 4 * top // 10
    if style == "six":
        return 6 * top // 10
    if style == "full":
        return rng.randrange(top // 10, top)
    if style == "large":
        return rng.choice((8, 9)) * top // 10 + rng.randrange(top // 10)
    if style == "short":
        return rng.randrange(1, 10 ** rng.randint(1, digits - 1))
    if style == "ends_five":
        return rng.randrange(top // 100, top // 10) * 10 + 5
    if style == "ends_fifty":
        return rng.randrange(top // 1000, top // 100) * 100 + 50
    raise ValueError(style)


TAIL_STYLES = ("one", "nines", "half", "below_half", "above_half", "four", "six",
               "full", "large", "short", "ends_five", "ends_fifty")


def leading_coefficient(rng, form, lzc, style):
    """A coefficient with exactly lzc leading zero digits."""
    low = 10 ** (form.digits - lzc - 1)
    if style == "power":
        return low
    if style == "nines":
        return 10 * low - 1
    if style == "odd":
        return low + 1
    return rng.randrange(low, 10 * low)


LEAD_STYLES = ("power", "nines", "random", "odd")


def decimal_shifts(form, lzc):
    """Exponent differences around the left shift limit and the right shift
    positions of guard, round, sticky and the window edge."""
    digits = form.digits
    right = (0, 1, 2, 3, digits - 2, digits - 1, digits, digits + 1, digits + 2,
             digits + 3, 33, 34, 35, 36, 37, 38, 64, 255, 256, 257)
    amounts = {0, 1, 2, max(lzc - 1, 0), lzc, lzc + 1}
    amounts.update(lzc + shift for shift in right)
    return sorted(amounts)


def smaller_exponent(rng, form, shift, place):
    """Exponent of the smaller-exponent operand, None when the difference
    does not fit the format."""
    lowest, highest = form.qmin, form.qmax - shift
    if highest < lowest:
        return None
    if place == "bottom":
        return lowest
    if place == "top":
        return highest
    return max(lowest, min(highest, -shift // 2 + rng.randint(-form.digits, form.digits)))


def spoil_declet(rng, form, word):
    """Replace one declet with a non-canonical one, for a third of the calls."""
    if rng.random() < 0.33:
        return decimal_with_declet(form, word, rng.randrange(form.declets),
                                   rng.choice(NONCANONICAL_DECLETS))
    return word


def decimal_boundary_pair(rng, form, lzc, shift, tail_style, lead_style, place):
    q_small = smaller_exponent(rng, form, shift, place)
    if q_small is None:
        return None
    x = decimal_finite(form, 0, leading_coefficient(rng, form, lzc, lead_style), q_small + shift)
    y = decimal_finite(form, 0, decimal_tail(rng, form, tail_style), q_small)
    return x, y


# ----------------------------------------------------------------------------
# Binary operand shapes
# ----------------------------------------------------------------------------
def binary_significand(rng, style):
    if style == "power":
        return HIDDEN
    if style == "ones":
        return 2 * HIDDEN - 1
    if style == "odd":
        return HIDDEN + 1
    if style == "half":
        return HIDDEN | HIDDEN >> 1
    if style == "below_half":
        return HIDDEN + (HIDDEN >> 1) - 1
    if style == "sparse":
        return HIDDEN | 1 << rng.randrange(112)
    return HIDDEN | rng.getrandbits(112)


SIGNIFICAND_STYLES = ("power", "ones", "odd", "half", "below_half", "sparse", "random")

# Window bits 142 to 30 hold the significand, so a shift of 31 starts the
# sticky, 113 puts the top bit at 29 and 143 moves it below bit 0.
BINARY_SHIFTS = (0, 1, 2, 3, 4, 29, 30, 31, 32, 33, 110, 111, 112, 113, 114, 115,
                 116, 140, 141, 142, 143, 144, 145, 146, 200, 255, 256, 257, 1000,
                 16000, MAX_FIELD - 1)


def binary_boundary_pair(rng, shift, x_style, y_style, place):
    """Operands whose exponents, with subnormals counted as 1, differ by shift."""
    lowest, highest = shift + 1, MAX_FIELD
    if place == "bottom":
        field_x = lowest
    elif place == "top":
        field_x = highest
    else:
        field_x = max(lowest, min(highest, BIAS + rng.randint(-200, 200)))
    field_y = field_x - shift
    x = binary_parts(0, field_x, binary_significand(rng, x_style))
    if field_y == 1 and rng.random() < 0.4:
        y = binary_parts(0, 0, rng.randrange(1, HIDDEN))
    else:
        y = binary_parts(0, field_y, binary_significand(rng, y_style))
    return x, y


# ----------------------------------------------------------------------------
# Decimal alignment boundaries
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_decimal_shift_boundaries(dut):
    """Exponent differences 0, 1, 2, lzc-1, lzc, lzc+1 of the larger-exponent
    operand and right shifts up to P+3, across the 36-digit window edge and
    past 255, in both decimal formats with both effective operations."""
    rng = seeded("test_decimal_shift_boundaries")
    cases = []
    for fmt, form in DECIMAL_FORMS:
        digits = form.digits
        for lzc in (0, 1, 2, digits // 2, digits - 2, digits - 1):
            for shift in decimal_shifts(form, lzc):
                for index in range(3):
                    pair = decimal_boundary_pair(
                        rng, form, lzc, shift, rng.choice(TAIL_STYLES),
                        LEAD_STYLES[(shift + index) % len(LEAD_STYLES)],
                        ("middle", "bottom", "top")[index])
                    if pair is None:
                        continue
                    x, y = pair
                    for effective_sub in (False, True):
                        first, second = both_orders(rng, x, y)
                        cases.append(signed_case(
                            rng, fmt, rng.choice(ATTRIBUTES), first, second,
                            effective_sub, form.bits,
                            f"lzc={lzc} d={shift} {'sub' if effective_sub else 'add'}"))
    await run_cases(dut, "test_decimal_shift_boundaries", cases, gap=0.0, ready=1.0)


@cocotb.test()
async def test_decimal_zero_operands(dut):
    """A zero larger-exponent operand with differences up to the whole
    exponent range, so the other operand must come back exactly, and a zero
    smaller-exponent operand around the left shift limit."""
    rng = seeded("test_decimal_zero_operands")
    cases = []
    for fmt, form in DECIMAL_FORMS:
        span = form.qmax - form.qmin
        shifts = [1, 2, form.digits, form.digits + 2, 35, 36, 37, 127, 128, 255, 256, 257,
                  511, 512, 1023, 1024, 4095, 4096, span - 1, span]
        for index, shift in enumerate(s for s in shifts if s <= span):
            q_small = smaller_exponent(rng, form, shift, ("bottom", "middle", "top")[index % 3])
            zero = decimal_finite(form, 0, 0, q_small + shift)
            other = decimal_finite(form, 0, decimal_tail(rng, form, TAIL_STYLES[index % 12]),
                                   q_small)
            small_zero = decimal_finite(form, 0, 0, q_small)
            for attribute in edge_attributes(index):
                for effective_sub in (False, True):
                    first, second = both_orders(rng, zero, other)
                    cases.append(signed_case(rng, fmt, attribute, first, second, effective_sub,
                                             form.bits, f"zero X d={shift}"))
                first, second = both_orders(rng, zero, small_zero)
                cases.append(signed_case(rng, fmt, attribute, first, second, rng.getrandbits(1),
                                         form.bits, f"zero + zero d={shift}"))
        for lzc in (0, 1, form.digits // 2, form.digits - 1):
            for shift in sorted({max(lzc - 1, 0), lzc, lzc + 1, lzc + 2, 40, 300}):
                q_small = smaller_exponent(rng, form, shift, "middle")
                x = decimal_finite(form, 0, leading_coefficient(rng, form, lzc, "random"),
                                   q_small + shift)
                zero = decimal_finite(form, 0, 0, q_small)
                for attribute in edge_attributes(lzc + shift):
                    first, second = both_orders(rng, x, zero)
                    cases.append(signed_case(rng, fmt, attribute, first, second,
                                             rng.getrandbits(1), form.bits,
                                             f"zero Y lzc={lzc} d={shift}"))
    await run_cases(dut, "test_decimal_zero_operands", cases)


# ----------------------------------------------------------------------------
# Decimal result length, cancellation and ties
# ----------------------------------------------------------------------------
def decimal_length_pairs(form):
    """Sums of exactly P and P+1 digits on equal and near exponents."""
    top = 10 ** form.digits
    pairs = [("P digits", top - 2, 0, 1, 0), ("P digits halves", top // 2, 0, top // 2 - 1, 0),
             ("P+1 exact", top - 1, 0, 1, 0), ("P+1 round 1", top - 1, 0, 2, 0),
             ("P+1 round 4", top - 1, 0, 5, 0), ("P+1 tie even", top - 1, 0, 6, 0),
             ("P+1 tie odd", top - 1, 0, 16, 0), ("P+1 round 6", top - 1, 0, 7, 0),
             ("P+1 all nines", top - 1, 0, top - 1, 0),
             ("P+1 after left shift", top // 10 - 1, 1, top - 1, 0),
             ("P after left shift", top // 10 - 1, 1, 9, 0),
             ("P+1 carry to qmax", top - 1, form.qmax, 1, form.qmax)]
    return pairs


def decimal_cancel_tails(form):
    top = 10 ** form.digits
    half = top // 2
    return (1, 4, 5, 6, 15, 50, half - 1, half, half + 1, top // 10 + 5, top - 5, top - 1)


@cocotb.test()
async def test_decimal_cancellation_ties(dut):
    """Right shifts of 1 to P+3 against a power of ten, an odd coefficient
    and all nines, so that subtraction cancels one digit with and without
    sticky and addition carries, with ties and round digits 4, 5 and 6.
    Results of P and P+1 digits and full cancellation with exponents that
    differ complete the set."""
    rng = seeded("test_decimal_cancellation_ties")
    cases = []
    for fmt, form in DECIMAL_FORMS:
        digits = form.digits
        top = 10 ** digits
        for index, (label, ca, qa, cb, qb) in enumerate(decimal_length_pairs(form)):
            a = decimal_finite(form, 0, ca, qa)
            b = decimal_finite(form, 0, cb, qb)
            for attribute in edge_attributes(index):
                cases.append(Case(OP.ADD, fmt, attribute, a, b, label))
                cases.append(Case(OP.SUB, fmt, attribute, negate(b, form.bits),
                                  a, label + " negated"))

        count = 0
        for shift in (1, 2, 3, 4, digits - 1, digits, digits + 1, digits + 2, digits + 3):
            for tail in decimal_cancel_tails(form):
                q_small = rng.randint(-digits, digits)
                y = decimal_finite(form, 0, tail, q_small)
                power = decimal_finite(form, 0, top // 10, q_small + shift)
                for attribute in edge_attributes(count):
                    cases.append(Case(OP.SUB, fmt, attribute, power, y,
                                      f"power - tail d={shift}"))
                for lead in (top // 10 + 1, top - 1):
                    x = decimal_finite(form, 0, lead, q_small + shift)
                    first, second = both_orders(rng, x, y)
                    cases.append(signed_case(rng, fmt, rng.choice(ATTRIBUTES), first, second,
                                             rng.getrandbits(1), form.bits,
                                             f"lead {lead % 100} tail d={shift}"))
                count += 1

        # Full cancellation on unequal exponents
        for index in range(24):
            lzc = rng.randint(1, digits - 1)
            shift = rng.randint(1, lzc)
            coefficient = leading_coefficient(rng, form, lzc, LEAD_STYLES[index % 4])
            place = ("bottom", "top", "middle")[index % 3]
            q_small = smaller_exponent(rng, form, shift, place)
            x = decimal_finite(form, 0, coefficient, q_small + shift)
            y = decimal_finite(form, 0, coefficient * 10 ** shift, q_small)
            for attribute in edge_attributes(index):
                first, second = both_orders(rng, x, y)
                cases.append(signed_case(rng, fmt, attribute, first, second, True, form.bits,
                                         f"full cancel d={shift} {place}"))
    await run_cases(dut, "test_decimal_cancellation_ties", cases, gap=0.0, ready=1.0)


# ----------------------------------------------------------------------------
# Decimal exponent limits
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_decimal_exponent_limits(dut):
    """Sums at qmax that overflow or stay just finite under every attribute,
    and sums of operands at or near qmin whose results are subnormal or
    shortened toward qmin."""
    rng = seeded("test_decimal_exponent_limits")
    cases = []
    for fmt, form in DECIMAL_FORMS:
        digits = form.digits
        top = 10 ** digits
        qmax, qmin = form.qmax, form.qmin
        maximum = decimal_finite(form, 0, top - 1, qmax)
        top_pairs = [
            ("max + tie at guard", maximum, decimal_finite(form, 0, top // 2, qmax - digits)),
            ("max + below tie", maximum, decimal_finite(form, 0, top // 2 - 1, qmax - digits)),
            ("max + above tie", maximum, decimal_finite(form, 0, top // 2 + 1, qmax - digits)),
            ("max + round digit", maximum, decimal_finite(form, 0, 5, qmax - 1)),
            ("max + sticky only", maximum, decimal_finite(form, 0, 1, qmin)),
            ("max + nines d=P+3", maximum, decimal_finite(form, 0, top - 1, qmax - digits - 3)),
            ("short at qmax + tail", decimal_finite(form, 0, 1, qmax),
             decimal_finite(form, 0, top - 1, qmax - digits)),
            ("short at qmax + one", decimal_finite(form, 0, 1, qmax), decimal_finite(form, 0, 1, qmax - 1)),
            ("short at qmax + zero", decimal_finite(form, 0, 123, qmax), decimal_finite(form, 0, 0, qmin)),
            ("zero at qmax + max", decimal_finite(form, 0, 0, qmax), maximum),
            ("zero at qmax + tail", decimal_finite(form, 0, 0, qmax),
             decimal_finite(form, 0, top - 1, qmax - 1)),
            ("zero at qmax + zero", decimal_finite(form, 0, 0, qmax), decimal_finite(form, 0, 0, qmax)),
            ("half max + half max", decimal_finite(form, 0, top // 2, qmax),
             decimal_finite(form, 0, top // 2, qmax)),
            ("max - tiny", maximum, negate(decimal_finite(form, 0, 1, qmax - digits - 5), form.bits)),
        ]
        for index, (label, a, b) in enumerate(top_pairs):
            for attribute in edge_attributes(index):
                for sign in (0, 1):
                    sa = negate(a, form.bits) if sign else a
                    sb = negate(b, form.bits) if sign else b
                    cases.append(Case(OP.ADD, fmt, attribute, sa, sb, label))
                    cases.append(Case(OP.SUB, fmt, attribute, sb, negate(sa, form.bits),
                                      label + " by sub"))

        # Bottom of the range
        for shift in range(0, digits + 4):
            for index in range(3):
                lzc = (0, rng.randint(1, digits - 1), digits - 1)[index]
                x = decimal_finite(form, 0, leading_coefficient(rng, form, lzc, LEAD_STYLES[index]),
                                   qmin + shift)
                y = decimal_finite(form, 0, decimal_tail(rng, form, rng.choice(TAIL_STYLES)), qmin)
                for effective_sub in (False, True):
                    first, second = both_orders(rng, x, y)
                    cases.append(signed_case(rng, fmt, rng.choice(ATTRIBUTES), first, second,
                                             effective_sub, form.bits, f"qmin d={shift}"))
        bottom_pairs = [
            ("cancel to min subnormal", decimal_finite(form, 0, top // 10, qmin + 1),
             decimal_finite(form, 0, top - 1, qmin)),
            ("min normal - min subnormal", decimal_finite(form, 0, top // 10, qmin),
             decimal_finite(form, 0, 1, qmin)),
            ("max subnormal + min subnormal", decimal_finite(form, 0, top // 10 - 1, qmin),
             decimal_finite(form, 0, 1, qmin)),
            ("subnormal above qmin - qmin", decimal_finite(form, 0, 7, qmin + 3),
             decimal_finite(form, 0, 6999, qmin)),
            ("normal d=P+1 at bottom", decimal_finite(form, 0, top // 10, qmin + digits + 1),
             decimal_finite(form, 0, top // 2, qmin)),
            ("normal d=P+2 at bottom", decimal_finite(form, 0, top // 10, qmin + digits + 2),
             decimal_finite(form, 0, top // 2 + 1, qmin)),
        ]
        for index, (label, a, b) in enumerate(bottom_pairs):
            for attribute in edge_attributes(index):
                cases.append(Case(OP.SUB, fmt, attribute, a, b, label))
                cases.append(Case(OP.ADD, fmt, attribute, negate(b, form.bits), a, label + " by add"))
    await run_cases(dut, "test_decimal_exponent_limits", cases, gap=0.0, ready=1.0)


@cocotb.test()
async def test_decimal_noncanonical_shifts(dut):
    """Every non-canonical declet in the low, middle and top declet of either
    operand, and large coefficients in the 8/9 combination form, through
    the alignment boundaries."""
    rng = seeded("test_decimal_noncanonical_shifts")
    cases = []
    for fmt, form in DECIMAL_FORMS:
        digits = form.digits
        top = 10 ** digits
        for index, declet in enumerate(NONCANONICAL_DECLETS):
            for position in (0, form.declets // 2, form.declets - 1):
                lzc = rng.choice((0, 1, digits // 2))
                shift = rng.choice(decimal_shifts(form, lzc)[:14])
                pair = decimal_boundary_pair(rng, form, lzc, shift, "large", "random", "middle")
                x, y = pair
                if index % 2:
                    x = decimal_with_declet(form, x, position, declet)
                else:
                    y = decimal_with_declet(form, y, position, declet)
                first, second = both_orders(rng, x, y)
                cases.append(signed_case(rng, fmt, ATTRIBUTES[(index + position) % 10], first,
                                         second, bool(position % 2 ^ index % 2), form.bits,
                                         f"declet {declet:#05x} at {position} d={shift}"))
        for index in range(60):
            lzc = 0
            shift = rng.choice(decimal_shifts(form, lzc))
            q_small = smaller_exponent(rng, form, shift, "middle")
            if q_small is None:
                continue
            x = decimal_finite(form, 0, rng.choice((8, 9)) * top // 10 + rng.randrange(top // 10),
                               q_small + shift)
            y = spoil_declet(rng, form, decimal_finite(form, 0, decimal_tail(rng, form, "large"),
                                                       q_small))
            x = spoil_declet(rng, form, x)
            cases.append(signed_case(rng, fmt, ATTRIBUTES[index % 10], x, y, bool(index % 2),
                                     form.bits, f"leading 8/9 d={shift}"))
    await run_cases(dut, "test_decimal_noncanonical_shifts", cases, gap=0.0, ready=1.0)


# ----------------------------------------------------------------------------
# Binary128 alignment boundaries
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_binary_shift_boundaries(dut):
    """Exponent differences 0 to 4, around the first sticky bit, 112 to 116,
    140 to 146 and far beyond, with significands that are powers of two,
    all ones, half patterns and random, both effective operations."""
    rng = seeded("test_binary_shift_boundaries")
    cases = []
    for shift in BINARY_SHIFTS:
        for index in range(8):
            x_style = SIGNIFICAND_STYLES[index % len(SIGNIFICAND_STYLES)]
            y_style = rng.choice(SIGNIFICAND_STYLES)
            place = ("middle", "bottom", "top", "middle")[index % 4]
            x, y = binary_boundary_pair(rng, shift, x_style, y_style, place)
            first, second = both_orders(rng, x, y)
            cases.append(signed_case(rng, FMT.B128, rng.choice(ATTRIBUTES), first, second,
                                     bool(index % 2), 128,
                                     f"d={shift} {x_style}/{y_style} {place}"))
    # Sticky only: the smaller operand lies wholly below the round bit
    for index, shift in enumerate((115, 116, 117, 143, 144, 200, 5000)):
        for x_style in ("power", "ones", "odd"):
            x, y = binary_boundary_pair(rng, shift, x_style, "random", "middle")
            for attribute in edge_attributes(index):
                for effective_sub in (False, True):
                    cases.append(signed_case(rng, FMT.B128, attribute, x, y, effective_sub, 128,
                                             f"sticky only d={shift} {x_style}"))
    await run_cases(dut, "test_binary_shift_boundaries", cases, gap=0.0, ready=1.0)


def cancellation_pair(rng, depth, shift, field):
    """Operands at fields field and field - shift whose difference has
    depth leading zeros in the 113-bit significand of the larger one."""
    if shift == 0:
        difference = (1 << (112 - depth)) | rng.getrandbits(112 - depth)
        larger = HIDDEN + difference + rng.randrange(HIDDEN - difference)
        smaller = larger - difference
    elif depth == 0:
        # Without cancellation the difference must stay below 3 x 2^112, or
        # no smaller operand of the next exponent down reaches it.
        difference = rng.randrange(2 * HIDDEN, 3 * HIDDEN - 1)
        larger = rng.randint((HIDDEN + difference + 1) // 2, (2 * HIDDEN - 1 + difference) // 2)
        smaller = 2 * larger - difference
    else:
        difference = (1 << (113 - depth)) | rng.getrandbits(113 - depth)
        low = max(HIDDEN, (HIDDEN + difference + 1) // 2)
        high = min(2 * HIDDEN - 1, (2 * HIDDEN - 1 + difference) // 2)
        larger = rng.randint(low, high)
        smaller = 2 * larger - difference
    return binary_parts(0, field, larger), binary_parts(0, field - shift, smaller)


@cocotb.test()
async def test_binary_cancellation_depth(dut):
    """Massive cancellation to every leading-zero count, on a middle
    exponent and at the bottom where the result turns subnormal or lands
    exactly in the 2^emin binade, with exponent differences 0 and 1."""
    rng = seeded("test_binary_cancellation_depth")
    cases = []
    for depth in range(0, 114):
        for shift in (0, 1):
            if shift == 0 and not 1 <= depth <= 112:
                continue
            lowest = 1 + shift
            fields = {BIAS + rng.randint(-64, 64), max(lowest, depth), max(lowest, depth + 1),
                      max(lowest, rng.randint(1, max(depth, 1)))}
            for field in sorted(fields):
                x, y = cancellation_pair(rng, depth, shift, field)
                first, second = both_orders(rng, x, y)
                cases.append(signed_case(rng, FMT.B128, ATTRIBUTES[(depth + field) % 10], first,
                                         second, True, 128,
                                         f"cancel depth={depth} d={shift} field={field}"))

    # Exactly 2^emin
    emin = binary_parts(0, 1, HIDDEN)
    count = 0
    while count < 40:
        units = rng.randrange(1, 1 << rng.randint(2, 140))
        larger = binary_exact(0, HIDDEN + units, LEAST_EXPONENT)
        smaller = binary_exact(0, units, LEAST_EXPONENT)
        if larger is None or smaller is None:
            continue
        first, second = both_orders(rng, larger, smaller)
        cases.append(signed_case(rng, FMT.B128, ATTRIBUTES[count % 10], first, second, True,
                                 128, "difference 2^emin"))
        complement = binary_exact(0, HIDDEN - (units % HIDDEN or 1), LEAST_EXPONENT)
        addend = binary_exact(0, units % HIDDEN or 1, LEAST_EXPONENT)
        cases.append(signed_case(rng, FMT.B128, ATTRIBUTES[(count + 3) % 10], complement, addend,
                                 False, 128, "sum 2^emin"))
        count += 1
    for attribute in ATTRIBUTES:
        cases.append(Case(OP.SUB, FMT.B128, attribute, binary_parts(0, 2, HIDDEN), emin,
                          "2^(emin+1) - 2^emin"))
        cases.append(Case(OP.ADD, FMT.B128, attribute, emin, 1 << 127, "2^emin + -0"))
    await run_cases(dut, "test_binary_cancellation_depth", cases, gap=0.0, ready=1.0)


@cocotb.test()
async def test_binary_subnormal_edges(dut):
    """Subnormal sums that carry into the normal range, normal differences
    that fall below it, and the first exponents at which a subnormal
    addend can round, under every attribute."""
    rng = seeded("test_binary_subnormal_edges")
    cases = []
    index = 0
    for _ in range(30):
        a = rng.randrange(1, HIDDEN)
        b = rng.choice((HIDDEN - a, HIDDEN - a + rng.randrange(a), rng.randrange(1, HIDDEN)))
        b = min(max(b, 1), HIDDEN - 1)
        for attribute in edge_attributes(index):
            cases.append(signed_case(rng, FMT.B128, attribute, binary_parts(0, 0, a),
                                     binary_parts(0, 0, b), rng.random() < 0.3, 128,
                                     "subnormal + subnormal"))
        index += 1
    for field_x, field_y in ((1, 1), (2, 1), (2, 2), (3, 1), (1, 0), (2, 0)):
        for _ in range(6):
            x = binary_parts(0, field_x, binary_significand(rng, rng.choice(SIGNIFICAND_STYLES)))
            y = binary_parts(0, field_y, binary_significand(rng, rng.choice(SIGNIFICAND_STYLES))
                             if field_y else rng.randrange(1, HIDDEN))
            for attribute in edge_attributes(index):
                first, second = both_orders(rng, x, y)
                cases.append(signed_case(rng, FMT.B128, attribute, first, second, True, 128,
                                         f"normal - normal fields {field_x},{field_y}"))
            index += 1
    # A subnormal addend first reaches the round bit once the larger
    # exponent field is 114, so the results here are the lowest that round.
    for field in (113, 114, 115, 116, 117):
        for x_style in ("power", "ones", "random"):
            x = binary_parts(0, field, binary_significand(rng, x_style))
            for y_units in (1, 3, HIDDEN - 1, (HIDDEN >> 1) + 1):
                y = binary_parts(0, 0, y_units)
                for attribute in edge_attributes(index):
                    cases.append(signed_case(rng, FMT.B128, attribute, x, y, rng.getrandbits(1),
                                             128, f"field {field} + subnormal {y_units:#x}"))
                index += 1
    await run_cases(dut, "test_binary_subnormal_edges", cases, gap=0.0, ready=1.0)


@cocotb.test()
async def test_binary_overflow(dut):
    """Overflow at the top exponent by carry, by rounding at a tie, above
    and below a tie and by sticky alone, of both signs, under every
    attribute."""
    cases = []
    maximum = binary_parts(0, MAX_FIELD, 2 * HIDDEN - 1)
    pairs = [
        ("max + max", maximum, maximum),
        ("1.5 top + 1.5 top", binary_parts(0, MAX_FIELD, HIDDEN | HIDDEN >> 1),
         binary_parts(0, MAX_FIELD, HIDDEN | HIDDEN >> 1)),
        ("power top + power top", binary_parts(0, MAX_FIELD, HIDDEN),
         binary_parts(0, MAX_FIELD, HIDDEN)),
        ("max + half ulp", maximum, binary_parts(0, MAX_FIELD - 113, HIDDEN)),
        ("max + below half ulp", maximum, binary_parts(0, MAX_FIELD - 114, 2 * HIDDEN - 1)),
        ("max + above half ulp", maximum, binary_parts(0, MAX_FIELD - 113, HIDDEN + 1)),
        ("max + sticky", maximum, binary_parts(0, MAX_FIELD - 200, HIDDEN)),
        ("max + ulp", maximum, binary_parts(0, MAX_FIELD - 112, HIDDEN)),
        ("max - ulp", maximum, binary_parts(1, MAX_FIELD - 112, HIDDEN)),
        ("max - sticky", maximum, binary_parts(1, MAX_FIELD - 300, HIDDEN | 5)),
        ("below max + half ulp", binary_parts(0, MAX_FIELD, 2 * HIDDEN - 2),
         binary_parts(0, MAX_FIELD - 113, HIDDEN)),
    ]
    for index, (label, a, b) in enumerate(pairs):
        for attribute in ATTRIBUTES:
            for sign in (0, 1):
                sa = negate(a, 128) if sign else a
                sb = negate(b, 128) if sign else b
                cases.append(Case(OP.ADD, FMT.B128, attribute, sa, sb, label))
                cases.append(Case(OP.SUB, FMT.B128, attribute, sa, negate(sb, 128),
                                  label + " by sub"))
    await run_cases(dut, "test_binary_overflow", cases, gap=0.0, ready=1.0)


# ----------------------------------------------------------------------------
# Exact zero sign
# ----------------------------------------------------------------------------
def zero_sign_pairs(fmt):
    if fmt == FMT.B128:
        bits = 128
        values = [("1", binary_parts(0, BIAS, HIDDEN)),
                  ("random", binary_parts(0, BIAS + 77, HIDDEN | 0x1234_5678_9ABC)),
                  ("subnormal", binary_parts(0, 0, 0x3_0000_0001)),
                  ("max", binary_parts(0, MAX_FIELD, 2 * HIDDEN - 1)),
                  ("min normal", binary_parts(0, 1, HIDDEN))]
        zeros = [("0", 0)]
        equal = []
    else:
        form = D64 if fmt == FMT.D64 else D128
        bits = form.bits
        top = 10 ** form.digits
        values = [("1", decimal_finite(form, 0, 1, 0)),
                  ("full", decimal_finite(form, 0, top - 3, -5)),
                  ("subnormal", decimal_finite(form, 0, 4321, form.qmin)),
                  ("max", decimal_finite(form, 0, top - 1, form.qmax))]
        zeros = [("0E0", decimal_finite(form, 0, 0, 0)),
                 ("0Eqmin", decimal_finite(form, 0, 0, form.qmin)),
                 ("0Eqmax", decimal_finite(form, 0, 0, form.qmax))]
        equal = [("10E0 vs 1E1", decimal_finite(form, 0, 10, 0), decimal_finite(form, 0, 1, 1)),
                 ("1E(P-1) vs 10^(P-1)E0", decimal_finite(form, 0, top // 10, 0),
                  decimal_finite(form, 0, 1, form.digits - 1)),
                 ("at qmin and above", decimal_finite(form, 0, 500, form.qmin),
                  decimal_finite(form, 0, 5, form.qmin + 2))]
    pairs = []
    for name, x in values:
        minus = negate(x, bits)
        pairs += [(OP.SUB, x, x, f"{name} - {name}"), (OP.ADD, minus, x, f"-{name} + {name}"),
                  (OP.ADD, x, minus, f"{name} + -{name}"),
                  (OP.SUB, minus, minus, f"-{name} - -{name}")]
    for name, x, y in equal:
        pairs += [(OP.SUB, x, y, name), (OP.SUB, negate(y, bits), negate(x, bits), "-" + name),
                  (OP.ADD, x, negate(y, bits), name + " by add")]
    for name_a, za in zeros:
        for name_b, zb in zeros:
            plus_a, minus_a = za, negate(za, bits)
            plus_b, minus_b = zb, negate(zb, bits)
            pairs += [(OP.ADD, plus_a, minus_b, f"+{name_a} + -{name_b}"),
                      (OP.ADD, minus_a, plus_b, f"-{name_a} + +{name_b}"),
                      (OP.ADD, minus_a, minus_b, f"-{name_a} + -{name_b}"),
                      (OP.ADD, plus_a, plus_b, f"+{name_a} + +{name_b}"),
                      (OP.SUB, minus_a, plus_b, f"-{name_a} - +{name_b}"),
                      (OP.SUB, plus_a, plus_b, f"+{name_a} - +{name_b}"),
                      (OP.SUB, minus_a, minus_b, f"-{name_a} - -{name_b}"),
                      (OP.SUB, plus_a, minus_b, f"+{name_a} - -{name_b}")]
    return pairs


@cocotb.test()
async def test_exact_zero_sign(dut):
    """x - x, (-x) + x and every sum and difference of signed zeros, on equal
    and unequal exponents, in every format under every attribute."""
    cases = []
    for fmt in (FMT.D64, FMT.D128, FMT.B128):
        for index, (opcode, a, b, label) in enumerate(zero_sign_pairs(fmt)):
            for attribute in edge_attributes(index):
                cases.append(Case(opcode, fmt, attribute, a, b, label))
    await run_cases(dut, "test_exact_zero_sign", cases, gap=0.0, ready=1.0)


# ----------------------------------------------------------------------------
# Back to back
# ----------------------------------------------------------------------------
def chain_constants(fmt):
    """Operands for a dependent chain that walks through the window edges:
    a power of ten or two, a sticky-only tiny value, a half ulp, the
    largest finite value and a zero far away."""
    if fmt == FMT.B128:
        return [binary_parts(0, BIAS, HIDDEN), binary_parts(0, BIAS - 300, HIDDEN | 3),
                binary_parts(0, BIAS - 113, HIDDEN), binary_parts(0, MAX_FIELD, 2 * HIDDEN - 1),
                binary_word(B128, 1, 0, 0), binary_parts(0, 0, 0x7_0000_0005),
                binary_parts(0, 1, HIDDEN), binary_parts(1, BIAS - 1, 2 * HIDDEN - 1)]
    form = D64 if fmt == FMT.D64 else D128
    digits = form.digits
    top = 10 ** digits
    return [decimal_finite(form, 0, top // 10, 0), decimal_finite(form, 0, 3, -digits - 6),
            decimal_finite(form, 0, 5, -digits), decimal_finite(form, 0, top - 1, form.qmax),
            decimal_finite(form, 1, 0, form.qmin), decimal_finite(form, 0, 42, form.qmin),
            decimal_finite(form, 0, top - 1, -digits + 1), decimal_finite(form, 1, 1, 0)]


# Each step reads the previous result as src0 and a constant or the previous
# result again as src1, so every step is forwarded from the one before it.
CHAIN_STEPS = (
    (OP.SUB, 1), (OP.ADD, 2), (OP.SUB, None), (OP.ADD, 4), (OP.ADD, 7), (OP.SUB, 6),
    (OP.ADD, 5), (OP.SUB, 0), (OP.ADD, 3), (OP.ADD, None), (OP.SUB, None), (OP.ADD, 0),
)


@cocotb.test()
async def test_dependent_edge_chains(dut):
    """Chains of dependent edge operations in each format and attribute,
    each result forwarded into the next, with the intermediate results kept
    in their own registers and read back."""
    bench = await open_bench(dut, "test_dependent_edge_chains", gap=0.0, ready=1.0)
    rng = seeded("test_dependent_edge_chains")
    for round_index in range(4):
        for fmt in (FMT.D64, FMT.D128, FMT.B128):
            program = []
            for reg, value in enumerate(chain_constants(fmt)):
                program += move_in(reg, with_junk_above(rng, fmt, value))
            program += move_in(8, with_junk_above(rng, fmt, chain_constants(fmt)[0]))
            mode = rng.randint(0, 4)
            program.append(write_control(control_value(0, 0, mode), note="chain mode"))
            source = 8
            for step, (opcode, constant) in enumerate(CHAIN_STEPS):
                rm = rng.choice((RM.RNE, RM.RTZ, RM.RUP, RM.RDN, RM.RNA, RM.DYN))
                destination = 9 + step
                second = source if constant is None else constant
                program.append(arith(opcode, fmt, rm, source, second, destination,
                                     note=f"chain step {step}"))
                source = destination
            # Same destination each step, so every step also overwrites its source
            program += move_in(24, chain_constants(fmt)[0])
            for step, (opcode, constant) in enumerate(CHAIN_STEPS):
                second = 24 if constant is None else constant
                program.append(arith(opcode, fmt, ATTRIBUTES[step % 5][0], 24, second, 24,
                                     note=f"in-place step {step}"))
                program += read_out(24) if round_index % 2 else []
            for reg in range(9, 9 + len(CHAIN_STEPS)):
                program += read_out(reg)
            program += read_out(24)
            await bench.run(program, settle=4)
    await bench.finish()


def stream_operands(rng):
    """Edge operands of all three formats in registers 0 to 15."""
    named = []
    for fmt, form in DECIMAL_FORMS:
        top = 10 ** form.digits
        for value in (decimal_finite(form, 0, top // 10, 2), decimal_finite(form, 1, top - 1, 0),
                      decimal_finite(form, 0, top // 2, 2 - form.digits),
                      decimal_finite(form, 0, 0, form.qmax),
                      decimal_finite(form, 1, 77, form.qmin)):
            named.append((fmt, with_junk_above(rng, fmt, value)))
    for value in (binary_parts(0, BIAS, HIDDEN), binary_parts(1, BIAS - 1, 2 * HIDDEN - 1),
                  binary_parts(0, BIAS - 113, HIDDEN), binary_parts(0, 0, 1),
                  binary_parts(1, 1, HIDDEN + 9), binary_parts(0, MAX_FIELD, 2 * HIDDEN - 1)):
        named.append((FMT.B128, value))
    return named


@cocotb.test()
async def test_independent_edge_stream(dut):
    """Independent edge operations of mixed formats offered every cycle,
    every result read back before its register is reused."""
    bench = await open_bench(dut, "test_independent_edge_stream", gap=0.0, ready=1.0)
    rng = seeded("test_independent_edge_stream")
    named = stream_operands(rng)
    program = []
    for reg, (_, value) in enumerate(named):
        program += move_in(reg, value)
    await bench.run(program, settle=4)

    by_format = {}
    for reg, (fmt, _) in enumerate(named):
        by_format.setdefault(fmt, []).append(reg)
    jobs = []
    for fmt, regs in by_format.items():
        for first in regs:
            for second in regs:
                for opcode in (OP.ADD, OP.SUB):
                    jobs.append((fmt, opcode, first, second))
    rng.shuffle(jobs)
    for attribute_round in range(2):
        for start in range(0, len(jobs), 16):
            group = jobs[start:start + 16]
            program = []
            for offset, (fmt, opcode, first, second) in enumerate(group):
                rm = (start + offset + attribute_round * 3) % 5
                program.append(arith(opcode, fmt, rm, first, second, 16 + offset,
                                     note="stream"))
            for offset in range(len(group)):
                program += read_out(16 + offset)
            bench.push(program)
        await bench.drain(settle=4)
    await bench.finish()


# ----------------------------------------------------------------------------
# Random boundary cases
# ----------------------------------------------------------------------------
def random_boundary_case(rng):
    fmt = rng.choice((FMT.D64, FMT.D128, FMT.B128))
    attribute = rng.choice(ATTRIBUTES)
    effective_sub = rng.random() < 0.55
    if fmt == FMT.B128:
        shift = rng.choice(BINARY_SHIFTS + tuple(range(0, 4)))
        shift = min(MAX_FIELD - 1, max(0, shift + rng.choice((0, 0, 0, -1, 1))))
        x, y = binary_boundary_pair(rng, shift, rng.choice(SIGNIFICAND_STYLES),
                                    rng.choice(SIGNIFICAND_STYLES),
                                    rng.choice(("middle", "middle", "bottom", "top")))
        bits, label = 128, f"random B128 d={shift}"
    else:
        form = D64 if fmt == FMT.D64 else D128
        lzc = rng.choice((0, 0, 1, rng.randrange(form.digits), form.digits - 1))
        shift = rng.choice(decimal_shifts(form, lzc))
        pair = decimal_boundary_pair(rng, form, lzc, shift, rng.choice(TAIL_STYLES),
                                     rng.choice(LEAD_STYLES),
                                     rng.choice(("middle", "middle", "bottom", "top")))
        if pair is None:
            return None
        x, y = (spoil_declet(rng, form, word) for word in pair)
        bits, label = form.bits, f"random {'D64' if fmt == FMT.D64 else 'D128'} lzc={lzc} d={shift}"
    first, second = both_orders(rng, x, y)
    return signed_case(rng, fmt, attribute, first, second, effective_sub, bits, label)


@cocotb.test()
async def test_random_boundaries(dut):
    """Random operands drawn around the alignment boundaries of all three
    formats, with random attributes, under issue gaps and retire
    backpressure."""
    rng = seeded("test_random_boundaries")
    cases = []
    while len(cases) < 1200:
        case = random_boundary_case(rng)
        if case is not None:
            cases.append(case)
    await run_cases(dut, "test_random_boundaries", cases, gap=0.1, ready=0.8)
