# ============================================================================
# test_top_cover.py : directed cases for the functional cover points
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_tb.bench import RESET_TO_READY, open_bench
from rdq_tb.encodings import (ANY_FORMAT, DZ, FMT, LEGAL_FORMATS, NV, NX, OF, OP, RM, UF,
                              WRITES_REGISTER, control_value)
from rdq_tb.operands import (B64, B128, D32, D64, D128, NONCANONICAL_DECLETS, binary128_exact,
                             binary_word, decimal_finite, decimal_infinity, decimal_nan,
                             decimal_with_declet)
from rdq_tb.program import (Case, Instr, arith, case_program, load, move_in, read_out, store,
                            unary, write_control)

BASE = 0x2000
MODES = (RM.RNE, RM.RTZ, RM.RUP, RM.RDN, RM.RNA)
EVERY_MODE = [(mode, 0) for mode in MODES]
DECIMAL_FORMS = {FMT.D32: D32, FMT.D64: D64, FMT.D128: D128}
BINARY_FORMS = {FMT.B64: B64, FMT.B128: B128}
ACCESS = {FMT.D32: 4, FMT.D64: 8, FMT.B64: 8, FMT.D128: 16, FMT.B128: 16}
RESULT_REGS = list(range(20, 32))


def b128(value):
    return binary128_exact(Fraction(value))


def negate(word, bits):
    return word ^ (1 << (bits - 1))


# ----------------------------------------------------------------------------
# Operands of every class
# ----------------------------------------------------------------------------
def class_operands(fmt):
    """Zero, subnormal, normal, infinity, quiet and signaling NaN, and for
    decimal formats one finite operand per non-canonical declet position."""
    if fmt in DECIMAL_FORMS:
        form = DECIMAL_FORMS[fmt]
        named = [("zero", decimal_finite(form, 0, 0, 3)),
                 ("subnormal", decimal_finite(form, 1, 1234, form.qmin)),
                 ("normal", decimal_finite(form, 0, 7 * 10 ** (form.digits - 2) + 31, -4)),
                 ("infinity", decimal_infinity(form, 1)),
                 ("qnan", decimal_nan(form, 0, payload=12)),
                 ("snan", decimal_nan(form, 1, payload=7, signaling=True))]
        for position in range(form.declets):
            declet = NONCANONICAL_DECLETS[(5 * position) % len(NONCANONICAL_DECLETS)]
            word = decimal_with_declet(form, decimal_finite(form, position % 2, 5, -2),
                                       position, declet)
            named.append((f"declet {position}", word))
        return named
    form = BINARY_FORMS[fmt]
    top = form.max_biased
    return [("zero", binary_word(form, 1, 0, 0)),
            ("subnormal", binary_word(form, 0, 0, 0x5A5)),
            ("normal", binary_word(form, 0, (top >> 1) + 3, 0x123456789)),
            ("infinity", binary_word(form, 0, top, 0)),
            ("qnan", binary_word(form, 1, top, 1 << (form.fraction - 1) | 9)),
            ("snan", binary_word(form, 0, top, 5))]


def sweep_operations(fmt):
    """Opcodes that read register operands in this format, with the number
    of sources each reads."""
    table = []
    for opcode, formats in LEGAL_FORMATS.items():
        if fmt not in formats or opcode in (OP.LD, OP.CVTSF, OP.CVTUF):
            continue
        if opcode == OP.FMA:
            count = 3
        elif opcode in (OP.RINT, OP.RINTX, OP.SCALEB, OP.LOGB, OP.CLASS, OP.NEG, OP.ABS,
                        OP.SQRT, OP.CVTW, OP.CVTN, OP.CVTFS, OP.CVTFU, OP.ST):
            count = 1
        else:
            count = 2
        table.append((opcode, count))
    return table


def class_sweep(fmt):
    """Every operation on every operand class in each of its sources. Source
    k of operation i reads operand (i + k) mod n, so the n operations of one
    opcode put every class in every source."""
    named = class_operands(fmt)
    count = len(named)
    program = []
    for reg, (_, word) in enumerate(named):
        program += move_in(reg, word)
    pending = []
    slot = 0
    for opcode, sources in sweep_operations(fmt):
        for index in range(count):
            regs = [(index + k) % count for k in range(3)]
            rm = MODES[index % len(MODES)]
            note = " ".join(named[reg][0] for reg in regs[:sources])
            if opcode == OP.ST:
                address = BASE + ACCESS[fmt] * index
                program.append(Instr(OP.ST, fmt, rm, regs[0], 0, 0, 0, address, note=note))
                continue
            host = 3 if opcode == OP.SCALEB else 0
            dst = RESULT_REGS[slot % len(RESULT_REGS)]
            slot += 1
            program.append(Instr(opcode, fmt, rm, regs[0], regs[1], regs[2], dst, host,
                                 note=note))
            if opcode in WRITES_REGISTER:
                pending.append(dst)
            if len(pending) == len(RESULT_REGS) or slot % len(RESULT_REGS) == 0:
                for reg in pending:
                    program += read_out(reg)
                pending = []
    for reg in pending:
        program += read_out(reg)
    return program


@cocotb.test()
async def test_class_every_source(dut):
    """Each operation of each format with every operand class in every
    source it reads, the non-canonical declet in every position included."""
    bench = await open_bench(dut, "test_class_every_source", gap=0.05, ready=0.9)
    bench.l1.ready_probability = 1.0
    bench.l1.delay = (1, 4)
    for fmt in (FMT.D32, FMT.D64, FMT.D128, FMT.B64, FMT.B128):
        await bench.run(class_sweep(fmt))
    await bench.finish()


# ----------------------------------------------------------------------------
# Every opcode and format
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_every_opcode_format(dut):
    """Every legal pair of opcode and format, the format-free operations
    with each of the eight format codes."""
    bench = await open_bench(dut, "test_every_opcode_format", ready=0.9)
    bench.l1.ready_probability = 1.0
    bench.l1.delay = (1, 4)
    program = move_in(1, decimal_finite(D128, 0, 25, -1)) + move_in(2, b128(3))
    program += move_in(3, decimal_finite(D64, 0, 8, 0))
    program += move_in(4, 0x3F80_0000)
    for opcode, formats in LEGAL_FORMATS.items():
        for fmt in formats:
            source = 2 if fmt == FMT.B128 else 3 if fmt in (FMT.D64, FMT.D32, FMT.B64) else 1
            if opcode == OP.LD:
                program.append(load(fmt, BASE + 0x100, 10))
            elif opcode == OP.ST:
                program.append(store(fmt, source, BASE + 0x100 + 16 * fmt))
            elif opcode in (OP.CVTSF, OP.CVTUF):
                program.append(Instr(opcode, fmt, RM.RNE, 0, 0, 0, 11, 1234567))
            else:
                program.append(Instr(opcode, fmt, RM.RNE, source, source, source, 12,
                                     2 if opcode == OP.SCALEB else 0))
    for opcode in ANY_FORMAT:
        for fmt in range(8):
            if opcode in (OP.MVHL, OP.MVHH):
                program.append(Instr(opcode, fmt, RM.RNE, 13, 0, 0, 13, 0x1111 * (fmt + 1)))
            elif opcode == OP.WRCR:
                program.append(write_control(control_value(0, 0, RM.RNE)))
                program[-1].fmt = fmt
            else:
                program.append(Instr(opcode, fmt, RM.RNE, 13, 0, 0, 0, 0))
    await bench.run(program)
    await bench.finish()


# ----------------------------------------------------------------------------
# Rounding direction per attribute
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_rounding_directions(dut):
    """Sums that are exact, fall below half a unit and fall above it, both
    signs, every attribute, each format."""
    cases = []
    for fmt, form in ((FMT.D64, D64), (FMT.D128, D128)):
        big = 10 ** (form.digits - 1) + 12345
        for sign in (0, 1):
            a = decimal_finite(form, sign, big, 0)
            for label, b in (("exact", decimal_finite(form, sign, 5, 0)),
                             ("below half", decimal_finite(form, sign, 3, -1)),
                             ("above half", decimal_finite(form, sign, 7, -1))):
                cases += [Case(OP.ADD, fmt, attribute, a, b, label) for attribute in EVERY_MODE]
    for sign in (0, 1):
        one = binary_word(B128, sign, 16383, 0)
        for label, b in (("exact", binary_word(B128, sign, 16383, 0)),
                         ("below half", binary_word(B128, sign, 16383 - 114, 1 << 111)),
                         ("above half", binary_word(B128, sign, 16383 - 113, 1 << 111))):
            cases += [Case(OP.ADD, FMT.B128, attribute, one, b, label) for attribute in EVERY_MODE]
    bench = await open_bench(dut, "test_rounding_directions", ready=0.9)
    await bench.run(case_program(cases))
    await bench.finish()


# ----------------------------------------------------------------------------
# Exponent gaps
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_exponent_gaps(dut):
    """Decimal sums with the exponent gap below, at and above the leading
    zeros of the larger-exponent operand and past the window, and binary
    differences with gaps of 0, 1, 2 and more."""
    cases = []
    for fmt, form in ((FMT.D64, D64), (FMT.D128, D128)):
        lead = form.digits - 5
        for gap in (2, lead, lead + 3, lead + 40):
            a = decimal_finite(form, 0, 12345, 10)
            b = decimal_finite(form, 1, 678, 10 - gap)
            cases += [Case(OP.ADD, fmt, attribute, a, b, f"gap {gap}") for attribute in EVERY_MODE[:2]]
            cases.append(Case(OP.SUB, fmt, EVERY_MODE[2], b, a, f"gap {gap} swapped"))
    for gap in (0, 1, 2, 7):
        a = b128(Fraction(3, 2) * 2 ** 20)
        b = b128(Fraction(5, 4) * Fraction(2) ** (20 - gap))
        cases += [Case(OP.SUB, FMT.B128, attribute, a, b, f"gap {gap}") for attribute in EVERY_MODE[:2]]
        cases.append(Case(OP.ADD, FMT.B128, EVERY_MODE[3], negate(b, 128), a, f"gap {gap} as add"))
    bench = await open_bench(dut, "test_exponent_gaps", ready=0.9)
    await bench.run(case_program(cases))
    await bench.finish()


# ----------------------------------------------------------------------------
# Decimal subtraction through HC
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_hc_full_length_decimal64(dut):
    """Full-length decimal64 subtraction where the operand placed as X is
    the smaller one, and its exact zero, under every attribute."""
    small = decimal_finite(D64, 0, 1234567890123456, 3)
    large = decimal_finite(D64, 0, 9876543210987654, 3)
    cases = []
    for attribute in EVERY_MODE:
        cases.append(Case(OP.SUB, FMT.D64, attribute, small, large, "|a| < |b|"))
        cases.append(Case(OP.ADD, FMT.D64, attribute, small, negate(large, 64), "as add"))
        cases.append(Case(OP.SUB, FMT.D64, attribute, large, large, "a - a"))
        cases.append(Case(OP.SUB, FMT.D128, attribute, decimal_finite(D128, 1, 10 ** 33 + 7, 0),
                          decimal_finite(D128, 1, 10 ** 33 + 7, 0), "a - a"))
    bench = await open_bench(dut, "test_hc_full_length_decimal64", ready=0.9)
    await bench.run(case_program(cases))
    await bench.finish()


# ----------------------------------------------------------------------------
# Result classes of every result format
# ----------------------------------------------------------------------------
def result_cases():
    cases = []
    one = EVERY_MODE[0]
    up = (RM.RUP, 0)
    # Narrowing to decimal32 and decimal64
    for fmt, form, narrow in ((FMT.D64, D64, D32), (FMT.D128, D128, D64)):
        values = [("exact", decimal_finite(form, 0, 1234567, -3)),
                  ("inexact", decimal_finite(form, 1, 10 ** (form.digits - 1) + 7, -2)),
                  ("tiny", decimal_finite(form, 0, 123456789, narrow.qmin - 6)),
                  ("underflow to zero", decimal_finite(form, 1, 3, narrow.qmin - 9)),
                  ("overflow", decimal_finite(form, 0, 1, narrow.qmax + narrow.digits + 2))]
        cases += [Case(OP.CVTN, fmt, one, word, name=label) for label, word in values]
    # Narrowing to binary64, tininess after rounding at 2^-1022
    min64 = Fraction(2) ** -1022
    values = [("exact", b128(Fraction(5, 4))),
              ("inexact", b128(1 + Fraction(1, 2 ** 80))),
              ("tiny", b128(min64 / 8 * (1 + Fraction(1, 2 ** 70)))),
              ("underflow to zero", b128(Fraction(2) ** -1100)),
              ("overflow", b128(Fraction(2) ** 2000)),
              ("tiny, rounds to 2^emin", b128(min64 * (1 - Fraction(1, 2 ** 53))))]
    cases += [Case(OP.CVTN, FMT.B128, one, word, name=label) for label, word in values]
    cases.append(Case(OP.CVTN, FMT.B128, up, b128(min64 * (1 - Fraction(1, 2 ** 60))),
                      name="not tiny after rounding"))
    # Multiplies in the wide formats
    for fmt, form in ((FMT.D64, D64), (FMT.D128, D128)):
        full = 10 ** (form.digits - 1) + 987654321
        low = form.qmin // 2
        cases += [Case(OP.MUL, fmt, one, decimal_finite(form, 0, full, low),
                       decimal_finite(form, 0, 3, low - 5), "tiny product"),
                  Case(OP.MUL, fmt, one, decimal_finite(form, 1, 1, low),
                       decimal_finite(form, 0, 1, low - 20), "underflow to zero"),
                  Case(OP.MUL, fmt, one, decimal_finite(form, 0, full, form.qmax // 2 + 9),
                       decimal_finite(form, 0, full, form.qmax // 2 + 9), "overflow")]
    min128 = Fraction(2) ** -16382
    cases += [Case(OP.MUL, FMT.B128, one, b128(Fraction(2) ** -16000),
                   b128((1 + Fraction(1, 2 ** 112)) * Fraction(2) ** -400), "tiny product"),
              Case(OP.MUL, FMT.B128, one, b128(Fraction(2) ** -10000),
                   b128(Fraction(2) ** -10000), "underflow to zero"),
              Case(OP.MUL, FMT.B128, one, b128(Fraction(2) ** 10000),
                   b128(Fraction(2) ** 10000), "overflow"),
              Case(OP.MUL, FMT.B128, up, b128(min128), b128(1 - Fraction(1, 2 ** 113)),
                   "tiny, rounds to 2^emin"),
              Case(OP.MUL, FMT.B128, one, b128(min128), b128(1 - Fraction(1, 2 ** 113)),
                   "tie at 2^emin"),
              Case(OP.MUL, FMT.B128, up, b128(min128 * (1 + Fraction(1, 2 ** 112))),
                   b128(1 - Fraction(1, 2 ** 112)), "not tiny after rounding")]
    return cases


@cocotb.test()
async def test_result_classes(dut):
    """Exact, inexact, tiny, zero by underflow and overflow results in each
    result format, and binary results at 2^emin on both sides of tininess
    after rounding."""
    bench = await open_bench(dut, "test_result_classes", ready=0.9)
    await bench.run(case_program(result_cases()))
    await bench.finish()


# ----------------------------------------------------------------------------
# Traps and their context
# ----------------------------------------------------------------------------
def trap_setup():
    program = move_in(1, decimal_nan(D64, 0, payload=5, signaling=True))
    program += move_in(2, decimal_finite(D64, 0, 3, 0))
    program += move_in(3, decimal_finite(D128, 0, 1, 0)) + move_in(4, decimal_finite(D128, 0, 7, 0))
    program += move_in(5, b128(3)) + move_in(6, b128(7))
    program.append(write_control(control_value(NV, 0, RM.RNE)))
    return program


def trapping_add():
    return arith(OP.ADD, FMT.D64, RM.RNE, 1, 2, 8, note="traps")


def fillers(count, first=16):
    return [arith(OP.ADD, FMT.D64, RM.RNE, 2, 2, first + index % 4, note="younger")
            for index in range(count)]


@cocotb.test()
async def test_trap_context(dut):
    """A trap taken while each engine holds a younger operation, while a
    younger load is outstanding, while an older store waits for the L1 and
    with every pipeline stage occupied."""
    bench = await open_bench(dut, "test_trap_context", ready=1.0, ack_delay=(2, 6))
    bench.l1.ready_probability = 1.0
    await bench.run(trap_setup())
    engines = [arith(OP.MUL, FMT.B128, RM.RNE, 5, 6, 9, note="bmul"),
               Instr(OP.FMA, FMT.B128, RM.RNE, 5, 6, 5, 9, note="fma"),
               arith(OP.MUL, FMT.D128, RM.RNE, 3, 4, 9, note="dmul"),
               arith(OP.MUL, FMT.D64, RM.RNE, 2, 2, 9, note="dmul"),
               arith(OP.DIV, FMT.D128, RM.RNE, 3, 4, 9, note="ddiv"),
               arith(OP.DIV, FMT.B128, RM.RNE, 5, 6, 9, note="bdiv"),
               unary(OP.SQRT, FMT.B128, RM.RNE, 6, 9, note="sqrt")]
    for engine in engines:
        await bench.run([trapping_add()] + fillers(2) + [engine] + fillers(10), settle=80)

    # Younger load still outstanding
    bench.l1.delay = (40, 60)
    await bench.run([trapping_add(), load(FMT.D64, BASE, 20), load(FMT.D128, BASE + 16, 21)],
                    settle=80)
    bench.l1.delay = (1, 6)

    # Older store held at the port. The adds between them give the store
    # time to reach the port before the trap is taken.
    bench.l1.ready_forced = 0
    bench.push([store(FMT.D64, 2, BASE + 64)] + fillers(4) + [trapping_add()] + fillers(4))
    await bench.wait_cycles(40)
    bench.l1.ready_forced = None
    await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_early_commit_enables(dut):
    """Early commit taken and refused under each trap enable alone, for the
    divide and the square root."""
    bench = await open_bench(dut, "test_early_commit_enables", ready=1.0, ack_delay=(0, 3))

    def d64(coefficient, exponent, sign=0):
        return decimal_finite(D64, sign, coefficient, exponent)

    cases = {
        NV: [(OP.DIV, d64(1, 0), d64(3, 0)), (OP.DIV, d64(0, 0), d64(0, 0)),
             (OP.SQRT, b128(4), 0), (OP.SQRT, b128(-4), 0)],
        DZ: [(OP.DIV, d64(1, 0), d64(3, 0)), (OP.DIV, d64(1, 0), d64(0, 0)),
             (OP.SQRT, b128(4), 0)],
        OF: [(OP.DIV, d64(1, 0), d64(3, 0)), (OP.DIV, d64(1, 200), d64(1, -184)),
             (OP.SQRT, b128(4), 0)],
        UF: [(OP.DIV, d64(1, 0), d64(3, 0)), (OP.DIV, d64(1, -200), d64(1, 183)),
             (OP.SQRT, b128(4), 0)],
        NX: [(OP.DIV, d64(0, 0), d64(3, 0)), (OP.DIV, d64(1, 0), d64(2, 0)),
             (OP.SQRT, b128(0), 0), (OP.SQRT, b128(4), 0)],
    }
    for enable, group in cases.items():
        for opcode, a, b in group:
            fmt = FMT.B128 if opcode == OP.SQRT else FMT.D64
            program = move_in(0, a) + move_in(1, b)
            program.append(write_control(control_value(enable, 0, RM.RNE)))
            program.append(Instr(opcode, fmt, RM.RNE, 0, 1, 0, 12, note=f"enable {enable:#x}"))
            program += fillers(6) + read_out(12) + [write_control(0)]
            await bench.run(program)
    await bench.finish()


# ----------------------------------------------------------------------------
# Full queues
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_full_buffer_and_report_queue(dut):
    """The host holds retire_ready low until the report queue and the
    completion buffer are both full, then drains them."""
    bench = await open_bench(dut, "test_full_buffer_and_report_queue", ready=1.0)
    bench.retire.ready_probability = 0.0
    program = move_in(2, decimal_finite(D64, 0, 3, 0))
    program += fillers(96)
    bench.push(program)
    await bench.wait_cycles(160)
    bench.retire.ready_probability = 1.0
    await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_full_buffer_behind_divide(dut):
    """A divide refused early commit by the inexact enable, exact so that
    it does not trap, holds the head while younger adds fill the buffer."""
    bench = await open_bench(dut, "test_full_buffer_behind_divide", ready=1.0)
    program = move_in(0, decimal_finite(D128, 0, 1, 0)) + move_in(1, decimal_finite(D128, 0, 2, 0))
    program += move_in(2, decimal_finite(D64, 0, 3, 0))
    program.append(write_control(control_value(NX, 0, RM.RNE)))
    program.append(arith(OP.DIV, FMT.D128, RM.RNE, 0, 1, 12, note="refused"))
    program += fillers(24) + read_out(12)
    await bench.run(program)
    await bench.finish()


@cocotb.test()
async def test_memory_queues_full(dut):
    """Eight loads outstanding that return out of order and a ninth that
    waits, eight stores held at the port, and a load behind an overlapping
    older store."""
    bench = await open_bench(dut, "test_memory_queues_full", ready=1.0)
    bench.l1.ready_probability = 1.0
    for index in range(16):
        bench.l1.preload(BASE + 16 * index, 0x0123_4567_89AB_CDEF * (index + 1), 16)
    bench.l1.delay = (20, 70)
    await bench.run([load(FMT.D64, BASE + 8 * index, index) for index in range(12)])

    bench.l1.delay = (1, 6)
    bench.l1.ready_forced = 0
    program = move_in(20, 0xDEAD_BEEF)
    program.append(store(FMT.D64, 20, BASE + 0x200))
    program.append(load(FMT.D32, BASE + 0x200 + 4, 21, note="behind the store"))
    program += [store(FMT.D64, 20, BASE + 0x208 + 8 * index) for index in range(10)]
    bench.push(program)
    await bench.wait_cycles(60)
    bench.l1.ready_forced = None
    await bench.drain()
    await bench.finish()


# ----------------------------------------------------------------------------
# Reset under load
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_engines_busy(dut):
    """Reset while each engine is busy and while loads are outstanding, with
    an operation and then a load offered across the release."""
    bench = await open_bench(dut, "test_reset_engines_busy", ready=1.0)
    bench.l1.ready_probability = 1.0
    setup = move_in(3, decimal_finite(D128, 0, 1, 0)) + move_in(4, decimal_finite(D128, 0, 7, 0))
    setup += move_in(5, b128(3)) + move_in(6, b128(7))
    busy = [[arith(OP.MUL, FMT.B128, RM.RNE, 5, 6, 9 + index) for index in range(4)],
            [arith(OP.MUL, FMT.D128, RM.RNE, 3, 4, 9)],
            [arith(OP.DIV, FMT.D128, RM.RNE, 3, 4, 9)],
            [arith(OP.DIV, FMT.B128, RM.RNE, 5, 6, 9)],
            [load(FMT.D128, BASE + 16 * index, 10 + index) for index in range(4)]]
    for index, program in enumerate(busy):
        await bench.run(setup)
        bench.l1.delay = (30, 50)
        bench.push(program)
        await bench.wait_cycles(12)
        bench.issue.queue.clear()
        first = load(FMT.D64, BASE, 20) if index % 2 else arith(OP.ADD, FMT.D64, RM.RNE, 0, 0, 21)
        bench.push([first])
        await bench.reset(2 + index % 2)
        bench.l1.delay = (1, 6)
        await bench.drain()
        assert bench.first_accept[-1] == RESET_TO_READY, \
            f"first accepted {bench.first_accept[-1]} cycles after the release edge"
    await bench.finish()
