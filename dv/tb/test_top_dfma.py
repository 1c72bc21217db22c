# ============================================================================
# test_top_dfma.py : decimal fused multiply-add and square root
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model.seeding import seeded

import test_top_review as review
from rdq_tb.bench import RANDOM_OPS, RESET_TO_READY, SWEEP_LENGTH, open_bench
from rdq_tb.encodings import (CAUSE, CAUSE_NAMES, DEFS, DZ, FMT, FORMAT_NAMES, NV, NX, OF, OP,
                              RM, UF, control_value, flag_text)
from rdq_tb.fused import classify, fma_result, sqrt_result
from rdq_tb.operands import (D64, D128, NONCANONICAL_DECLETS, coefficient_of_length,
                             decimal_below, decimal_finite, decimal_infinity, decimal_nan,
                             decimal_with_declet, fma_operands, sqrt_operand)
from rdq_tb.program import (ATTRIBUTES, FUSED_PAIRS, ROOT_PAIRS, Case, Instr, RandomStream,
                            StreamMix, arith, attribute_text, move_in, read_out, write_control)

FORMS = ((FMT.D64, D64), (FMT.D128, D128))
FORM_OF = dict(FORMS)
STATIC_ATTRIBUTES = ATTRIBUTES[:5]
LATENCY = {"dfma16": DEFS["RDQ_LAT_DFMA16"], "dfma34": DEFS["RDQ_LAT_DFMA34"],
           "dsqrt16": DEFS["RDQ_LAT_DSQRT16"], "dsqrt34": DEFS["RDQ_LAT_DSQRT34"]}
CAUSE_ORDER = ((NV, CAUSE.NV), (DZ, CAUSE.DZ), (OF, CAUSE.OF), (UF, CAUSE.UF), (NX, CAUSE.NX))
FIRST_RESULT = 16
GROUP = 5
READ_LAG = 2
LEDGER_ERRORS = 30

# The generated grids run whole at the sweep length. Below it a case of a
# grid keeps the attributes at these offsets from its number, shifted by five
# in decimal128, so that every case still runs and every attribute still
# meets every kind of case.
WHOLE_GRIDS = RANDOM_OPS >= SWEEP_LENGTH
SAMPLE_OFFSETS = (0, 3, 7)


def one(form, coefficient=1, exponent=0, sign=0):
    return decimal_finite(form, sign, coefficient, exponent)


def describe(form, word):
    datum = classify(form, word)
    sign = "-" if datum.sign else "+"
    if datum.kind == "inf":
        return f"{sign}inf"
    if datum.kind in ("qnan", "snan"):
        return f"{sign}{datum.kind}({datum.coefficient})"
    return f"{sign}{datum.coefficient}E{datum.exponent}"


def rounding_of(attribute):
    rm, mode = attribute
    return mode if rm == RM.DYN else rm


def reference(case):
    form = FORM_OF[case.fmt]
    if case.opcode == OP.FMA:
        return fma_result(form, rounding_of(case.attribute), case.a, case.b, case.c)
    return sqrt_result(form, rounding_of(case.attribute), case.a)


def stimulus(case):
    form = FORM_OF[case.fmt]
    if case.opcode == OP.FMA:
        operands = ", ".join(describe(form, word) for word in (case.a, case.b, case.c))
    else:
        operands = describe(form, case.a)
    return (f"{'FMA' if case.opcode == OP.FMA else 'SQRT'} {FORMAT_NAMES[case.fmt]} "
            f"{attribute_text(case.attribute)} ({operands}) [{case.name}]")


def fma_case(fmt, attribute, a, b, c, name):
    return Case(OP.FMA, fmt, attribute, a, b, name, c=c)


def sqrt_case(fmt, attribute, a, name):
    return Case(OP.SQRT, fmt, attribute, a, name=name)


def sampled(fmt, number, attribute):
    position = ATTRIBUTES.index(attribute) + (5 if fmt == FMT.D128 else 0)
    return WHOLE_GRIDS or (position - number) % len(ATTRIBUTES) in SAMPLE_OFFSETS


def move_all(*loads):
    """Register loads with every low half ahead of the high halves, because a
    high half waits for the write of the low half it merges into."""
    halves = [move_in(reg, value) for reg, value in loads]
    return [low for low, _ in halves] + [high for _, high in halves]


def spec_value(case, word, flags):
    """Guard a case against a wrong stimulus: the value the specification
    gives must be the one the case was written for."""
    got = reference(case)
    assert got == (word, flags), \
        f"{stimulus(case)}: reference gives {describe(FORM_OF[case.fmt], got[0])} " \
        f"{flag_text(got[1])}, case wants {describe(FORM_OF[case.fmt], word)} {flag_text(flags)}"
    return case


# ----------------------------------------------------------------------------
# Ledger of checked operations
# ----------------------------------------------------------------------------
class Ledger:
    """Keeps the report and the read-back result of every checked FMA and
    square root, and compares them with the value of the specification as
    computed by rdq_tb.fused. The scoreboard compares the same reports
    with the model."""

    def __init__(self, bench):
        self.bench = bench
        self.entries = []
        self.operations = {}
        self.reads = {}
        self.reports = {}
        self.words = {}
        self.failures = []
        # Reads stay referenced so that their ids stay unique
        self.kept = []
        observe = bench.scoreboard.observe

        def log_observe(seen, cycle):
            result = observe(seen, cycle)
            if result is not None:
                key = id(result[1])
                if key in self.operations:
                    self.reports[self.operations[key]] = seen
                elif key in self.reads:
                    index, half = self.reads[key]
                    self.words.setdefault(index, [None, None])[half] = seen.host
            return result

        bench.scoreboard.observe = log_observe

    def operation(self, case, dst, enables):
        index = len(self.entries)
        word, flags = reference(case)
        rm = case.attribute[0]
        instr = Instr(case.opcode, case.fmt, rm, 0, 0, 0, dst, 0,
                      f"{case.name} {attribute_text(case.attribute)}")
        self.entries.append((case, instr, word, flags, enables))
        self.operations[id(instr)] = index
        return index, instr

    def read(self, index, dst):
        program = read_out(dst)
        self.kept += program
        for half, instr in enumerate(program):
            self.reads[id(instr)] = (index, half)
        return program

    def program(self, cases, enables=0):
        """Operands of each case in one of five banks of r0 to r14, its
        operation into r16 upward, and its result read back two cases later.
        DYN cases are grouped by mode so that the control register is written
        only on a change."""
        ordered = sorted(cases, key=lambda case: case.attribute[1] if case.attribute[0] == RM.DYN else -1)
        program = []
        mode = None
        waiting = []
        for number, case in enumerate(ordered):
            slot = number % GROUP
            values = (case.a, case.b, case.c) if case.opcode == OP.FMA else (case.a,)
            regs = [3 * slot + position for position in range(len(values))]
            halves = [move_in(reg, value) for reg, value in zip(regs, values)]

            # The read-back of an older case fills the wait of the high halves
            program += [low for low, _ in halves]
            if len(waiting) == READ_LAG:
                program += self.read(*waiting.pop(0))
            program += [high for _, high in halves]

            rm, wanted = case.attribute
            if rm == RM.DYN and wanted != mode:
                program.append(write_control(control_value(enables, 0, wanted),
                                             note=f"mode {attribute_text(case.attribute)}"))
                mode = wanted
            index, instr = self.operation(case, FIRST_RESULT + slot, enables)
            instr.src0, instr.src1, instr.src2 = regs + [regs[0]] * (3 - len(regs))
            program.append(instr)
            waiting.append((index, FIRST_RESULT + slot))

        for index, dst in waiting:
            program += self.read(index, dst)
        return program

    def check(self):
        """Compare every entry with the specification. Returns the number of
        entries that differ."""
        for index, (case, instr, word, flags, enables) in enumerate(self.entries):
            form = FORM_OF[case.fmt]
            enabled = flags & enables
            trap = int(bool(enabled))
            cause = next((code for flag, code in CAUSE_ORDER if enabled & flag), CAUSE.NONE)
            seen = self.reports.get(index)
            wanted = f"{describe(form, word)} flags={flag_text(flags)}"
            if trap:
                wanted = f"trap {CAUSE_NAMES[cause]} flags={flag_text(flags)}"
            if seen is None:
                self.failures.append(f"{stimulus(case)}: expected {wanted}, seen no report")
                continue
            halves = self.words.get(index, [None, None])
            result = None
            if None not in halves:
                result = (halves[1] << 64 | halves[0]) & ((1 << form.bits) - 1)
            if trap:
                same = seen.trap == 1 and seen.cause == cause and seen.flags == flags
            else:
                same = not seen.trap and seen.flags == flags and result == word
            if same:
                continue
            if seen.trap:
                got = f"trap {CAUSE_NAMES.get(seen.cause, seen.cause)}"
            elif result is None:
                got = "no read-back"
            else:
                got = f"{describe(form, result)} ({result:#x})"
            self.failures.append(f"{stimulus(case)}: expected {wanted}, "
                                 f"seen {got} flags={flag_text(seen.flags)}")
        for message in self.failures[:LEDGER_ERRORS]:
            self.bench.error(f"specification: {message}")
        if len(self.failures) > LEDGER_ERRORS:
            self.bench.error(f"specification: {len(self.failures) - LEDGER_ERRORS} more "
                             f"operations differ")
        self.bench.log.info(f"SPEC checked={len(self.entries)} differ={len(self.failures)}")
        return len(self.failures)


async def run_checked(dut, name, cases, gap=0.05, ready=0.9):
    missing = [f"{FORMAT_NAMES[fmt]} {attribute_text(attribute)}" for fmt, _ in FORMS
               for attribute in ATTRIBUTES
               if not any(case.fmt == fmt and case.attribute == attribute for case in cases)]
    assert not missing, f"{name}: no case in {', '.join(missing)}"
    bench = await open_bench(dut, name, gap=gap, ready=ready)
    ledger = Ledger(bench)
    await bench.run(ledger.program(cases))
    ledger.check()
    await bench.finish()


# ----------------------------------------------------------------------------
# Preferred exponent and zeros
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_dfma_preferred_exponent(dut):
    """The exact results of the specification's examples in every
    attribute, and zero operands of both signs in every operand place. Each
    placement of zeros runs in every attribute at the sweep length and in
    three rotating attributes below it."""
    cases = []
    for attribute in ATTRIBUTES:
        cases += [
            spec_value(fma_case(FMT.D64, attribute, one(D64, 1, -20), one(D64, 1, -20),
                                one(D64, 0, 0), "1E-20 x 1E-20 + 0E0"),
                       one(D64, 1, -40), 0),
            spec_value(fma_case(FMT.D64, attribute, one(D64, 0, 0), one(D64, 1, 0),
                                one(D64, 1, -40), "0E0 x 1E0 + 1E-40"),
                       one(D64, 1, -40), 0),
            spec_value(fma_case(FMT.D64, attribute, one(D64, 0, -5), one(D64, 1, 0),
                                one(D64, 7, 0), "0E-5 x 1 + 7"),
                       one(D64, 700000, -5), 0),
            spec_value(fma_case(FMT.D64, attribute, one(D64, 2, 0), one(D64, 3, 0),
                                one(D64, 0, 5), "2 x 3 + 0E5"),
                       one(D64, 6, 0), 0),
            spec_value(fma_case(FMT.D64, attribute, one(D64, 1, 0), one(D64, 1, 0),
                                one(D64, 1, -5), "1E0 x 1E0 + 1E-5"),
                       one(D64, 100001, -5), 0),
        ]
        for fmt, form in FORMS:
            cases += [
                spec_value(fma_case(fmt, attribute, one(form, 1, -20), one(form, 1, -20),
                                    one(form, 0, 0), "1E-20 x 1E-20 + 0E0"),
                           one(form, 1, -40), 0),
                spec_value(fma_case(fmt, attribute, one(form, 25, -1), one(form, 4, 0),
                                    one(form, 0, 0), "25E-1 x 4 + 0"),
                           one(form, 100, -1), 0),
                spec_value(fma_case(fmt, attribute, one(form, 12, -3), one(form, 1, 1),
                                    one(form, 3, -2), "12E-3 x 1E1 + 3E-2"),
                           one(form, 15, -2), 0),
                spec_value(fma_case(fmt, attribute, one(form, 10 ** (form.digits - 1)),
                                    one(form, 10), one(form, 0, -20), "10^p x 1 + 0E-20"),
                           one(form, 10 ** (form.digits - 1), 1), 0),
                spec_value(fma_case(fmt, attribute, one(form, 0, 0), one(form, 0, 0),
                                    one(form, 0, 0, 1), "+0 x +0 + -0"),
                           one(form, 0, 0, int(rounding_of(attribute) == RM.RDN)), 0),
                spec_value(fma_case(fmt, attribute, one(form, 0, 3, 1), one(form, 5, 0),
                                    one(form, 0, -2, 1), "-0 x 5 + -0"),
                           one(form, 0, -2, 1), 0),
                spec_value(fma_case(fmt, attribute, one(form, 3), one(form, 4, 0, 1),
                                    one(form, 12), "3 x -4 + 12"),
                           one(form, 0, 0, int(rounding_of(attribute) == RM.RDN)), 0),
                spec_value(fma_case(fmt, attribute, one(form, 0, form.qmin), one(form, 0, form.qmin),
                                    one(form, 0, form.qmin), "0Eqmin x 0Eqmin + 0Eqmin"),
                           one(form, 0, form.qmin), 0),
                spec_value(fma_case(fmt, attribute, one(form, 0, form.qmax), one(form, 0, form.qmax),
                                    one(form, 0, form.qmax, 1), "0Eqmax x 0Eqmax + -0Eqmax"),
                           one(form, 0, form.qmax, int(rounding_of(attribute) == RM.RDN)), 0),
            ]

    # Zeros of both signs in one, two or three places
    for fmt, form in FORMS:
        values = (one(form, 7), one(form, 3, -2, 1), one(form, form.max_coefficient, -5),
                  one(form, 1, -20), one(form, 123456, 4, 1))
        exponents = (0, -5, 7, form.qmin, form.qmax, -1)
        count = 0
        combination = 0
        for places in ((0,), (1,), (2,), (0, 1), (0, 2), (1, 2), (0, 1, 2)):
            for signs in range(1 << len(places)):
                for attribute in ATTRIBUTES:
                    words = [values[(count + position) % len(values)] for position in range(3)]
                    for bit, place in enumerate(places):
                        words[place] = one(form, 0, exponents[(count + place) % len(exponents)],
                                           signs >> bit & 1)
                    count += 1
                    if sampled(fmt, combination, attribute):
                        cases.append(fma_case(fmt, attribute, *words,
                                              f"zeros in {','.join(map(str, places))}"))
                combination += 1
    await run_checked(dut, "test_dfma_preferred_exponent", cases)


# ----------------------------------------------------------------------------
# Addend against the product
# ----------------------------------------------------------------------------
ALIGNMENT_COMBINATIONS = 12


def length_pairs(digits, index):
    """Multiplicand lengths for one distance: the four corners and two that
    rotate, so that every length meets every distance band."""
    rotating = ((index * 7) % digits + 1, (index * 11 + 3) % digits + 1)
    return ((1, 1), (1, digits), (digits, 1), (digits, digits),
            rotating, (rotating[1], rotating[0]))


@cocotb.test()
async def test_dfma_alignment(dut):
    """Short and full coefficients, 1 to p digits, in both multiplicands
    against addends at every distance from p + 3 digits above the product to
    2p + 2 below it, the distance measured between leading digits. Each
    distance runs six length pairs (the four corners and two that rotate)
    with an addend of each sign and a rotating length, in a rotating
    attribute. Below the sweep length each distance keeps two of its twelve
    pairs and signs, one addend of each sign, chosen in rotation so that
    every length, pair and attribute still occurs in each format."""
    rng = seeded("test_dfma_alignment")
    cases = []
    for fmt, form in FORMS:
        digits = form.digits
        for index, distance in enumerate(range(digits + 3, -(2 * digits + 3), -1)):
            for pair, (length_a, length_b) in enumerate(length_pairs(digits, index)):
                for sign in (0, 1):
                    a = decimal_finite(form, rng.getrandbits(1), coefficient_of_length(rng, length_a),
                               rng.randint(-digits, digits))
                    b = decimal_finite(form, rng.getrandbits(1), coefficient_of_length(rng, length_b),
                               rng.randint(-digits, digits))
                    product = classify(form, a).coefficient * classify(form, b).coefficient
                    top = classify(form, a).exponent + classify(form, b).exponent + len(str(product))
                    length_c = (index + 5 * pair + sign) % digits + 1
                    c = decimal_finite(form, sign, coefficient_of_length(rng, length_c),
                               top + distance - length_c)
                    attribute = ATTRIBUTES[(index + 3 * pair + sign) % len(ATTRIBUTES)]
                    if WHOLE_GRIDS or (2 * pair + sign - index) % ALIGNMENT_COMBINATIONS in (0, 5):
                        cases.append(fma_case(fmt, attribute, a, b, c,
                                              f"distance {distance} lengths {length_a},{length_b},{length_c}"))
    await run_checked(dut, "test_dfma_alignment", cases)


# ----------------------------------------------------------------------------
# Cancellation, range limits and special operands
# ----------------------------------------------------------------------------
def cancellation_cases(fmt, form):
    digits = form.digits
    top = form.max_coefficient
    low = 10 ** (digits - 1)
    qmin, qmax = form.qmin, form.qmax
    triples = [
        ("exact zero", one(form, 123), one(form, 45, -1, 1), one(form, 5535, -1)),
        ("exact zero, exponents apart", one(form, 2), one(form, 3), one(form, 600, -2, 1)),
        ("exact zero below qmin", one(form, 10, qmin), one(form, 1, -1), one(form, 1, qmin, 1)),
        ("exact zero, full product", one(form, top), one(form, top, 0, 1),
         one(form, top, 0)),
        ("to min_sub", one(form, low + 1, qmin), one(form, 1), one(form, low, qmin, 1)),
        ("to subnormal", one(form, low + 12345, qmin), one(form, 1), one(form, low, qmin, 1)),
        ("to subnormal, inexact", one(form, low + 1, qmin + 1), one(form, low + 3, -digits),
         one(form, low, qmin + 1, 1)),
        ("below min_sub", one(form, low + 1, qmin // 2), one(form, low + 1, qmin - qmin // 2 - digits + 1),
         one(form, low + 2, qmin + digits - 1, 1)),
        ("1 - 1E-40 x 1E-40", one(form, 1, -40), one(form, 1, -40, 1), one(form, 1)),
        ("1E20 x 1E20 - 1E-40", one(form, 1, 20), one(form, 1, 20), one(form, 1, -40, 1)),
        ("carry at qmax", one(form, top, qmax), one(form, 1), one(form, 5, qmax - 1)),
        ("carry below qmax", one(form, top, qmax - 1), one(form, 1), one(form, 5, qmax - 2)),
        ("carry to fold-down", one(form, top, qmax - 3), one(form, 1), one(form, 6, qmax - 4)),
        ("max minus half unit", one(form, top, qmax), one(form, 1), one(form, 5, qmax - 1, 1)),
        ("product above qmax", one(form, 1, qmax), one(form, 1, qmax), one(form, 1)),
        ("product above qmax, cancel", one(form, 1, qmax), one(form, 1, qmax),
         one(form, top, qmax, 1)),
        ("product folds down", one(form, 1, qmax - digits + 2), one(form, 1, digits - 3),
         one(form, 0, 0)),
        ("product below qmin", one(form, 1, qmin), one(form, 1, qmin), one(form, 1)),
        ("product below qmin, zero addend", one(form, 1, qmin), one(form, 1, qmin),
         one(form, 0, 0, 1)),
        ("product below qmin, min_sub addend", one(form, 1, qmin), one(form, 1, qmin),
         one(form, 1, qmin, 1)),
        ("zero product above qmax", one(form, 0, qmax), one(form, 5, qmax), one(form, 5)),
        ("zero product below qmin", one(form, 0, qmin), one(form, 5, qmin), one(form, 5, -3)),
        ("inf x 0 + finite", decimal_infinity(form, 0), one(form, 0, 3), one(form, 2)),
        ("0 x -inf + zero", one(form, 0, 0, 1), decimal_infinity(form, 1), one(form, 0, 0)),
        ("0 x inf + inf", one(form, 0, -3), decimal_infinity(form, 0), decimal_infinity(form, 1)),
        ("inf x 0 + qnan", decimal_infinity(form, 1), one(form, 0, 0),
         decimal_nan(form, 1, payload=77)),
        ("0 x inf + snan", one(form, 0, 0), decimal_infinity(form, 0),
         decimal_nan(form, 0, payload=55, signaling=True)),
        ("inf - inf", decimal_infinity(form, 0), one(form, 2), decimal_infinity(form, 1)),
        ("inf + inf", decimal_infinity(form, 1), one(form, 2, 0, 1), decimal_infinity(form, 0)),
        ("inf x finite + finite", decimal_infinity(form, 1), one(form, 2), one(form, top, qmax)),
        ("finite + inf", one(form, top, qmax), one(form, top, qmax), decimal_infinity(form, 1)),
        ("qnan order", decimal_nan(form, 1, payload=3), decimal_nan(form, 0, payload=4),
         decimal_nan(form, 0, payload=5, signaling=True)),
        ("snan in s1", one(form, 3), decimal_nan(form, 1, payload=6, signaling=True),
         decimal_nan(form, 0, payload=8)),
        ("qnan in s1", decimal_infinity(form, 0), decimal_nan(form, 1, payload=12), one(form, 0, 0)),
    ]
    for place in range(3):
        words = [one(form, 123456789, -4), one(form, 987654321, -6, 1), one(form, 5555, -3)]
        for position in (0, form.declets - 1):
            noisy = list(words)
            noisy[place] = decimal_with_declet(form, words[place], position,
                                               NONCANONICAL_DECLETS[(place * 5 + position) % 24])
            triples.append((f"non-canonical declet {position} in s{place}", *noisy))
        noisy = list(words)
        noisy[place] = decimal_nan(form, place & 1, signaling=place == 1,
                                   raw_trailing=NONCANONICAL_DECLETS[place + 3] | 0x2A5 << 10)
        triples.append((f"non-canonical NaN payload in s{place}", *noisy))
        noisy = list(words)
        noisy[place] = decimal_infinity(form, 0, trailing_junk=0x3FF, continuation_junk=0x15)
        triples.append((f"infinity with junk in s{place}", *noisy))
    return [fma_case(fmt, attribute, a, b, c, label)
            for number, (label, a, b, c) in enumerate(triples)
            for attribute in ATTRIBUTES if sampled(fmt, number, attribute)]


@cocotb.test()
async def test_dfma_cancellation(dut):
    """Full cancellation to an exact zero, to a subnormal and to the
    smallest subnormal, an addend far above and far below the product,
    rounding carries against the top exponent and the clamp, products far
    outside the format, 0 x infinity with every addend, NaN order and
    non-canonical operands, all in every attribute at the sweep length and
    in three rotating attributes below it."""
    cases = []
    for fmt, form in FORMS:
        cases += cancellation_cases(fmt, form)
    nines = 10 ** D128.digits - 1
    cases.append(spec_value(fma_case(FMT.D128, (RM.RTZ, 0), one(D128, 1, -40), one(D128, 1, -40, 1),
                                     one(D128), "1 - 1E-40 x 1E-40 toward zero"),
                            one(D128, nines, -D128.digits), NX))
    cases.append(spec_value(fma_case(FMT.D64, (RM.RNE, 0), one(D64, 1, D64.qmin), one(D64, 1, 0),
                                     one(D64, 0, 0), "min_sub x 1 + 0"),
                            one(D64, 1, D64.qmin), 0))
    cases.append(spec_value(fma_case(FMT.D128, (RM.RNE, 0), one(D128, D128.max_coefficient, D128.qmax),
                                     one(D128), one(D128, 5, D128.qmax - 1), "carry at qmax"),
                            decimal_infinity(D128, 0), OF | NX))
    cases.append(spec_value(fma_case(FMT.D64, (RM.RNE, 0), one(D64, 0, 0), decimal_infinity(D64, 0),
                                     decimal_nan(D64, 1, payload=77), "0 x inf + qnan"),
                            decimal_nan(D64, 1, payload=77), NV))
    await run_checked(dut, "test_dfma_cancellation", cases)


# ----------------------------------------------------------------------------
# Square root values
# ----------------------------------------------------------------------------
def root_cases(fmt, form, rng):
    digits = form.digits
    top = form.max_coefficient
    operands = [
        ("4", one(form, 4)), ("400E-1", one(form, 400, -1)), ("160E-1", one(form, 160, -1)),
        ("4E2", one(form, 4, 2)), ("9E-3", one(form, 9, -3)), ("1E1", one(form, 1, 1)),
        ("2", one(form, 2)), ("square of p/2 digits", one(form, 12345678 ** 2 % 10 ** digits, 3)),
        ("min_sub", one(form, 1, form.qmin)), ("max_sub", one(form, 10 ** (digits - 1) - 1, form.qmin)),
        ("min_sub odd", one(form, 1, form.qmin + 1)), ("largest", one(form, top, form.qmax)),
        ("1Eqmax", one(form, 1, form.qmax)),
        ("+0E7", one(form, 0, 7)), ("-0E-5", one(form, 0, -5, 1)), ("-0Eqmin", one(form, 0, form.qmin, 1)),
        ("+0Eqmax", one(form, 0, form.qmax)),
        ("-1", one(form, 1, 0, 1)), ("-min_sub", one(form, 1, form.qmin, 1)),
        ("-largest", one(form, top, form.qmax, 1)), ("-inf", decimal_infinity(form, 1)),
        ("+inf", decimal_infinity(form, 0)), ("+inf junk", decimal_infinity(form, 0, 0x155, 0x3)),
        ("-qnan", decimal_nan(form, 1, payload=321)), ("+snan", decimal_nan(form, 0, payload=9, signaling=True)),
        ("-snan", decimal_nan(form, 1, payload=10 ** (digits - 1) - 1, signaling=True)),
        ("non-canonical", decimal_with_declet(form, one(form, 12345, -2), 0, NONCANONICAL_DECLETS[7])),
    ]
    # Roots of p + 1 digits ending in 5 (a midpoint) or next to it, squared
    # and cut to the grid, so the root lies just off the rounding boundary
    for index in range(8):
        root = coefficient_of_length(rng, digits + 1)
        root = root - root % 10 + (5, 5, 4, 6, 9, 1, 5, 0)[index]
        exponent = rng.randint(-digits, digits)
        for step in (-1, 0, 1):
            value = Fraction(root * root) * Fraction(10) ** (2 * exponent)
            operands.append((f"boundary {index} step {step}", decimal_below(form, value, step)))
    return [sqrt_case(fmt, attribute, word, label)
            for number, (label, word) in enumerate(operands)
            for attribute in ATTRIBUTES if sampled(fmt, number, attribute)]


@cocotb.test()
async def test_dsqrt_values(dut):
    """Perfect squares at odd and even exponents, the smallest subnormal and
    the largest value, both zeros, negative values, infinities, NaNs and
    roots next to a rounding boundary, in every attribute at the sweep
    length and in three rotating attributes below it."""
    rng = seeded("test_dsqrt_values")
    cases = []
    for fmt, form in FORMS:
        cases += root_cases(fmt, form, rng)
    cases.append(spec_value(sqrt_case(FMT.D64, (RM.RNE, 0), one(D64, 160, -1), "sqrt 160E-1"),
                            one(D64, 40, -1), 0))
    cases.append(spec_value(sqrt_case(FMT.D64, (RM.RNE, 0), one(D64, 0, -5, 1), "sqrt -0E-5"),
                            one(D64, 0, -3, 1), 0))
    cases.append(spec_value(sqrt_case(FMT.D128, (RM.RNE, 0), one(D128, 1, D128.qmin), "sqrt min_sub"),
                            one(D128, 1, D128.qmin // 2), 0))
    cases.append(spec_value(sqrt_case(FMT.D64, (RM.RNE, 0), one(D64, 1, 0, 1), "sqrt -1"),
                            decimal_nan(D64, 0), NV))
    await run_checked(dut, "test_dsqrt_values", cases)


# ----------------------------------------------------------------------------
# Traps on FMA flags
# ----------------------------------------------------------------------------
TRAP_ENABLES = (NV, OF, UF, NX, NV | OF | UF | NX)


def trap_cases(fmt, form):
    """Operands that raise each flag an FMA can raise, and neighbours that
    do not."""
    top = form.max_coefficient
    low = 10 ** (form.digits - 1)
    return [
        ("0 x inf + 1", decimal_infinity(form, 0), one(form, 0, 0), one(form)),
        ("inf - inf", decimal_infinity(form, 1), one(form, 3), decimal_infinity(form, 0)),
        ("snan addend", one(form, 3), one(form, 4), decimal_nan(form, 1, payload=5, signaling=True)),
        ("qnan addend", one(form, 3), one(form, 4), decimal_nan(form, 0, payload=6)),
        ("0 x inf + qnan", one(form, 0, 0), decimal_infinity(form, 1), decimal_nan(form, 1, payload=2)),
        ("overflow", one(form, top, form.qmax), one(form, 10), one(form, 0, 0)),
        ("carry overflow", one(form, top, form.qmax), one(form), one(form, 5, form.qmax - 1)),
        ("largest, exact", one(form, top, form.qmax), one(form), one(form, 0, 0)),
        ("tiny inexact", one(form, low + 7, form.qmin), one(form, 1, -1), one(form, 0, 0)),
        ("tiny exact", one(form, low + 7, form.qmin + 1), one(form, 1, -1), one(form, 0, 0)),
        ("cancel to tiny", one(form, low + 1, form.qmin), one(form), one(form, low, form.qmin, 1)),
        ("inexact", one(form), one(form), one(form, 1, -40)),
        ("exact", one(form, 2), one(form, 3), one(form, 4)),
    ]


@cocotb.test()
async def test_dfma_trap_enables(dut):
    """Each flag an FMA can raise (NV, OF, UF, NX) enabled alone and all
    together, against operands that raise it and operands that do not. An
    FMA with an enabled flag traps with its cause and writes nothing. Below
    the sweep length every pair that traps runs, and each operand case runs
    without a trap under one of its other enables, in rotation."""
    bench = await open_bench(dut, "test_dfma_trap_enables", ready=0.9, ack_delay=(0, 4))
    ledger = Ledger(bench)
    for fmt, form in FORMS:
        rounds = []
        for number, (label, a, b, c) in enumerate(trap_cases(fmt, form)):
            quiet = []
            for index, enables in enumerate(TRAP_ENABLES):
                attribute = STATIC_ATTRIBUTES[(index + number) % len(STATIC_ATTRIBUTES)]
                case = fma_case(fmt, attribute, a, b, c, f"{label} enables {flag_text(enables)}")
                if WHOLE_GRIDS or reference(case)[1] & enables:
                    rounds.append((index, number, case))
                else:
                    quiet.append((index, number, case))
            if quiet:
                rounds.append(quiet[number % len(quiet)])
        for index, number, case in sorted(rounds, key=lambda item: item[:2]):
            enables = TRAP_ENABLES[index]
            program = [write_control(control_value(enables, 0, RM.RNE))]
            program += move_in(FIRST_RESULT, 0x5A5A_0000_1111_2222_3333_4444_5555_6666)
            program += ledger.program([case], enables)
            program.append(Instr(OP.MVHL, src0=24, dst=24, host=number, note="younger"))
            await bench.run(program, settle=2)
            await bench.run([write_control(0)] + read_out(FIRST_RESULT) + read_out(24), settle=2)
    ledger.check()
    await bench.finish()
    assert bench.scoreboard.traps > 0, "no FMA trapped"


@cocotb.test()
async def test_dfma_illegal_formats(dut):
    """FMA and SQRT in decimal32, binary64 and the undefined format codes
    trap with ILL, write nothing and discard the operations behind them,
    and in the three legal formats they do not."""
    bench = await open_bench(dut, "test_dfma_illegal_formats", ready=0.8, ack_delay=(0, 6))
    program = move_in(1, one(D64, 3)) + move_in(2, one(D64, 4)) + move_in(3, one(D64, 5))
    program += move_in(20, 0x1234_5678_9ABC_DEF0_0FED_CBA9_8765_4321)
    await bench.run(program)
    illegal = 0
    for opcode in (OP.FMA, OP.SQRT):
        for fmt in range(8):
            instr = Instr(opcode, fmt, RM.RNE, 1, 2, 3, 20, 0, f"format {fmt}")
            younger = [Instr(OP.MVHL, src0=21, dst=21, host=fmt, note="younger"),
                       arith(OP.ADD, FMT.D64, RM.RNE, 1, 2, 22, note="younger")]
            traps_before = bench.scoreboard.traps
            await bench.run([instr] + younger + read_out(20), settle=2)
            trapped = bench.scoreboard.traps > traps_before
            legal = fmt in (FMT.D64, FMT.D128, FMT.B128)
            illegal += not legal
            if trapped == legal or (trapped and bench.scoreboard.last_cause != CAUSE.ILL):
                bench.error(f"{'FMA' if opcode == OP.FMA else 'SQRT'} format {fmt}: expected "
                            f"{'no trap' if legal else 'trap ILL'}, seen "
                            f"{'trap ' + CAUSE_NAMES.get(bench.scoreboard.last_cause, '?') if trapped else 'no trap'}")
            await bench.run(read_out(20) + read_out(21), settle=2)
    await bench.finish()
    assert illegal == 10


# ----------------------------------------------------------------------------
# Square root early commit
# ----------------------------------------------------------------------------
def root_refused(enable, word, form):
    """Early commit of a square root is refused when NV is enabled and the
    operand is a signaling NaN or below zero (not -0), and when NX is
    enabled and the operand is finite and above zero."""
    datum = classify(form, word)
    negative = datum.sign and (datum.kind == "inf" or (datum.kind == "finite" and not datum.zero))
    if enable == NV:
        return datum.kind == "snan" or bool(negative)
    if enable == NX:
        return datum.kind == "finite" and not datum.zero and not datum.sign
    return False


def followers(count, first_dst=16, note="independent"):
    """Exact decimal128 adds on r2 and r3, which no enable makes trap."""
    return [arith(OP.ADD, FMT.D128, RM.RNE, 2 + index % 2, 3, first_dst + index % 12, note=note)
            for index in range(count)]


async def accept_span(bench, program):
    await bench.drain()
    start = len(bench.accept_cycles)
    await bench.run(program, settle=0)
    cycles = bench.accept_cycles[start:]
    return cycles[-1] - cycles[0] + 1


def setup_root(value):
    return move_all((0, value), (2, decimal_finite(D128, 0, 3, 0)),
                    (3, decimal_finite(D128, 0, 5, -1)))


@cocotb.test()
async def test_dsqrt_early_commit(dut):
    """A square root of every operand class under each enable alone. Issue
    stalls behind it exactly when the early commit rule refuses it (beyond
    the one cycle of its pipeline slot), and one that traps does so
    precisely."""
    bench = await open_bench(dut, "test_dsqrt_early_commit", gap=0.0, ready=1.0, ack_delay=(0, 3))
    failures = []
    for fmt, form in FORMS:
        operands = (("4", one(form, 4)), ("2", one(form, 2)), ("+0", one(form, 0, 3)),
                    ("-0", one(form, 0, -3, 1)), ("-1", one(form, 1, 0, 1)),
                    ("-inf", decimal_infinity(form, 1)), ("+inf", decimal_infinity(form, 0)),
                    ("qnan", decimal_nan(form, 1, payload=4)),
                    ("snan", decimal_nan(form, 0, payload=5, signaling=True)),
                    ("min_sub", one(form, 1, form.qmin)))
        for enable in (NV, DZ, OF, UF, NX):
            for label, value in operands:
                must_wait = root_refused(enable, value, form)
                # Only the measured run needs the idle cycles before it, and
                # accept_span waits them out itself
                await bench.run(setup_root(value) + [write_control(control_value(enable, 0, RM.RNE))],
                                settle=0)
                traps_before = bench.scoreboard.traps
                program = [Instr(OP.SQRT, fmt, RM.RNE, 0, 0, 0, 10, 0,
                                 f"sqrt {label} enable {flag_text(enable)}")] + followers(40)
                span = await accept_span(bench, program)
                trapped = bench.scoreboard.traps > traps_before
                stalled = span > len(program) + 1
                bench.log.info(f"ENABLE sqrt {label} fmt={FORMAT_NAMES[fmt]} enable={flag_text(enable)} "
                               f"refused={must_wait} stalled={stalled} trapped={trapped} span={span}")
                if trapped and not must_wait:
                    failures.append(f"SQRT {FORMAT_NAMES[fmt]} {label} enable {flag_text(enable)}: "
                                    f"trapped where the rule allows early commit")
                if not trapped and stalled != must_wait:
                    failures.append(f"SQRT {FORMAT_NAMES[fmt]} {label} enable {flag_text(enable)}: "
                                    f"expected {'refused' if must_wait else 'early commit'}, "
                                    f"issue {'stalled' if stalled else 'did not stall'} "
                                    f"({span} cycles for {len(program)} operations)")
                await bench.run([write_control(0)] + read_out(10), settle=0)
    for message in failures:
        bench.error(message)
    await bench.finish()


@cocotb.test()
async def test_dsqrt_early_then_trap(dut):
    """A square root that commits early, NV enabled and a positive operand,
    followed 0 to 20 operations later by an add that traps on a signaling
    NaN. The root still writes its result, which is read back after the
    acknowledge, and the trap is precise."""
    bench = await open_bench(dut, "test_dsqrt_early_then_trap", gap=0.0, ready=1.0, ack_delay=(0, 4))
    ledger = Ledger(bench)
    for fmt, form in FORMS:
        for gap in (0, 1, 3, 8, 20):
            case = sqrt_case(fmt, STATIC_ATTRIBUTES[gap % 5], one(form, 2 + gap, -gap),
                             f"early root, trap {gap} behind")
            program = setup_root(case.a) + move_in(4, decimal_nan(D64, 1, payload=3, signaling=True))
            program += move_in(10, 0x77) + [write_control(control_value(NV, 0, RM.RNE))]
            await bench.run(program)
            index, instr = ledger.operation(case, 10, NV)
            program = [instr] + followers(gap)
            program.append(arith(OP.ADD, FMT.D64, RM.RNE, 4, 4, 5, note="traps"))
            program += followers(4, note="discarded")
            await bench.run(program)
            await bench.run([write_control(0)] + ledger.read(index, 10) + read_out(5))
    ledger.check()
    await bench.finish()
    assert bench.scoreboard.traps >= 10, f"{bench.scoreboard.traps} traps, 10 planned"


# ----------------------------------------------------------------------------
# Trap and reset while an FMA or square root runs
# ----------------------------------------------------------------------------
def running_kinds():
    """The four new classes on r6 to r9, loaded by setup_running."""
    return (("dfma16", Instr(OP.FMA, FMT.D64, RM.RNE, 6, 6, 7, 10, 0, "dfma16")),
            ("dfma34", Instr(OP.FMA, FMT.D128, RM.RNE, 8, 8, 9, 10, 0, "dfma34")),
            ("dsqrt16", Instr(OP.SQRT, FMT.D64, RM.RNE, 7, 0, 0, 10, 0, "dsqrt16")),
            ("dsqrt34", Instr(OP.SQRT, FMT.D128, RM.RNE, 9, 0, 0, 10, 0, "dsqrt34")))


def setup_running():
    return move_all((2, decimal_finite(D128, 0, 3, 0)), (3, decimal_finite(D128, 0, 5, -1)),
                    (4, decimal_nan(D64, 1, payload=3, signaling=True)),
                    (6, decimal_finite(D64, 0, 1234567890123457, -8)),
                    (7, decimal_finite(D64, 0, 2, 0)),
                    (8, decimal_finite(D128, 1, 10 ** 33 + 12345, -30)),
                    (9, decimal_finite(D128, 0, 3, 0)))


@cocotb.test()
async def test_dfma_trap_in_flight(dut):
    """An older add traps on a signaling NaN while a younger FMA or square
    root of each class runs, so it is cancelled and writes nothing. Then an
    FMA traps on overflow while younger FMAs and roots run behind it."""
    bench = await open_bench(dut, "test_dfma_trap_in_flight", gap=0.0, ready=0.9, ack_delay=(0, 3))
    program = setup_running()
    program += move_in(11, decimal_finite(D64, 0, D64.max_coefficient, D64.qmax))
    program += move_in(12, decimal_finite(D64, 0, 10, 0))
    await bench.run(program)
    for label, instr in running_kinds():
        for gap in (0, 2, 5):
            program = [write_control(control_value(NV | OF, 0, RM.RNE))]
            program += move_in(10, 0x5A5A_0000_1111_2222_3333_4444_5555_6666 ^ gap)
            program += [arith(OP.ADD, FMT.D64, RM.RNE, 4, 4, 5, note=f"traps before {label}")]
            program += followers(gap, note="discarded") + [Instr(**vars(instr))]
            program += followers(3, note="discarded")
            await bench.run(program)
            await bench.run([write_control(0)] + followers(24, note="reuse") + read_out(10),
                            settle=60)
        program = [write_control(control_value(OF, 0, RM.RNE)),
                   Instr(OP.FMA, FMT.D64, RM.RNE, 11, 12, 7, 13, 0, f"overflow trap, {label}"),
                   Instr(**vars(instr)), Instr(**vars(instr))] + followers(4, note="discarded")
        await bench.run(program)
        await bench.run([write_control(0)] + read_out(10) + read_out(13))
    await bench.finish()
    assert bench.scoreboard.traps >= 16, f"{bench.scoreboard.traps} traps, 16 planned"


@cocotb.test()
async def test_dfma_reset(dut):
    """Reset while an FMA or square root of each class runs, at several
    points of its run, with an operation of the same class offered across
    the release and accepted in the first allowed cycle."""
    bench = await open_bench(dut, "test_dfma_reset", gap=0.0, ready=1.0)
    rng = seeded("test_dfma_reset")
    for label, instr in running_kinds():
        for point in (3, LATENCY[label] // 2, LATENCY[label] - 3, rng.randint(4, LATENCY[label])):
            await bench.run(setup_running())
            bench.push([Instr(**vars(instr))] + followers(4))
            await bench.wait_cycles(review.PUSH_TO_IS + point)
            bench.issue.queue.clear()
            first = Instr(**vars(instr))
            first.note = f"{label} first after reset"
            bench.push([first])
            await bench.reset(rng.randint(2, 5))
            await bench.drain()
            bench.check(bench.first_accept[-1] == RESET_TO_READY,
                        f"{label}: first accepted {bench.first_accept[-1]} cycles after the "
                        f"release edge")
            await bench.run(read_out(10))
    await bench.finish()


# ----------------------------------------------------------------------------
# Issue timing against the multiplier and the divide engine
# ----------------------------------------------------------------------------
NEW_CLASSES = ("dfma16", "dfma34", "dsqrt16", "dsqrt34")
MULTIPLIER_LABELS = ("dmul16", "dmul34", "dfma16", "dfma34")


@cocotb.test()
async def test_dfma_dependent(dut):
    """An operation that reads the result of an FMA or square root is in IS
    exactly the class latency after it."""
    bench = await open_bench(dut, "test_dfma_dependent", gap=0.0, ready=1.0)
    await bench.run(setup_running())
    failures = []
    for label, instr in running_kinds():
        await bench.drain()
        start = len(bench.is_cycles)
        await bench.run([Instr(**vars(instr)), arith(OP.ADD, instr.fmt, RM.RNE, 10, 10, 11)])
        cycles = bench.is_cycles[start:]
        distance = cycles[1] - cycles[0] if len(cycles) >= 2 else None
        bench.log.info(f"INTERVAL dependent op={label} is={distance} n=2")
        if distance != LATENCY[label]:
            failures.append(f"{label}: dependent {distance} cycles after, expected {LATENCY[label]}")
    for message in failures:
        bench.error(message)
    await bench.finish()


@cocotb.test()
async def test_dfma_next_dmul(dut):
    """A decimal multiply or FMA behind one of either kind and width that
    completes, with at least one FMA in each pair. The follower is in IS in
    the cycle the older result reaches E4 (IS + 20, 38, 24 or 42), or on
    arrival when that is later."""
    cases = [(older, follower, offset)
             for older in MULTIPLIER_LABELS for follower in MULTIPLIER_LABELS
             if "dfma" in older + follower for offset in (None, -1, 0, 1)]
    required = {(older, follower): (-1, 0, 1) for older, follower, _ in cases}
    await review.run_cancel_cases(dut, "test_dfma_next_dmul", cases, required,
                                  play=review.plain_round)


@cocotb.test()
async def test_cancelled_dfma(dut):
    """A decimal multiply, FMA, divide, square root or WRCR behind an FMA that
    a trap cancelled, and an FMA behind a cancelled multiply. The cancelled
    FMA keeps the multiplier and its E4 slot until its result would have
    reached E4."""
    cases = []
    for cancelled in MULTIPLIER_LABELS:
        for follower in MULTIPLIER_LABELS + ("wrcr",):
            if "dfma" in cancelled + follower:
                cases += [(cancelled, follower, offset, gap)
                          for gap, offset in enumerate((None, -1, 0, 1))]
    cases += [("dfma34", follower, offset, 2) for follower in ("ddiv16", "dsqrt16")
              for offset in (-1, 0, 1)]
    required = {(cancelled, follower): (-1, 0, 1) for cancelled, follower, _, _ in cases}
    await review.run_cancel_cases(dut, "test_cancelled_dfma", cases, required)


@cocotb.test()
async def test_cancelled_dsqrt(dut):
    """A divide or square root behind one that a trap cancelled, with at
    least one decimal square root in each pair. The follower is in IS in
    the cycle the cancelled result would have been forwarded, or on arrival
    when that is later."""
    cases = [(cancelled, follower, offset, gap)
             for cancelled in review.DIVIDE_CLASSES for follower in review.DIVIDE_CLASSES
             if "dsqrt" in cancelled + follower
             for gap, offset in enumerate((None, -1, 0))]
    cases += [(cancelled, "wrcr", offset, 1) for cancelled in ("dsqrt16", "dsqrt34")
              for offset in (None, -1, 0)]
    required = {(cancelled, follower): (-1, 0) for cancelled, follower, _, _ in cases}
    await review.run_cancel_cases(dut, "test_cancelled_dsqrt", cases, required)


async def divide_round(bench, older, follower, offset, index):
    """A divide or square root that commits early and completes, and one
    behind it, offered with it (offset None) or so that it reaches IS offset
    cycles from the older one's forwarding cycle. Returns the follower's
    arrival minus that cycle."""
    await bench.run(move_all((review.QUOTIENT, review.SENTINEL),
                             (review.READER, review.SENTINEL ^ index)), settle=0)
    bench.mark()
    start = bench.cycle
    stalls_before = bench.latency.stall_cycles

    leader = review.engine_op(older, review.QUOTIENT, note=f"{older} ahead of {follower}")
    after = review.engine_op(follower, review.READER, note=f"{follower} behind {older}")
    bench.push([leader, after] if offset is None else [leader])
    if not await review.wait_for(bench, lambda: bench.issued(leader) is not None, 40,
                                 f"IS of the {older}"):
        await bench.drain(settle=0)
        return None
    leader_is = bench.issued(leader)
    critical = review.critical_cycle(follower, older, leader_is)
    if offset is not None:
        while bench.cycle < critical + offset - review.PUSH_TO_IS:
            await bench.wait_cycles(1)
        bench.push([after])
    await bench.drain(settle=0)

    arrival = bench.accepted_at(after) + 1
    case = f"{follower} behind {older} (arrival {arrival - critical:+d})"
    review.judge_follower(bench, "ENGINE", case, older, leader_is, follower, after, critical,
                          (start, bench.cycle), stalls_before)
    written = bench.written(leader, review.WB_DIVIDE)
    if written != leader_is + review.LATENCY[older]:
        bench.error(f"{case}: the {older} was forwarded in cycle {written}, expected "
                    f"{leader_is + review.LATENCY[older]}")
    await bench.run(read_out(review.QUOTIENT) + read_out(review.READER), settle=0)
    return arrival - critical


@cocotb.test()
async def test_dsqrt_next_div(dut):
    """A divide or square root behind one that completes, with at least one
    decimal square root in each pair: one runs at a time, and the follower
    is in IS in the cycle the older result is forwarded."""
    cases = [(older, follower, offset)
             for older in review.DIVIDE_CLASSES for follower in review.DIVIDE_CLASSES
             if "dsqrt" in older + follower for offset in (None, -1, 0)]
    required = {(older, follower): (-1, 0) for older, follower, _ in cases}
    await review.run_cancel_cases(dut, "test_dsqrt_next_div", cases, required, play=divide_round)


ENGINE_NEW = (
    ("dfma16", lambda dst: Instr(OP.FMA, FMT.D64, RM.RNE, 0, 1, 0, dst, 0, "dfma16")),
    ("dfma34", lambda dst: Instr(OP.FMA, FMT.D128, RM.RNE, 2, 3, 2, dst, 0, "dfma34")),
    ("dsqrt16", lambda dst: Instr(OP.SQRT, FMT.D64, RM.RNE, 1, 0, 0, dst, 0, "dsqrt16")),
    ("dsqrt34", lambda dst: Instr(OP.SQRT, FMT.D128, RM.RNE, 3, 0, 0, dst, 0, "dsqrt34")),
)


@cocotb.test()
async def test_dfma_engine_slots(dut):
    """Every ordered pair of an FMA or square root class with every engine
    class, the second issued so that both results are due in the pipeline
    within a cycle of each other, with adds around them."""
    bench = await review.open_review(dut, "test_dfma_engine_slots")
    program = move_in(0, decimal_finite(D64, 0, 7, 0)) + move_in(1, decimal_finite(D64, 0, 3, 0))
    program += move_in(2, decimal_finite(D128, 0, 11, 0)) + move_in(3, decimal_finite(D128, 0, 13, 0))
    program += move_in(6, review.b128(5)) + move_in(7, review.b128(3))
    program += move_in(8, review.b128(Fraction(1, 4)))
    await bench.run(program, settle=0)
    engines = review.ENGINE + ENGINE_NEW
    for first_label, first in engines:
        for second_label, second in engines:
            if first_label not in NEW_CLASSES and second_label not in NEW_CLASSES:
                continue
            meet = review.LATENCY[first_label] - review.LATENCY[second_label]
            offsets = sorted({1} | {offset for offset in (meet - 1, meet, meet + 1) if offset > 1})
            for offset in offsets:
                program = move_all((review.FIRST_RESULT, review.SENTINEL),
                                   (review.SECOND_RESULT, review.SENTINEL))
                program += [first(review.FIRST_RESULT)] + review.fillers(offset - 1)
                program += [second(review.SECOND_RESULT)] + review.fillers(6, start=offset)
                program += read_out(review.FIRST_RESULT) + read_out(review.SECOND_RESULT)
                await review.run_round(bench, program)
    await bench.finish()
    for line in bench.latency.lines():
        if line.startswith("LATENCY"):
            bench.log.info(f"ENGINE {line}")


# ----------------------------------------------------------------------------
# Random stream
# ----------------------------------------------------------------------------
STREAM_PAIRS = (FUSED_PAIRS + ROOT_PAIRS) * 3 + (
    (OP.MUL, FMT.D64), (OP.MUL, FMT.D128), (OP.DIV, FMT.D64), (OP.DIV, FMT.D128),
    (OP.FMA, FMT.B128), (OP.SQRT, FMT.B128), (OP.ADD, FMT.D64), (OP.SUB, FMT.D128),
    (OP.ADD, FMT.B128), (OP.QUANT, FMT.D64), (OP.CMPQ, FMT.D128))


@cocotb.test()
async def test_dfma_random(dut):
    """Decimal FMAs and square roots in both formats on operands drawn for
    the addend's alignment and the root's rounding boundary, mixed with
    multiplies, divides and adds, in every attribute, with dependency
    chains, trap enables, illegal operations, valid gaps, retire
    backpressure and resets under traffic."""
    name = "test_dfma_random"
    bench = await open_bench(dut, name, gap=0.1, ready=0.7, ack_delay=(0, 10))
    rng = seeded(name)
    mix = StreamMix(pairs=STREAM_PAIRS, dependent=0.4, reload=0.1, control_write=0.03,
                    trap_enable=0.4, illegal=0.01, dynamic=0.3, fresh_fused=0.8)
    stream = RandomStream(rng, mix)
    total = max(300, RANDOM_OPS // 20)
    sent = 0
    resets = 0
    chunks = 0
    while sent < total:
        chunk = stream.take(min(100, total - sent))
        sent += len(chunk)
        chunks += 1
        bench.push(chunk)
        await bench.wait_cycles(rng.randint(40, 400))
        # The second chunk is always cut, so the short CI stream has a reset too
        if chunks == 2 or rng.random() < 0.1:
            bench.issue.queue.clear()
            await bench.reset(rng.randint(2, 5))
            resets += 1
        while len(bench.issue.queue) > 30:
            await bench.wait_cycles(10)
    await bench.finish()
    figures = bench.latency.figures
    counts = " ".join(f"{label}={figures.get(label, (0, 0, 0))[2]}" for label in NEW_CLASSES)
    bench.log.info(f"DFMA random sent={sent} resets={resets} {counts}")
    missing = [label for label in NEW_CLASSES if label not in figures]
    assert not missing, f"classes {missing} never completed in the stream"
