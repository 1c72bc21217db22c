# ============================================================================
# test_top_datapath.py : operand patterns for the arithmetic datapaths
# ============================================================================

from fractions import Fraction
from math import isqrt

import cocotb

from rdq_model import ops
from rdq_model.seeding import seeded

from rdq_tb.bench import open_bench
from rdq_tb.encodings import (DECIMAL_FORMATS, FMT, FORMAT_NAMES, NV, NX, OF, OP, OPCODE_NAMES,
                              RADIX_CONVERSIONS, RM, UF, flag_text)
from rdq_tb.fused import classify, deliver, fma_result, sqrt_result
from rdq_tb.operands import (B64, B128, D32, D64, D128, binary_below, binary_exact_value,
                             binary_word, decimal_finite, floor_log2, floor_log10, grid_below)
from rdq_tb.program import (ATTRIBUTES, Case, Instr, attribute_text, case_program, move_in,
                            read_out, source_count)

MASK64 = (1 << 64) - 1
FORMS = {FMT.D32: D32, FMT.D64: D64, FMT.D128: D128, FMT.B64: B64, FMT.B128: B128}
DECIMAL = (FMT.D32, FMT.D64, FMT.D128)
STATIC = ATTRIBUTES[:5]
TWO = Fraction(2)
TEN = Fraction(10)

# Random cases added to each directed list
SWEEP = 40

HIDDEN = 1 << 112
FRACTION = HIDDEN - 1
BIAS = 16383


# ----------------------------------------------------------------------------
# Values by the specification
# ----------------------------------------------------------------------------
def rounding_of(attribute):
    rm, mode = attribute
    return mode if rm == RM.DYN else rm


def round_to_integer(value, rm):
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest == 0:
        return floor
    up = {RM.RTZ: value < 0, RM.RUP: True, RM.RDN: False}.get(rm)
    if up is None:
        if rest != Fraction(1, 2):
            up = rest > Fraction(1, 2)
        else:
            up = floor % 2 == 1 if rm == RM.RNE else value > 0
    return floor + 1 if up else floor


def binary_round(form, value, rm):
    """A non-zero rational rounded to a binary format, with tininess
    detected after rounding."""
    sign = int(value < 0)
    precision = form.fraction + 1
    bias = (1 << (form.exponent - 1)) - 1

    def significand(place):
        return abs(round_to_integer(value / TWO ** place, rm))

    leading = floor_log2(abs(value))
    unbounded = significand(leading - precision + 1) * TWO ** (leading - precision + 1)
    tiny = unbounded < TWO ** (1 - bias)
    place = max(leading, 1 - bias) - precision + 1
    kept = significand(place)
    inexact = kept * TWO ** place != abs(value)
    if kept >> precision:
        kept >>= 1
        place += 1
    if place + precision - 1 > bias:
        if rm in (RM.RNE, RM.RNA) or rm == (RM.RDN if sign else RM.RUP):
            return binary_word(form, sign, form.max_biased, 0), OF | NX
        return binary_word(form, sign, form.max_biased - 1, (1 << form.fraction) - 1), OF | NX
    flags = (NX | (UF if tiny else 0)) if inexact else 0
    if kept >> form.fraction:
        biased = place + precision - 1 + bias
        return binary_word(form, sign, biased, kept & ((1 << form.fraction) - 1)), flags
    return binary_word(form, sign, 0, kept), flags


def decimal_round(form, value, rm, preferred):
    """A non-zero rational rounded to a decimal format. A value that does
    not end within three digits below the format's precision gets a sticky
    digit there."""
    scale = form.digits + 2 - floor_log10(abs(value))
    scaled = abs(value) * TEN ** scale
    coefficient = scaled.numerator // scaled.denominator
    if coefficient != scaled:
        coefficient, scale = coefficient * 10 + 1, scale + 1
    return deliver(form, rm, int(value < 0), coefficient, -scale, preferred)


def rounded(fmt, value, rm, preferred=0):
    if fmt in DECIMAL:
        return decimal_round(FORMS[fmt], value, rm, preferred)
    return binary_round(FORMS[fmt], value, rm)


def binary_root(value, rm):
    """The root is cut far below the last kept bit, and a half is added to
    an inexact one, which keeps it on the same side of every rounding
    boundary as the true root."""
    scale = 2 * (130 - floor_log2(value) // 2)
    scaled = value * TWO ** scale
    root = isqrt(scaled.numerator // scaled.denominator)
    inexact = root * root != scaled
    return binary_round(B128, (root + Fraction(int(inexact), 2)) / TWO ** (scale // 2), rm)


def zero(fmt, sign, exponent=0):
    form = FORMS[fmt]
    if fmt in DECIMAL:
        return decimal_finite(form, sign, 0, min(max(exponent, form.qmin), form.qmax))
    return sign << (form.bits - 1)


def operand(fmt, word):
    """Sign, exact value and decimal exponent of a finite operand, or None."""
    form = FORMS[fmt]
    if fmt in DECIMAL:
        datum = classify(form, word)
        if datum.kind != "finite":
            return None
        value = datum.coefficient * TEN ** datum.exponent
        return datum.sign, -value if datum.sign else value, datum.exponent
    word &= (1 << form.bits) - 1
    if (word >> form.fraction) & form.max_biased == form.max_biased:
        return None
    return word >> (form.bits - 1), binary_exact_value(form, word), 0


def integer_result(opcode, value, rm):
    low, high = (-(1 << 63), (1 << 63) - 1) if opcode == OP.CVTFS else (0, MASK64)
    integer = round_to_integer(value, rm)
    if not low <= integer <= high:
        return None, NV, (high if integer > high else low) & MASK64
    return None, NX if integer != value else 0, integer & MASK64


def spec_outcome(case):
    """(result, flags, host) of a case by the specification, or None for
    the cases this table leaves to the model alone: NaN and infinite
    operands, a zero divisor and a negative binary square root."""
    rm = rounding_of(case.attribute)
    opcode, fmt = case.opcode, case.fmt
    if fmt in DECIMAL_FORMATS and opcode == OP.FMA:
        return (*fma_result(FORMS[fmt], rm, case.a, case.b, case.c), None)
    if fmt in DECIMAL_FORMATS and opcode == OP.SQRT:
        return (*sqrt_result(FORMS[fmt], rm, case.a), None)
    if opcode in (OP.CVTSF, OP.CVTUF):
        integer = case.host & MASK64
        if opcode == OP.CVTSF and integer >> 63:
            integer -= 1 << 64
        if integer == 0:
            return zero(fmt, 0), 0, None
        return (*rounded(fmt, Fraction(integer), rm), None)

    values = [operand(fmt, word) for word in (case.a, case.b, case.c)[:source_count(opcode)]]
    if None in values:
        return None
    sign, value, exponent = values[0]
    if opcode in (OP.CVTFS, OP.CVTFU):
        return integer_result(opcode, value, rm)
    if opcode in RADIX_CONVERSIONS:
        target = RADIX_CONVERSIONS[opcode]
        return (zero(target, sign), 0, None) if value == 0 else (*rounded(target, value, rm), None)
    if opcode == OP.SQRT:
        if value < 0:
            return None
        return (zero(fmt, sign), 0, None) if value == 0 else (*binary_root(value, rm), None)

    other_sign, other, other_exponent = values[1]
    if opcode in (OP.CMPQ, OP.CMPS):
        return None, 0, (0 if value == other else 1 if value < other else 2)
    if opcode == OP.MUL:
        total, preferred = value * other, exponent + other_exponent
    elif opcode == OP.DIV:
        if other == 0:
            return None
        total, preferred = value / other, exponent - other_exponent
    else:
        preferred = min(exponent, other_exponent)
        if opcode == OP.SUB:
            other, other_sign = -other, other_sign ^ 1
        elif opcode == OP.FMA:
            preferred = min(exponent + other_exponent, values[2][2])
            sign, value = sign ^ other_sign, value * other
            other_sign, other, _ = values[2]
        if value + other == 0:
            same = value == 0 and sign == other_sign
            return zero(fmt, sign if same else int(rm == RM.RDN), preferred), 0, None
        total, other_sign = value + other, sign
    if total == 0:
        return zero(fmt, sign ^ other_sign, preferred), 0, None
    return (*rounded(fmt, total, rm, preferred), None)


def stimulus(case):
    words = (case.a, case.b, case.c)[:source_count(case.opcode)]
    operands = " ".join(f"{word:#x}" for word in words)
    host = f" host={case.host:#x}" if case.opcode in (OP.CVTSF, OP.CVTUF) else ""
    return (f"{OPCODE_NAMES[case.opcode]} {FORMAT_NAMES[case.fmt]} {attribute_text(case.attribute)} "
            f"{operands}{host} [{case.name}]")


def outcome_text(result, flags, host):
    value = f"host={host:#x}" if host is not None else f"{result:#x}"
    return f"{value} {flag_text(flags)}"


def spec_disagreements(cases):
    """Cases in which the model, which the scoreboard follows, and the
    specification give different results."""
    lines = []
    for case in cases:
        wanted = spec_outcome(case)
        if wanted is None:
            continue
        seen = ops.execute(case.opcode, case.fmt, rounding_of(case.attribute),
                           case.a, case.b, case.c, case.host)
        if (seen.result, seen.flags, seen.host) != wanted:
            lines.append(f"{stimulus(case)}: specification {outcome_text(*wanted)}, "
                         f"model {outcome_text(seen.result, seen.flags, seen.host)}")
    return lines


async def run_cases(dut, name, cases, gap=0.0, ready=1.0):
    """Run the cases through the block and check the model's value of each
    against the specification's."""
    disagreements = spec_disagreements(cases)
    bench = await open_bench(dut, name, gap=gap, ready=ready)
    bench.log.info(f"CASES {name} {len(cases)} cases, {len(disagreements)} differ from the specification")
    for line in disagreements:
        bench.log.error(f"SPEC {line}")
    await bench.run(case_program(cases))
    await bench.finish()
    assert bench.scoreboard.accepted >= len(cases)
    assert not disagreements, \
        f"{len(disagreements)} model values differ from the specification, first: {disagreements[0]}"


# ----------------------------------------------------------------------------
# Binary128 significand patterns
# ----------------------------------------------------------------------------
def repeated(digit):
    return int(digit * 28, 16)


PATTERNS = {"ones": FRACTION, "x5": repeated("5"), "xA": repeated("A"), "x3": repeated("3"),
            "x6": repeated("6"), "xC": repeated("C"), "x9": repeated("9"), "one": 0}
PATTERN_LIST = list(PATTERNS.items())
ROOT_TWO = isqrt(1 << 225)


def pattern(index):
    return PATTERN_LIST[index % len(PATTERN_LIST)][1]


# Bits below the last kept place of a product
TAILS = ("zero", "lsb", "below_half", "half", "above_half", "all")


def b128(significand, exponent=0, sign=0):
    """Normal binary128 from a significand in [2^112, 2^113)."""
    return binary_word(B128, sign, exponent + BIAS, significand & FRACTION)


def tail_value(kind, width):
    half = 1 << (width - 1)
    return {"zero": 0, "lsb": 1, "below_half": half - 1, "half": half,
            "above_half": half + 1, "all": (1 << width) - 1}[kind]


def tail_partner(a, kind):
    """A significand whose product with the odd significand a has the given
    tail below the last kept bit, in whichever binade the product lands, or
    None."""
    for width in (112, 113):
        modulus = 1 << width
        b = tail_value(kind, width) * pow(a, -1, modulus) % modulus
        b |= HIDDEN if width == 112 else 0
        if b >> 112 == 1 and (a * b) >> 225 == width - 112:
            return b
    return None


def random_significand(rng):
    kind = rng.randrange(5)
    if kind == 0:
        return HIDDEN | rng.choice(PATTERN_LIST)[1]
    if kind == 1:
        return HIDDEN | 1 << rng.randrange(112)
    if kind == 2:
        low = rng.randrange(112)
        return HIDDEN | ((1 << rng.randint(low + 1, 112)) - (1 << low))
    if kind == 3:
        return HIDDEN | 1 << rng.randrange(112) | 1 << rng.randrange(112) | 1
    return HIDDEN | rng.getrandbits(112)


def subnormal_times(fraction, significand, leading, first=True):
    """A subnormal with the given fraction and a normal with the given
    significand, scaled so that the exact product has its leading bit at
    2^leading."""
    product = fraction * significand
    exponent = leading - (product.bit_length() - 1) + 112 + 16494
    pair = (binary_word(B128, 0, 0, fraction), b128(significand, exponent))
    return pair if first else pair[::-1]


def bmul_cases(rng):
    cases = []

    def mul(a, b, name, attribute, ea=0, eb=0, sign=0):
        cases.append(Case(OP.MUL, FMT.B128, attribute, b128(a, ea, sign), b128(b, eb), name))

    # One set bit at every place, in either operand
    for bit in range(112):
        name, partner = PATTERN_LIST[bit % 8]
        mul(HIDDEN | 1 << bit, HIDDEN | partner, f"bit {bit} x {name}", ATTRIBUTES[bit % 10])
        name, partner = PATTERN_LIST[(bit + 3) % 8]
        mul(HIDDEN | partner, HIDDEN | 1 << bit, f"{name} x bit {bit}",
            ATTRIBUTES[(bit + 5) % 10], sign=bit & 1)

    for i, (name_a, a) in enumerate(PATTERN_LIST):
        for j, (name_b, b) in enumerate(PATTERN_LIST):
            mul(HIDDEN | a, HIDDEN | b, f"{name_a} x {name_b}", ATTRIBUTES[(3 * i + j) % 10],
                ea=i - 4, eb=j, sign=(i + j) & 1)

    # Products on either side of 2, where the top bit moves
    top = ((ROOT_TWO, ROOT_TWO), (ROOT_TWO + 1, ROOT_TWO + 1), (ROOT_TWO, ROOT_TWO + 1),
           (ROOT_TWO - 1, ROOT_TWO + 2), (HIDDEN | FRACTION, HIDDEN | FRACTION),
           (HIDDEN | FRACTION, HIDDEN | 1), (HIDDEN | 1, HIDDEN | 1))
    for a, b in top:
        for attribute in ATTRIBUTES:
            mul(a, b, f"top bit {a & 0xFF:#x} x {b & 0xFF:#x}", attribute)

    for name, a in (("ones", HIDDEN | FRACTION), ("x5", HIDDEN | PATTERNS["x5"]),
                    ("x3", HIDDEN | PATTERNS["x3"]), ("x9", HIDDEN | PATTERNS["x9"]),
                    ("one+ulp", HIDDEN | 1)):
        for kind in TAILS:
            b = tail_partner(a, kind)
            if b is not None:
                for attribute in STATIC:
                    mul(a, b, f"{name} tail {kind}", attribute)

    fractions = [1 << bit for bit in (0, 1, 17, 18, 35, 36, 56, 111)]
    fractions += [FRACTION, PATTERNS["x5"], PATTERNS["xA"]]
    leads = (-16300, -16382, -16383, -16450, -16494, -16495, -16496)
    for i, fraction in enumerate(fractions):
        for j, leading in enumerate(leads):
            significand = HIDDEN | PATTERN_LIST[(i + j) % 3][1]
            a, b = subnormal_times(fraction, significand, leading, first=(i + j) % 2 == 0)
            cases.append(Case(OP.MUL, FMT.B128, ATTRIBUTES[(i + 3 * j) % 10], a, b,
                              f"subnormal {fraction & 0xFFFF:#x} to 2^{leading}"))

    for _ in range(SWEEP):
        a, b = random_significand(rng), random_significand(rng)
        attribute = rng.choice(ATTRIBUTES)
        draw = rng.random()
        if draw < 0.3:
            b = tail_partner(a | 1, rng.choice(TAILS)) or b
            mul(a | 1, b, "random tail", attribute, sign=rng.getrandbits(1))
        elif draw < 0.5:
            pair = subnormal_times(a & FRACTION or 1, b, rng.randint(-16500, -16370),
                                   first=rng.random() < 0.5)
            cases.append(Case(OP.MUL, FMT.B128, attribute, *pair, "random subnormal"))
        else:
            mul(a, b, "random pattern", attribute, rng.randint(-60, 60), rng.randint(-60, 60),
                rng.getrandbits(1))
    return cases


# Distances from the product's leading bit to the addend's, in bits
DISTANCES = ((-400, -240) + tuple(range(-230, -223)) + tuple(range(-117, -110))
             + tuple(range(-3, 4)) + tuple(range(110, 118)) + (130, 300))


def product_value(a, b):
    return binary_exact_value(B128, a) * binary_exact_value(B128, b)


def addend_at(product, significand, distance, opposite):
    sign = int(product < 0) ^ opposite
    return b128(significand, floor_log2(abs(product)) + distance, sign)


def bfma_cases(rng):
    cases = []

    def fma(a, b, c, name, attribute):
        cases.append(Case(OP.FMA, FMT.B128, attribute, a, b, name, c=c))

    # Addends that cancel an exact product, so the sum is a signed zero
    exact = ((HIDDEN | 1 << 56, HIDDEN | 1 << 56), (HIDDEN | 1 << 100, HIDDEN | 1 << 12),
             (HIDDEN | 1 << 111, HIDDEN | 2), (HIDDEN | FRACTION, HIDDEN),
             (HIDDEN | PATTERNS["x5"], HIDDEN))
    for i, (a, b) in enumerate(exact):
        for j, attribute in enumerate(ATTRIBUTES):
            a_word, b_word = b128(a, i, (i + j) & 1), b128(b, -i)
            c = binary_below(B128, -product_value(a_word, b_word))
            fma(a_word, b_word, c, f"exact cancel {i}", attribute)

    # Addends one place either side of the product's top 113 bits, so the
    # low half of the product is all that remains
    pairs = ((FRACTION, FRACTION), (PATTERNS["x5"], PATTERNS["xA"]), (PATTERNS["x3"], PATTERNS["x6"]),
             (FRACTION, PATTERNS["x9"]), (ROOT_TWO, ROOT_TWO), (PATTERNS["xC"], 1))
    for i, (a, b) in enumerate(pairs):
        for step in (-1, 0, 1):
            for sign in (0, 1):
                a_word, b_word = b128(HIDDEN | a, 3, sign), b128(HIDDEN | b, -5)
                c = binary_below(B128, -product_value(a_word, b_word), step)
                fma(a_word, b_word, c, f"cancel to tail {i} step {step}",
                    ATTRIBUTES[(i + 3 * step + 5 * sign) % 10])

    for i, distance in enumerate(DISTANCES):
        a = HIDDEN | pattern(i)
        b = HIDDEN | pattern(i + 1)
        c = HIDDEN | pattern(i + 2)
        for opposite in (0, 1):
            a_word, b_word = b128(a, 7, i & 1), b128(b, -2)
            c_word = addend_at(product_value(a_word, b_word), c, distance, opposite)
            fma(a_word, b_word, c_word, f"addend at {distance:+d}{' opposite' if opposite else ''}",
                ATTRIBUTES[(i + 5 * opposite) % 10])

    for _ in range(SWEEP):
        a_word = b128(random_significand(rng), rng.randint(-40, 40), rng.getrandbits(1))
        b_word = b128(random_significand(rng), rng.randint(-40, 40))
        product = product_value(a_word, b_word)
        if rng.random() < 0.3:
            c_word = binary_below(B128, -product, rng.randint(-2, 2))
        else:
            c_word = addend_at(product, random_significand(rng), rng.randint(-240, 130),
                               rng.getrandbits(1))
        fma(a_word, b_word, c_word, "random addend", rng.choice(ATTRIBUTES))
    return cases


# ----------------------------------------------------------------------------
# Decimal coefficient patterns
# ----------------------------------------------------------------------------
def decimal_patterns(digits):
    half = digits // 2
    return {
        "nines": 10 ** digits - 1,
        "nines_zeros": int("9" * half + "0" * (digits - half)),
        "zeros_nines": int("1" + "0" * (half - 1) + "9" * (digits - half)),
        "ninety": int(("90" * digits)[:digits]),
        "one_one": 10 ** (digits - 1) + 1,
        "five": 5 * 10 ** (digits - 1),
        "four_nines": 5 * 10 ** (digits - 1) - 1,
        "nines_one": 10 ** digits - 9,
    }


def carry_pair(rng, digits):
    """Full-length coefficients whose product has 2p - 1 digits, p nines on
    top and a tail above one half, so rounding to nearest carries through
    every digit."""
    low = 10 ** (2 * digits - 1) - 10 ** (digits - 1) // 2 + 1
    while True:
        a = rng.randint(10 ** (digits - 1), 10 ** digits - 1)
        b = -(-low // a)
        if b < 10 ** digits and a * b < 10 ** (2 * digits - 1):
            return a, b


def decimal_addend(form, total):
    """The integer total as a decimal operand, or None when it needs more
    than p digits."""
    exponent = 0
    magnitude = abs(total)
    while magnitude and magnitude % 10 == 0:
        magnitude //= 10
        exponent += 1
    if magnitude > form.max_coefficient:
        return None
    return decimal_finite(form, int(total < 0), magnitude, exponent)


def decimal_exact(form, word):
    return operand(form.code, word)[1]


def dmul_cases(rng, fmt):
    form = FORMS[fmt]
    digits = form.digits
    named = list(decimal_patterns(digits).items())
    cases = []

    def case(opcode, a, b, name, attribute, c=0):
        cases.append(Case(opcode, fmt, attribute, a, b, name, c=c))

    low_exponent = -(digits // 2)
    for i, (name_a, a) in enumerate(named):
        for j, (name_b, b) in enumerate(named[i:], i):
            case(OP.MUL, decimal_finite(form, (i + j) & 1, a, low_exponent),
                 decimal_finite(form, 0, b, low_exponent + j - i), f"{name_a} x {name_b}",
                 ATTRIBUTES[(i + 2 * j) % 10])

    # Rounding carries through every digit of the product
    search = seeded(f"carry pairs {digits}")
    carries = [carry_pair(search, digits) for _ in range(3)]
    carried = decimal_finite(form, 0, 10 ** (digits - 1), digits)
    for a, b in carries:
        assert spec_outcome(Case(OP.MUL, fmt, STATIC[0], decimal_finite(form, 0, a, 0),
                                 decimal_finite(form, 0, b, 0)))[0] == carried
        for partner in (b, b - 1):
            for attribute in STATIC:
                case(OP.MUL, decimal_finite(form, 0, a, 0), decimal_finite(form, 0, partner, 0),
                     f"carry {a % 1000} x {partner % 1000}", attribute)

    # FMA sums on a tie with p nines on top, and one unit either side
    tie = 10 ** (2 * digits - 1) - 5 * 10 ** (digits - 2)
    for a, b in carries[:2]:
        for offset in (0, -1, 1):
            c = decimal_addend(form, tie + offset - a * b)
            assert abs(decimal_exact(form, c) + a * b - tie) <= 1
            for attribute in STATIC:
                case(OP.FMA, decimal_finite(form, 0, a, 0), decimal_finite(form, 0, b, 0),
                     f"fma tie {offset:+d}", attribute, c=c)

    # FMA cancelling the top of nines x nines down to its last digits
    nines = form.max_coefficient
    product = nines * nines
    for keep in (digits, digits + 1, digits + 3):
        c = decimal_addend(form, -(product - product % 10 ** keep))
        for attribute in (ATTRIBUTES[keep % 10], ATTRIBUTES[(keep + 3) % 10]):
            case(OP.FMA, decimal_finite(form, 1, nines, 0), decimal_finite(form, 1, nines, 0),
                 f"fma cancel keep {keep}", attribute, c=c)

    # FMA with run patterns and the addend far above and far below
    for i, distance in enumerate((-(2 * digits + 3), -(digits + 2), -1, 0, 1, digits + 1,
                                  digits + 3)):
        a, b, c = (named[(i + k) % len(named)][1] for k in range(3))
        product_top = len(str(a * b)) - 2 * digits
        exponent = product_top + distance - len(str(c))
        case(OP.FMA, decimal_finite(form, 0, a, -digits), decimal_finite(form, 0, b, -digits),
             f"fma addend at {distance:+d}", ATTRIBUTES[(3 * i) % 10],
             c=decimal_finite(form, i & 1, c, exponent))

    def coefficient():
        draw = rng.random()
        if draw < 0.4:
            return rng.choice(named)[1]
        if draw < 0.7:
            runs = "".join(rng.choice("90") * rng.randint(1, digits) for _ in range(4))
            return int(("9" + runs)[:digits])
        return rng.randint(10 ** (digits - 1), form.max_coefficient)

    for _ in range(SWEEP // 2):
        attribute = rng.choice(ATTRIBUTES)
        draw = rng.random()
        if draw < 0.3:
            a, b = carry_pair(rng, digits)
            b -= rng.randint(0, 1)
        else:
            a, b = coefficient(), coefficient()
        a_word = decimal_finite(form, rng.getrandbits(1), a, rng.randint(-digits, digits))
        b_word = decimal_finite(form, rng.getrandbits(1), b, rng.randint(-digits, digits))
        if draw < 0.6:
            case(OP.MUL, a_word, b_word, "random pattern", attribute)
            continue
        a_word = decimal_finite(form, 0, a, 0)
        b_word = decimal_finite(form, 0, b, 0)
        target = (a * b) // 10 ** (digits - 1) * 10 ** (digits - 1)
        c = decimal_addend(form, target + rng.choice((0, 5, 4, 6)) * 10 ** (digits - 2) - a * b)
        case(OP.FMA, a_word, b_word, "random rounding addend", attribute,
             c=c if c is not None else decimal_finite(form, 0, coefficient(), 0))
    return cases


# ----------------------------------------------------------------------------
# Divide and square root
# ----------------------------------------------------------------------------
def ddiv_cases(rng, fmt):
    form = FORMS[fmt]
    digits = form.digits
    top = form.max_coefficient
    half = 10 ** (digits // 2)
    pairs = [
        ("max / max", (top, 0), (top, 0)),
        ("max / 1", (top, 0), (1, 0)),
        ("1 / max", (1, 0), (top, 0)),
        ("max / 9", (top, 0), (9, 0)),
        ("max / 3", (top, 0), (3, 0)),
        ("max / root", (top, 0), (half + 1, 0)),
        ("nines runs", (top - 1, 0), (top, 0)),
        ("nines and zeros runs", (1, 0), (10 ** (digits - 1) + 1, 0)),
        ("1 / 3", (1, 0), (3, 0)),
        ("2 / 3", (2, 0), (3, 0)),
        ("trailing zeros", (10 ** (digits - 1), 0), (2, 0)),
        ("exact full", (top - top % 7, 3), (7, 1)),
        ("min / max", (1, form.qmin), (top, form.qmax)),
        ("max / min", (top, form.qmax), (1, form.qmin)),
        ("min normal / 1.0..1", (10 ** (digits - 1), form.qmin), (10 ** (digits - 1) + 1, -(digits - 1))),
    ]
    cases = [Case(OP.DIV, fmt, ATTRIBUTES[i % 10], decimal_finite(form, i & 1, *a),
                  decimal_finite(form, 0, *b), name)
             for i, (name, a, b) in enumerate(pairs)]
    roots = [
        ("max", (top, 0)), ("max odd", (top, 1)), ("max at qmax", (top, form.qmax)),
        ("min", (1, form.qmin)), ("min odd", (1, form.qmin + 1)),
        ("square of nines", ((half - 1) ** 2, 0)), ("one and zeros", (10 ** (digits - 1) + 1, -(digits - 1))),
        ("nines", (top, -digits)), ("square of nines odd", ((half // 10 - 1) ** 2 * 10, -1)),
    ]
    cases += [Case(OP.SQRT, fmt, ATTRIBUTES[(i + 4) % 10], decimal_finite(form, 0, *value), name=name)
              for i, (name, value) in enumerate(roots)]

    for _ in range(SWEEP // 4):
        quotient = rng.choice((top, 10 ** rng.randint(1, digits - 1) - 1, rng.randint(1, top)))
        divisor = rng.choice((9, 3, 7, half + 1, 10 ** rng.randint(1, digits - 1) + 1,
                              rng.randint(1, top)))
        exact = quotient * divisor <= top and rng.random() < 0.5
        dividend = quotient * divisor if exact else rng.choice((top, top - 1, 1, quotient))
        cases.append(Case(OP.DIV, fmt, rng.choice(ATTRIBUTES),
                          decimal_finite(form, rng.getrandbits(1), dividend, rng.randint(-digits, digits)),
                          decimal_finite(form, 0, divisor, rng.randint(-digits, digits)),
                          "random exact" if exact else "random runs"))
        root = rng.choice((half - 1, rng.randint(1, half - 1), 10 ** rng.randint(1, digits // 2 - 1)))
        value = root * root + rng.choice((0, 0, 1, -1, root))
        cases.append(Case(OP.SQRT, fmt, rng.choice(ATTRIBUTES),
                          decimal_finite(form, 0, min(max(value, 1), top), 2 * rng.randint(-digits, digits)
                                         + rng.getrandbits(1)), name="random root"))
    return cases


def bdiv_cases(rng):
    ones, x5, xa = HIDDEN | FRACTION, HIDDEN | PATTERNS["x5"], HIDDEN | PATTERNS["xA"]
    pairs = [
        ("ones / ones", b128(ones), b128(ones)),
        ("ones / 1+ulp", b128(ones), b128(HIDDEN | 1)),
        ("1 / ones", b128(HIDDEN), b128(ones)),
        ("1+ulp / ones", b128(HIDDEN | 1), b128(ones)),
        ("x5 / xA", b128(x5), b128(xa)),
        ("xA / x5", b128(xa), b128(x5)),
        ("2 / 3", b128(HIDDEN, 1), b128(HIDDEN | 1 << 111)),
        ("exact (2^56+1)(2^56-1)", b128((1 << 113) - 2), b128(HIDDEN | 1 << 56)),
        ("exact 3 / 1.5", b128(HIDDEN | 1 << 111, 1), b128(HIDDEN | 1 << 111)),
        ("min sub / 2", binary_word(B128, 0, 0, 1), b128(HIDDEN, 1)),
        ("3 min sub / 2", binary_word(B128, 0, 0, 3), b128(HIDDEN, 1)),
        ("max / 0.5", b128(ones, 16383), b128(HIDDEN, -1)),
        ("min normal / 1+ulp", b128(HIDDEN, -16382), b128(HIDDEN | 1)),
        ("min normal / ones", b128(HIDDEN, -16382), b128(ones, 0)),
        ("max sub / ones", binary_word(B128, 0, 0, FRACTION), b128(ones, -1)),
    ]
    cases = [Case(OP.DIV, FMT.B128, ATTRIBUTES[i % 10], a | ((i & 1) << 127), b, name)
             for i, (name, a, b) in enumerate(pairs)]
    roots = [
        ("ones", b128(ones)), ("ones odd", b128(ones, 1)), ("1+ulp", b128(HIDDEN | 1)),
        ("4(1+ulp)", b128(HIDDEN | 1, 2)), ("(2^56+1)^2", b128(HIDDEN | 1 << 57 | 1)),
        ("min sub", binary_word(B128, 0, 0, 1)), ("max sub", binary_word(B128, 0, 0, FRACTION)),
        ("max", b128(ones, 16383)), ("x5", b128(x5, 5)), ("2", b128(HIDDEN, 1)),
    ]
    cases += [Case(OP.SQRT, FMT.B128, ATTRIBUTES[(i + 3) % 10], a, name=name)
              for i, (name, a) in enumerate(roots)]

    for _ in range(SWEEP // 2):
        a, b = random_significand(rng), random_significand(rng)
        name = "random pattern"
        if rng.random() < 0.4:
            # Exact quotient: a sparse product short enough for 113 bits
            name = "random exact"
            while True:
                b = HIDDEN | 1 << rng.randrange(40, 112) | 1 << rng.randrange(60, 112)
                product = b * (HIDDEN | 1 << rng.randrange(40, 112))
                product >>= (product & -product).bit_length() - 1
                if product.bit_length() <= 113:
                    a = product << (113 - product.bit_length())
                    break
        cases.append(Case(OP.DIV, FMT.B128, rng.choice(ATTRIBUTES),
                          b128(a, rng.randint(-60, 60), rng.getrandbits(1)),
                          b128(b, rng.randint(-60, 60)), name))
        cases.append(Case(OP.SQRT, FMT.B128, rng.choice(ATTRIBUTES),
                          b128(random_significand(rng), rng.randint(-60, 60)), name="random root"))
    return cases


# ----------------------------------------------------------------------------
# Integer and radix conversions
# ----------------------------------------------------------------------------
SIGNED_MAX = (1 << 63) - 1
SIGNED_MIN = -(1 << 63)
UNSIGNED_MAX = MASK64
HALF = Fraction(1, 2)

INTEGER_EDGES = (SIGNED_MAX, SIGNED_MAX + 1, SIGNED_MIN, SIGNED_MIN - 1, UNSIGNED_MAX,
                 UNSIGNED_MAX + 1, 0, -1, 1)
INTEGER_TIES = (SIGNED_MAX + HALF, SIGNED_MIN - HALF, SIGNED_MIN + HALF, UNSIGNED_MAX + HALF,
                HALF, -HALF, 3 * HALF, -3 * HALF, 5 * HALF, -5 * HALF)
POWERS = [10 ** k for k in range(21)] + [1 << k for k in range(65)]

# Integers that decimal64 rounds: ties, a carry through every digit and
# the limits of both widths
HOST_ROUNDING = (10 ** 16 + 5, 10 ** 16 + 15, 99999999999999995, 12345678901234565,
                 SIGNED_MAX, UNSIGNED_MAX, SIGNED_MIN)


def integer_conversion_cases(rng):
    cases = []
    for fmt in (FMT.D64, FMT.D128, FMT.B128):
        for i, value in enumerate(INTEGER_EDGES):
            for step in (-1, 0, 1):
                word = grid_below(fmt, Fraction(value), step)
                for k, opcode in enumerate((OP.CVTFS, OP.CVTFU)):
                    cases.append(Case(opcode, fmt, ATTRIBUTES[(i + step + 3 * k) % 10], word,
                                      name=f"edge {value} step {step}"))
        for value in INTEGER_TIES:
            word = grid_below(fmt, value)
            for opcode in (OP.CVTFS, OP.CVTFU):
                cases += [Case(opcode, fmt, attribute, word, name=f"tie {value}") for attribute in STATIC]
        for i, value in enumerate(POWERS):
            word = grid_below(fmt, Fraction(-value if i & 1 else value))
            cases.append(Case(OP.CVTFS, fmt, ATTRIBUTES[i % 10], word, name=f"power {value}"))
            if value > SIGNED_MAX // 8:
                cases.append(Case(OP.CVTFU, fmt, ATTRIBUTES[i % 10], grid_below(fmt, Fraction(value)),
                                  name=f"power {value}"))

        hosts = [SIGNED_MAX, SIGNED_MIN, -1, 0, 1, UNSIGNED_MAX, 1 << 63]
        hosts += [value for value in POWERS if value <= UNSIGNED_MAX]
        for i, value in enumerate(hosts):
            signed = -value if i & 1 and value <= SIGNED_MAX else value
            cases.append(Case(OP.CVTSF, fmt, ATTRIBUTES[i % 10], 0, host=signed & MASK64,
                              name=f"host {signed}"))
            cases.append(Case(OP.CVTUF, fmt, ATTRIBUTES[(i + 5) % 10], 0, host=value & MASK64,
                              name=f"host {value}"))
        for value in HOST_ROUNDING:
            for attribute in STATIC:
                opcode = OP.CVTSF if value < 0 else OP.CVTUF
                cases.append(Case(opcode, fmt, attribute, 0, host=value & MASK64, name=f"round {value}"))

    for _ in range(SWEEP):
        fmt = rng.choice((FMT.D64, FMT.D128, FMT.B128))
        base = rng.choice(INTEGER_EDGES + INTEGER_TIES + tuple(POWERS))
        opcode = rng.choice((OP.CVTFS, OP.CVTFU, OP.CVTSF, OP.CVTUF))
        if opcode in (OP.CVTSF, OP.CVTUF):
            value = (int(base) + rng.randint(-8, 8)) & MASK64
            cases.append(Case(opcode, fmt, rng.choice(ATTRIBUTES), 0, host=value, name="random host"))
        else:
            word = grid_below(fmt, Fraction(base) * rng.choice((1, -1)), rng.randint(-3, 3))
            cases.append(Case(opcode, fmt, rng.choice(ATTRIBUTES), word, name="random edge"))
    return cases


# Powers either side of the largest that each destination holds exactly,
# and their reciprocals
TEN_POWERS = (-49, -48, -23, -22, -1, 0, 1, 22, 23, 48, 49)
TWO_POWERS = {FMT.D32: (-11, -10, 23, 24), FMT.D64: (-23, -22, 53, 54),
              FMT.D128: (-49, -48, 112, 113)}
TO_BINARY = {FMT.B64: OP.CVTB64, FMT.B128: OP.CVTB128}
TO_DECIMAL = {FMT.D32: OP.CVTD32, FMT.D64: OP.CVTD64, FMT.D128: OP.CVTD128}


def range_limits(fmt):
    form = FORMS[fmt]
    if fmt in DECIMAL:
        largest = form.max_coefficient * TEN ** form.qmax
        return largest, largest + TEN ** form.qmax / 2, TEN ** (form.qmin + form.digits - 1), \
            TEN ** form.qmin, TEN ** form.qmin / 2
    bias = (1 << (form.exponent - 1)) - 1
    largest = (2 - TWO ** -form.fraction) * TWO ** bias
    return largest, largest + TWO ** (bias - form.fraction - 1), TWO ** (1 - bias), \
        TWO ** (1 - bias - form.fraction), TWO ** (-bias - form.fraction)


def radix_conversion_cases(rng):
    cases = []

    def convert(source, target, value, name, attribute, step=0):
        opcode = TO_BINARY.get(target) or TO_DECIMAL[target]
        cases.append(Case(opcode, source, attribute, grid_below(source, value, step), name=name))

    for i, source in enumerate(DECIMAL):
        form = FORMS[source]
        for j, power in enumerate(TEN_POWERS):
            if form.qmin <= power <= form.qmax:
                for target in (FMT.B64, FMT.B128):
                    convert(source, target, TEN ** power * (-1 if j & 1 else 1), f"10^{power}",
                            ATTRIBUTES[(i + j) % 10])
    for i, target in enumerate(DECIMAL):
        for j, power in enumerate(TWO_POWERS[target]):
            for source in (FMT.B64, FMT.B128):
                convert(source, target, TWO ** power, f"2^{power}", ATTRIBUTES[(i + 3 * j) % 10])

    # Ties of the destination that the source holds exactly
    ties = ((FMT.D64, FMT.B64, 2 ** 53 + 1), (FMT.D128, FMT.B64, 2 ** 53 + 1),
            (FMT.D128, FMT.B64, (2 ** 53 + 3) * 2 ** 20),
            (FMT.B64, FMT.D32, 1234567 + HALF), (FMT.B64, FMT.D32, 9999999 + HALF),
            (FMT.B64, FMT.D64, 10 ** 15 + HALF), (FMT.B128, FMT.D64, 10 ** 16 - HALF),
            (FMT.B128, FMT.D32, 12345675))
    for source, target, value in ties:
        for sign in (1, -1):
            for attribute in STATIC:
                convert(source, target, sign * Fraction(value), f"tie {value}", attribute)

    # Range limits of the destinations that have them, from the widest source
    limits = ((FMT.D128, FMT.B64), (FMT.D64, FMT.B64), (FMT.D128, FMT.B128),
              (FMT.B128, FMT.D32), (FMT.B128, FMT.D64), (FMT.B64, FMT.D32))
    for i, (source, target) in enumerate(limits):
        for j, value in enumerate(range_limits(target)):
            for step in (-1, 0, 1):
                convert(source, target, value, f"limit {j} of {FORMAT_NAMES[target]}",
                        ATTRIBUTES[(i + j + step) % 10], step)

    pairs = [(source, target) for source in DECIMAL for target in (FMT.B64, FMT.B128)]
    pairs += [(source, target) for source in (FMT.B64, FMT.B128) for target in DECIMAL]
    for _ in range(SWEEP):
        source, target = rng.choice(pairs)
        if rng.random() < 0.5:
            value = TEN ** rng.randint(-60, 60) if target not in DECIMAL else TWO ** rng.randint(-130, 130)
        else:
            value = rng.choice(range_limits(target))
        convert(source, target, value, "random power or limit", rng.choice(ATTRIBUTES),
                rng.randint(-2, 2))
    return cases


# ----------------------------------------------------------------------------
# Add, subtract and compare
# ----------------------------------------------------------------------------
def alignment_cases(rng):
    cases = []
    for fmt in (FMT.D64, FMT.D128):
        form = FORMS[fmt]
        digits = form.digits
        full = int("1234567890" * 4) % 10 ** digits
        for shift in range(digits + 3):
            # Short operands of the magnitude of the shifted full ones, so the
            # differences cancel massively while the shift is within p
            if shift == 0:
                near_nines = form.max_coefficient - 1
            else:
                near_nines = 10 ** (digits - shift) if shift <= digits else 1
            near_one = 10 ** (digits - 1 - shift) if shift < digits else 1
            a = decimal_finite(form, 0, near_nines, 0)
            b = decimal_finite(form, 0, near_one, 0)
            nines = decimal_finite(form, 0, form.max_coefficient, -shift)
            one_one = decimal_finite(form, 0, 10 ** (digits - 1) + 1, -shift)
            attribute = ATTRIBUTES[shift % 10]
            cases += [
                Case(OP.SUB, fmt, attribute, a, nines, f"cancel nines shift {shift}"),
                Case(OP.SUB, fmt, attribute, b, one_one, f"cancel one shift {shift}"),
                Case(OP.ADD, fmt, attribute, a, nines | 1 << (form.bits - 1),
                     f"cancel nines shift {shift}"),
                Case(OP.ADD, fmt, attribute, decimal_finite(form, 0, full, 0), nines,
                     f"full shift {shift}"),
                Case(OP.CMPQ, fmt, attribute, a, nines, f"compare shift {shift}"),
                Case(OP.CMPS, fmt, attribute, b, one_one, f"compare shift {shift}"),
            ]
    for shift in range(116):
        attribute = ATTRIBUTES[shift % 10]
        one, ones = b128(HIDDEN), b128(HIDDEN | FRACTION, -shift)
        cases += [
            Case(OP.SUB, FMT.B128, attribute, one, ones, f"cancel shift {shift}"),
            Case(OP.ADD, FMT.B128, attribute, b128(HIDDEN | PATTERNS["x5"]),
                 b128(HIDDEN | PATTERNS["xA"], -shift, 1), f"patterns shift {shift}"),
            Case(OP.SUB, FMT.B128, attribute, b128(HIDDEN | FRACTION), b128(HIDDEN | 1, -shift),
                 f"ones shift {shift}"),
        ]
        if shift % 4 == 0:
            cases.append(Case(OP.CMPQ, FMT.B128, attribute, one, ones, f"compare shift {shift}"))

    for _ in range(SWEEP):
        opcode = rng.choice((OP.ADD, OP.SUB, OP.CMPQ, OP.CMPS))
        fmt = rng.choice((FMT.D64, FMT.D128, FMT.B128))
        if fmt == FMT.B128:
            shift = rng.randint(0, 115)
            a = b128(random_significand(rng), 0, rng.getrandbits(1))
            b = b128(random_significand(rng), -shift, rng.getrandbits(1))
        else:
            form = FORMS[fmt]
            shift = rng.randint(0, form.digits + 2)
            length = rng.randint(1, form.digits)
            a = decimal_finite(form, rng.getrandbits(1), 10 ** (length - 1) * rng.randint(1, 9), 0)
            b = decimal_finite(form, rng.getrandbits(1),
                               rng.choice(list(decimal_patterns(form.digits).values())), -shift)
        cases.append(Case(opcode, fmt, rng.choice(ATTRIBUTES), a, b, f"random shift {shift}"))
    return cases


# ----------------------------------------------------------------------------
# Multiplies of different formats back to back
# ----------------------------------------------------------------------------
MULTIPLY_KINDS = ((OP.MUL, FMT.B128), (OP.MUL, FMT.D64), (OP.MUL, FMT.D128), (OP.FMA, FMT.B128),
                  (OP.FMA, FMT.D64), (OP.FMA, FMT.D128), (OP.CVTFS, FMT.D64), (OP.CVTSF, FMT.D128))
BINARY_MULTIPLIER = ((OP.MUL, FMT.B128), (OP.FMA, FMT.B128), (OP.CVTFS, FMT.D64),
                     (OP.CVTSF, FMT.D128))
BURST = 12
FIRST_RESULT = 16
OPERAND_BASE = {FMT.B128: 0, FMT.D64: 3, FMT.D128: 6}


def operand_sets():
    sets = {FMT.B128: [b128(HIDDEN | FRACTION, 3), b128(ROOT_TWO, -2, 1),
                       b128(HIDDEN | PATTERNS["x5"], 60)]}
    for fmt in DECIMAL_FORMATS:
        form = FORMS[fmt]
        named = decimal_patterns(form.digits)
        sets[fmt] = [decimal_finite(form, 0, named["nines"], -3),
                     decimal_finite(form, 1, named["ninety"], 2),
                     decimal_finite(form, 0, named["four_nines"], -form.digits)]
    return sets


def burst_kinds(rng, number):
    """Kinds of one burst, rotated or shuffled, the first two on different
    multipliers."""
    kinds = [MULTIPLY_KINDS[(number + k) % len(MULTIPLY_KINDS)] for k in range(BURST)]
    if number % 2:
        rng.shuffle(kinds)
    for k in range(1, BURST):
        if (kinds[0] in BINARY_MULTIPLIER) != (kinds[k] in BINARY_MULTIPLIER):
            kinds[1], kinds[k] = kinds[k], kinds[1]
            break
    return kinds


def back_to_back_bursts(rng, rounds):
    """The operand loads, then per burst its cases and its program: twelve
    operations on r0 to r8 into r16 upward, then the read-back."""
    sets = operand_sets()
    preload = []
    for fmt, values in sets.items():
        for index, value in enumerate(values):
            preload += move_in(OPERAND_BASE[fmt] + index, value)
    bursts = []
    for number in range(rounds):
        cases, program = [], []
        kinds = burst_kinds(rng, number)
        for k, (opcode, fmt) in enumerate(kinds):
            order = [(k + shift) % 3 for shift in range(3)]
            words = [sets[fmt][index] for index in order]
            attribute = ATTRIBUTES[(number + k) % 5]
            host = rng.choice((SIGNED_MAX, SIGNED_MIN & MASK64, 10 ** 19 + 5, 99999999999999995))
            case = Case(opcode, fmt, attribute, *words[:2], f"burst {number}", c=words[2],
                        host=host if opcode == OP.CVTSF else 0)
            cases.append(case)
            sources = [OPERAND_BASE[fmt] + index for index in order]
            program.append(Instr(opcode, fmt, attribute[0], *sources, FIRST_RESULT + k, case.host,
                                 case.name))
        for k, (opcode, _) in enumerate(kinds):
            if opcode != OP.CVTFS:
                program += read_out(FIRST_RESULT + k)
        bursts.append((kinds, cases, program))
    return preload, bursts


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bmul_patterns(dut):
    """Binary128 MUL: a single set bit at every significand place in either
    operand, all ones and repeated nibbles against each other, products on
    either side of 2, products whose bits below the last kept place are
    zero, the last bit alone, just under, on and just over a half, or all
    ones, and subnormal times normal landing from the normal range down to
    below the smallest subnormal. Then a seeded sweep of the same kinds."""
    name = "test_bmul_patterns"
    await run_cases(dut, name, bmul_cases(seeded(name)))


@cocotb.test()
async def test_bfma_patterns(dut):
    """Binary128 FMA: exact cancellation to a signed zero under every
    attribute, addends one place around the product so only its low half
    remains, and addends at distances around 0, 113, 226 and far beyond,
    both above and below the product and of both signs. Then a seeded sweep
    of the same kinds."""
    name = "test_bfma_patterns"
    await run_cases(dut, name, bfma_cases(seeded(name)))


@cocotb.test()
async def test_multiply_back_to_back(dut):
    """Multiplies, FMAs and decimal integer conversions of all three
    formats offered in consecutive cycles, twelve a burst in rotated and
    shuffled orders, each burst read back before the next. The first two of
    a burst use different multipliers on an idle block, so they must be in
    IS in consecutive cycles."""
    name = "test_multiply_back_to_back"
    preload, bursts = back_to_back_bursts(seeded(name), rounds=8)
    cases = [case for _, burst, _ in bursts for case in burst]
    disagreements = spec_disagreements(cases)
    bench = await open_bench(dut, name)
    for line in disagreements:
        bench.log.error(f"SPEC {line}")
    await bench.run(preload)
    late = []
    for number, (kinds, _, program) in enumerate(bursts):
        start = len(bench.is_cycles)
        await bench.run(program)
        issued = bench.is_cycles[start:start + 2]
        if len(issued) < 2 or issued[1] - issued[0] != 1:
            late.append(f"burst {number}: {OPCODE_NAMES[kinds[0][0]]} {FORMAT_NAMES[kinds[0][1]]} then "
                        f"{OPCODE_NAMES[kinds[1][0]]} {FORMAT_NAMES[kinds[1][1]]} in IS at {issued}")
    await bench.finish()
    assert bench.scoreboard.accepted >= len(cases)
    assert not late, f"not in IS in consecutive cycles: {late}"
    assert not disagreements, \
        f"{len(disagreements)} model values differ from the specification, first: {disagreements[0]}"


@cocotb.test()
async def test_dmul_patterns(dut):
    """Decimal64 and decimal128 MUL and FMA: all nines and coefficients with
    long runs of nines and zeros against each other, full-length products
    whose rounding carries through every digit and their neighbours, FMA
    sums on a tie under p nines, nines times nines cancelled to its last
    digits, and addends far above and far below. Then a seeded sweep of the
    same kinds."""
    name = "test_dmul_patterns"
    rng = seeded(name)
    await run_cases(dut, name, dmul_cases(rng, FMT.D64) + dmul_cases(rng, FMT.D128))


@cocotb.test()
async def test_div_sqrt_patterns(dut):
    """DIV and SQRT in all three formats, eight at a time back to back:
    largest and smallest coefficients, quotients and roots with long runs of
    nines, zeros or ones, exact quotients and roots with a zero remainder,
    and results at the overflow and underflow limits. Then a seeded sweep
    of the same kinds."""
    name = "test_div_sqrt_patterns"
    rng = seeded(name)
    cases = ddiv_cases(rng, FMT.D64) + ddiv_cases(rng, FMT.D128) + bdiv_cases(rng)
    await run_cases(dut, name, cases)


@cocotb.test()
async def test_integer_conversions(dut):
    """CVTFS, CVTFU, CVTSF and CVTUF in D64, D128 and B128: the largest and
    smallest integer of each width and one place either side, ties at and
    inside the limits under every static attribute, every power of ten and
    of two up to 2^64 of both signs, and integers that decimal64 rounds.
    Then a seeded sweep around the same values."""
    name = "test_integer_conversions"
    await run_cases(dut, name, integer_conversion_cases(seeded(name)))


@cocotb.test()
async def test_radix_conversions(dut):
    """Conversions between the radixes: powers of ten and of two on either
    side of the largest one each destination holds exactly, ties of the
    destination held exactly by the source under every static attribute,
    and the overflow and underflow limits of each destination one place
    either side. Then a seeded sweep of the same kinds."""
    name = "test_radix_conversions"
    await run_cases(dut, name, radix_conversion_cases(seeded(name)))


@cocotb.test()
async def test_add_alignment(dut):
    """ADD, SUB, CMPQ and CMPS with an exponent difference at every value
    from 0 to the coefficient length plus 2 in each format, with massive
    cancellation, a full coefficient against all nines, and binary
    patterns. Then a seeded sweep of the same kinds."""
    name = "test_add_alignment"
    await run_cases(dut, name, alignment_cases(seeded(name)))
