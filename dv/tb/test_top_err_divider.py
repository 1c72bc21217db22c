# ============================================================================
# test_top_err_divider.py : divider check aliases and operand capture faults
# ============================================================================

from dataclasses import dataclass
from fractions import Fraction

import cocotb

from rdq_model import Deferred, check_error
from rdq_model.ops import execute

from rdq_tb.bench import open_bench
from rdq_tb.encodings import DEFS, FMT, NX, OP, RM, control_value
from rdq_tb.faults import REGISTER_DATA, REGISTER_PARITY, FaultError, FaultInjector
from rdq_tb.operands import D64, D128, binary128_exact, decimal_finite
from rdq_tb.program import arith, load, move_in, read_out, store, unary, write_control

CHK_DDIV = DEFS["RDQ_CHK_DDIV"]
CHK_BDIV = DEFS["RDQ_CHK_BDIV"]

# Register plan
DIVIDEND, DIVISOR, ONE, RESULT, OTHER_RESULT = 1, 2, 7, 12, 13
MEMORY = 0x7400

# ----------------------------------------------------------------------------
# Flops and counts
# ----------------------------------------------------------------------------
# Names below rdq_top and counts from doc/architecture.rst section 10.6.
# Count c of either divider is cycle IS + 3 + c. The held operand registers
# are first read at count 0, which was the cycle their residues were
# captured in before those moved to E2. The decimal quotient register is
# final in the first tail count k - 5 and is selected by the remainder sign
# at k - 4. The binary quotient is final in the tail count 58.
QUOTIENT_DIGITS  = "u_div.u_ddiv.ddiv_quo_it"
REMAINDER_SIGN   = "u_div.u_ddiv.ddiv_rem_neg_t2"
DECIMAL_DIVIDEND = "u_div.u_ddiv.ddiv_norm0_e3"
DECIMAL_DIVISOR  = "u_div.u_ddiv.ddiv_norm1_e3"
QUOTIENT_BITS    = "u_div.u_bdiv.bdiv_q"
BINARY_DIVISOR   = "u_div.u_bdiv.bdiv_d"

COUNT_BASE   = 3
CAPTURE      = 0
BINARY_TAIL  = 58
DECIMAL_K    = {(OP.DIV, FMT.D64): DEFS["RDQ_K_DDIV16"], (OP.DIV, FMT.D128): DEFS["RDQ_K_DDIV34"],
                (OP.SQRT, FMT.D64): DEFS["RDQ_K_DSQRT16"],
                (OP.SQRT, FMT.D128): DEFS["RDQ_K_DSQRT34"]}
PRECISION    = {FMT.D64: 16, FMT.D128: 34, FMT.B128: 113}
FIELD_DIGITS = 36

DECIMAL_MODULUS = 9
BINARY_MODULUS  = 15


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Case:
    name:     str
    opcode:   int
    fmt:      int
    dividend: int
    divisor:  int
    flop:     str
    expected: str
    bit:      int = None


def decimal_case(name, opcode, fmt, dividend, divisor, flop, expected, bit=None):
    form = D64 if fmt == FMT.D64 else D128
    return Case(name, opcode, fmt, decimal_finite(form, 0, dividend, 0),
                decimal_finite(form, 0, divisor, 0) if divisor else 0, flop, str(expected), bit)


def binary_case(name, opcode, dividend, divisor, flop, expected, bit=None):
    return Case(name, opcode, FMT.B128, binary128_exact(Fraction(dividend)),
                binary128_exact(Fraction(divisor)) if divisor else 0, flop, str(expected), bit)


# Quotient aliases
# Each divisor is 0 modulo the check and each quotient is exact, so the
# remainder ends at zero and the unshifted quotient register is selected.
NINES = 10 ** 19 - 1
D128_QUOTIENT = decimal_case("D128 DIV quotient", OP.DIV, FMT.D128, NINES * 12345678901234,
                             NINES, QUOTIENT_DIGITS, 12345678901234)
D64_QUOTIENT  = decimal_case("D64 DIV quotient", OP.DIV, FMT.D64, 729 * 5417, 729,
                             QUOTIENT_DIGITS, 5417)
B128_QUOTIENT = binary_case("B128 DIV quotient", OP.DIV, Fraction(45, 16), Fraction(15, 8),
                            QUOTIENT_BITS, 3)

# Root aliases
# Exact roots, so the flip can be chosen from the root's own residue. The
# decimal roots have digit sums 5 and 4 modulo 9, the binary root is 7.
D64_ROOT   = decimal_case("D64 SQRT root", OP.SQRT, FMT.D64, 31415 ** 2, 0, QUOTIENT_DIGITS,
                          31415)
D128_ROOT  = decimal_case("D128 SQRT root", OP.SQRT, FMT.D128, 1111111111111 ** 2, 0,
                          QUOTIENT_DIGITS, 1111111111111)
B128_ROOT  = binary_case("B128 SQRT root", OP.SQRT, 49, 0, QUOTIENT_BITS, 7)

# Held operands at count 0
# Bit 84 is digit 21 of a normalized decimal operand, a zero digit of every
# operand below, and the bit of the campaign's silent divisor flip.
D64_DIVISOR_CAPTURE   = decimal_case("D64 DIV divisor capture", OP.DIV, FMT.D64, 1234567, 8091,
                                     DECIMAL_DIVISOR, 8091, 84)
# With its digit 21 set, the divisor 8 becomes 8.000000000001, which divides
# this dividend exactly. The flipped divide is then exact and raises no
# inexact trap that would keep the quotient out of the register.
D64_DIVISOR_CAPTURE_EXACT = decimal_case("D64 DIV divisor capture, exact after the flip", OP.DIV,
                                         FMT.D64, 8000000000001 * 125, 8, DECIMAL_DIVISOR, 8,
                                         84)
D128_DIVISOR_CAPTURE  = decimal_case("D128 DIV divisor capture", OP.DIV, FMT.D128,
                                     10 ** 25 + 3, 7, DECIMAL_DIVISOR, 7, 84)
D128_DIVIDEND_CAPTURE = decimal_case("D128 DIV dividend capture", OP.DIV, FMT.D128,
                                     10 ** 25 + 3, 7, DECIMAL_DIVIDEND, 10 ** 25 + 3, 84)
D64_RADICAND_CAPTURE  = decimal_case("D64 SQRT radicand capture", OP.SQRT, FMT.D64, 2, 0,
                                     DECIMAL_DIVIDEND, 2, 84)
B128_DIVISOR_CAPTURE  = binary_case("B128 DIV divisor capture", OP.DIV, 10, 3, BINARY_DIVISOR,
                                    3, 60)


# ----------------------------------------------------------------------------
# Flip choice
# ----------------------------------------------------------------------------
class PremiseError(AssertionError):
    pass


def digits_of(value):
    return [(value >> 4 * place) & 0xF for place in range(FIELD_DIGITS)]


def significant_digits(digits):
    places = [place for place, digit in enumerate(digits) if digit]
    if not places:
        return "", None, None
    high, low = max(places), min(places)
    return "".join(str(digits[place]) for place in range(high, low - 1, -1)), high, low


def odd_part(value):
    low = (value & -value).bit_length() - 1
    return value >> low, value.bit_length() - 1, low


def power_with_residue(target, modulus, places):
    """First place whose power of two is target modulo the check, as the
    residue of a 0 to 1 flip at that place."""
    for place in places:
        if pow(2, place, modulus) == target % modulus:
            return place
    return None


def choose_decimal(case, value):
    """Quotient or root digit flip that the residue relation cannot see: any
    flip when the divisor is 0 modulo 9, else a flip delta of a zero digit
    with 2S + delta 0 modulo 9."""
    digits = digits_of(value)
    if any(digit > 9 for digit in digits):
        raise PremiseError(f"{case.name}: {case.flop} holds a digit above 9 ({value:#x})")
    text, high, low = significant_digits(digits)
    if text.strip("0") != case.expected.strip("0"):
        raise PremiseError(f"{case.name}: {case.flop} holds digits {text}, not {case.expected}")
    place = low - 2
    if place < 0 or high - place >= PRECISION[case.fmt] - 1:
        raise PremiseError(f"{case.name}: no zero digit inside the precision below {text}")
    if case.opcode == OP.DIV:
        return 4 * place
    root = sum(digits) % DECIMAL_MODULUS
    bit = power_with_residue(-2 * root, DECIMAL_MODULUS, range(4))
    if bit is None:
        raise PremiseError(f"{case.name}: root residue {root} admits no aliasing 0 to 1 flip")
    return 4 * place + bit


def choose_binary(case, value):
    """Quotient or root bit flip that the residue relation cannot see, with
    the quotient field read in 4-bit groups from bit 0."""
    odd, high, low = odd_part(value)
    if str(odd) != case.expected:
        raise PremiseError(f"{case.name}: {case.flop} holds {value:#x}, odd part {odd}, not "
                           f"{case.expected}")
    start = low - 8
    if case.opcode == OP.DIV:
        return start
    root = value % BINARY_MODULUS
    bit = power_with_residue(-2 * root, BINARY_MODULUS, range(start, start - 4, -1))
    if bit is None:
        raise PremiseError(f"{case.name}: root residue {root} admits no aliasing 0 to 1 flip")
    if high - bit >= PRECISION[case.fmt] - 1:
        raise PremiseError(f"{case.name}: bit {bit} lies below the precision")
    return bit


def check_capture(case, value):
    """A held operand at count 0 must hold the operand, with the flipped bit
    clear."""
    if case.fmt == FMT.B128:
        odd = odd_part(value)[0] if value else 0
        held = str(odd)
    else:
        held = significant_digits(digits_of(value))[0]
    if held.strip("0") != case.expected.strip("0"):
        raise PremiseError(f"{case.name}: {case.flop} holds {value:#x}, not operand "
                           f"{case.expected}")
    if value >> case.bit & 1:
        raise PremiseError(f"{case.name}: bit {case.bit} of {case.flop} is already set")
    return case.bit


def flip_count(case):
    if case.bit is not None:
        return CAPTURE
    if case.fmt == FMT.B128:
        return BINARY_TAIL
    return DECIMAL_K[(case.opcode, case.fmt)] - 5


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
def operation(case, dst=RESULT):
    if case.opcode == OP.SQRT:
        return unary(OP.SQRT, case.fmt, RM.RNE, DIVIDEND, dst)
    return arith(OP.DIV, case.fmt, RM.RNE, DIVIDEND, DIVISOR, dst)


def younger(count, first=20):
    """Independent work behind the divide, led by a store of its
    destination, so that a quotient that commits reaches the memory port."""
    program = [store(FMT.D128, RESULT, MEMORY, note="store of the destination")]
    program += [arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, first + index % 8, note="younger")
                for index in range(count)]
    return program


def parity_of(value):
    return sum((bin(value >> 32 * word & 0xFFFFFFFF).count("1") & 1) << word for word in range(4))


async def flip_divider(bench, faults, case, instr):
    """Flip the case's bit in its count and return (cycle, bit)."""
    issued = await faults.issue_cycle(instr)
    count = flip_count(case)
    cycle = await faults.enter(issued + COUNT_BASE + count)
    value = faults.value(case.flop)
    if value is None:
        raise PremiseError(f"{case.name}: {case.flop} holds X at count {count}")
    if case.bit is not None:
        bit = check_capture(case, value)
    elif case.fmt == FMT.B128:
        bit = choose_binary(case, value)
    else:
        bit = choose_decimal(case, value)
    await faults.flip(case.flop, bit)
    bench.log.info(f"FLIP case={case.name} flop={case.flop}[{bit}] count={count} "
                   f"cycle={cycle} issued={issued} before={value:#x}")

    # The remainder of an exact quotient is zero, so the register flipped is
    # the one selected. Its sign flop holds the selection in count k - 4.
    if case.flop == QUOTIENT_DIGITS:
        await faults.enter(issued + COUNT_BASE + count + 1)
        if faults.value(REMAINDER_SIGN) != 0:
            raise PremiseError(f"{case.name}: the remainder ended negative, so "
                               f"{case.flop} is not the quotient selected")
    return cycle, bit


async def log_destination(bench, faults, case, instr):
    """Log what the destination holds once the divide could have committed,
    beside the fault-free result, to show a silent corruption plainly."""
    try:
        await faults.write_cycle(instr)
    except FaultError as error:
        bench.log.info(f"DESTINATION case={case.name} not logged: {error}")
        return
    await bench.wait_cycles(16)
    value = faults.value(REGISTER_DATA.format(index=RESULT))
    parity = faults.value(REGISTER_PARITY.format(index=RESULT))
    clean = execute(instr.opcode, instr.fmt, RM.RNE, case.dividend, case.divisor).result
    state = "none" if value is None or parity is None else \
        "good" if parity == parity_of(value) else "bad"
    bench.log.info(f"DESTINATION case={case.name} r{RESULT}={value:#x} parity={state} "
                   f"fault_free={clean:#x} model={bench.model.regs[RESULT]:#x}")


async def run_precise(dut, name, case):
    """With the inexact trap enabled the divide cannot commit early, so the
    flip must give a precise CHK trap and the quotient is never written."""
    check = CHK_BDIV if case.fmt == FMT.B128 else CHK_DDIV
    bench = await open_bench(dut, name)
    faults = FaultInjector(bench)
    setup = move_in(DIVIDEND, case.dividend) + move_in(ONE, decimal_finite(D64, 0, 1, 0))
    if case.divisor:
        setup += move_in(DIVISOR, case.divisor)
    await bench.run(setup + [write_control(control_value(NX, 0, RM.RNE))])

    instr = operation(case)
    instr.error = check_error(check)
    instr.note = f"{case.name}, divider flop flipped"
    board = bench.scoreboard
    traps = board.traps
    bench.push([instr] + younger(4))
    await flip_divider(bench, faults, case, instr)
    await log_destination(bench, faults, case, instr)
    await bench.drain()
    bench.check(board.traps == traps + 1, f"{case.name}: the model gave {board.traps - traps} "
                f"traps")

    await bench.run([write_control(control_value(0, 0, RM.RNE))])
    await bench.finish()


async def run_deferred(dut, name, case):
    """Without trap enables the divide commits early, so the flip must give
    a deferred CHK error when the result leaves the engine, with the
    destination written under inverted parity until a whole write."""
    bench = await open_bench(dut, name)
    faults = FaultInjector(bench)
    setup = move_in(DIVIDEND, case.dividend) + move_in(ONE, decimal_finite(D64, 0, 1, 0))
    if case.divisor:
        setup += move_in(DIVISOR, case.divisor)
    await bench.run(setup)

    instr = operation(case)
    instr.error = Deferred()
    instr.note = f"{case.name}, divider flop flipped, committed early"
    board = bench.scoreboard
    traps = board.traps
    bench.push([instr] + younger(8))
    await flip_divider(bench, faults, case, instr)
    await log_destination(bench, faults, case, instr)
    await bench.drain()
    bench.check(board.traps >= traps + 1, f"{case.name}: no trap predicted")
    bench.check(bool(bench.model.bad[RESULT]), f"{case.name}: destination not poisoned in the "
                f"model")

    bench.l1.preload(MEMORY + 0x100, 0x55, 16)
    await bench.run([load(FMT.D128, MEMORY + 0x100, RESULT, note="whole write")]
                    + read_out(RESULT))
    await bench.finish()


def issue_seen(bench, faults, instr):
    """IS cycle of instr, or None when it was discarded before its IS."""
    tag = faults.tag_of(instr)
    accepted = bench.scoreboard.accept_cycles.get(id(instr))
    cycle = faults.issued.get(tag)
    return cycle if tag is not None and cycle is not None and cycle >= accepted else None


async def run_pair(dut, name, case, flipped):
    """Two divides of one case back to back without enables, the flip in
    the first or the second, so that the second divide's operand residues
    are taken while the first one's check runs. A second divide behind a
    failing first one is discarded, before or after its IS."""
    bench = await open_bench(dut, name)
    faults = FaultInjector(bench)
    setup = move_in(DIVIDEND, case.dividend) + move_in(ONE, decimal_finite(D64, 0, 1, 0))
    if case.divisor:
        setup += move_in(DIVISOR, case.divisor)
    await bench.run(setup)

    first, second = operation(case, OTHER_RESULT), operation(case, RESULT)
    pair = (first, second)
    target = pair[flipped]
    target.error = Deferred()
    target.note = f"{case.name}, divider flop flipped, divide {flipped + 1} of a pair"
    pair[1 - flipped].note = f"{case.name}, clean divide {2 - flipped} of a pair"
    board = bench.scoreboard
    traps = board.traps
    bench.push([first, second] + younger(4))
    await flip_divider(bench, faults, case, target)
    await bench.drain()
    issued = [issue_seen(bench, faults, instr) for instr in pair]
    spacing = issued[1] - issued[0] if None not in issued else None
    bench.log.info(f"PAIR case={case.name} issued={issued[0]},{issued[1]} spacing={spacing}")
    bench.check(board.traps >= traps + 1, f"{case.name}: no trap predicted")
    bench.check(bool(bench.model.bad[target.dst]), f"{case.name}: destination not poisoned "
                f"in the model")

    bench.l1.preload(MEMORY + 0x100, 0x55, 16)
    await bench.run([load(FMT.D128, MEMORY + 0x100, target.dst, note="whole write")]
                    + read_out(RESULT) + read_out(OTHER_RESULT))
    await bench.finish()


# ----------------------------------------------------------------------------
# Quotient and root aliases, precise
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_ddiv_quotient_alias_d128(dut):
    """A D128 divide by a divisor that is 0 modulo 9, with one bit of a zero
    quotient digit flipped after the last step, traps with CHK and DDIV."""
    await run_precise(dut, "test_ddiv_quotient_alias_d128", D128_QUOTIENT)


@cocotb.test()
async def test_ddiv_quotient_alias_d64(dut):
    """The same in D64."""
    await run_precise(dut, "test_ddiv_quotient_alias_d64", D64_QUOTIENT)


@cocotb.test()
async def test_ddiv_root_alias_d64(dut):
    """A D64 square root with a root digit flip delta for which 2S + delta
    is 0 modulo 9 traps with CHK and DDIV."""
    await run_precise(dut, "test_ddiv_root_alias_d64", D64_ROOT)


@cocotb.test()
async def test_ddiv_root_alias_d128(dut):
    """The same in D128."""
    await run_precise(dut, "test_ddiv_root_alias_d128", D128_ROOT)


@cocotb.test()
async def test_bdiv_quotient_alias(dut):
    """A B128 divide by 1.875, a significand that is 0 modulo 15, with one
    quotient bit flipped in the tail count traps with CHK and BDIV."""
    await run_precise(dut, "test_bdiv_quotient_alias", B128_QUOTIENT)


@cocotb.test()
async def test_bdiv_root_alias(dut):
    """A B128 square root with a root bit flip delta for which 2S + delta is
    0 modulo 15 traps with CHK and BDIV."""
    await run_precise(dut, "test_bdiv_root_alias", B128_ROOT)


# ----------------------------------------------------------------------------
# Held operands at count 0, precise
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_ddiv_divisor_capture_d64(dut):
    """A D64 divide whose held normalized divisor is flipped at count 0, the
    first cycle the divider reads it, traps with CHK and DDIV."""
    await run_precise(dut, "test_ddiv_divisor_capture_d64", D64_DIVISOR_CAPTURE)


@cocotb.test()
async def test_ddiv_divisor_capture_exact(dut):
    """A D64 divide whose flipped divisor divides the dividend exactly, so
    that without a CHK trap the wrong quotient commits under the inexact
    trap enable."""
    await run_precise(dut, "test_ddiv_divisor_capture_exact", D64_DIVISOR_CAPTURE_EXACT)


@cocotb.test()
async def test_ddiv_divisor_capture_d128(dut):
    """The same in D128."""
    await run_precise(dut, "test_ddiv_divisor_capture_d128", D128_DIVISOR_CAPTURE)


@cocotb.test()
async def test_ddiv_dividend_capture_d128(dut):
    """A D128 divide whose held normalized dividend is flipped at count 0
    traps with CHK and DDIV."""
    await run_precise(dut, "test_ddiv_dividend_capture_d128", D128_DIVIDEND_CAPTURE)


@cocotb.test()
async def test_ddiv_radicand_capture_d64(dut):
    """A D64 square root whose held radicand is flipped at count 0 traps
    with CHK and DDIV."""
    await run_precise(dut, "test_ddiv_radicand_capture_d64", D64_RADICAND_CAPTURE)


@cocotb.test()
async def test_bdiv_divisor_capture(dut):
    """A B128 divide whose held divisor is flipped at count 0, the first
    cycle the divider reads it, traps with CHK and BDIV."""
    await run_precise(dut, "test_bdiv_divisor_capture", B128_DIVISOR_CAPTURE)


# ----------------------------------------------------------------------------
# Committed early, deferred
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_ddiv_quotient_alias_deferred(dut):
    """The D128 quotient alias on a divide that committed early gives a
    deferred CHK error and poisons the destination."""
    await run_deferred(dut, "test_ddiv_quotient_alias_deferred", D128_QUOTIENT)


@cocotb.test()
async def test_ddiv_root_alias_deferred(dut):
    """The D128 root alias on a square root that committed early."""
    await run_deferred(dut, "test_ddiv_root_alias_deferred", D128_ROOT)


@cocotb.test()
async def test_ddiv_divisor_capture_deferred(dut):
    """The D64 divisor capture flip on a divide that committed early."""
    await run_deferred(dut, "test_ddiv_divisor_capture_deferred", D64_DIVISOR_CAPTURE)


@cocotb.test()
async def test_bdiv_quotient_alias_deferred(dut):
    """The B128 quotient alias on a divide that committed early."""
    await run_deferred(dut, "test_bdiv_quotient_alias_deferred", B128_QUOTIENT)


@cocotb.test()
async def test_bdiv_root_alias_deferred(dut):
    """The B128 root alias on a square root that committed early."""
    await run_deferred(dut, "test_bdiv_root_alias_deferred", B128_ROOT)


@cocotb.test()
async def test_bdiv_divisor_capture_deferred(dut):
    """The B128 divisor capture flip on a divide that committed early."""
    await run_deferred(dut, "test_bdiv_divisor_capture_deferred", B128_DIVISOR_CAPTURE)


# ----------------------------------------------------------------------------
# Back-to-back divides, deferred
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_ddiv_pair_quotient_first(dut):
    """Two D128 divides back to back, the quotient alias in the first."""
    await run_pair(dut, "test_ddiv_pair_quotient_first", D128_QUOTIENT, 0)


@cocotb.test()
async def test_ddiv_pair_capture_second(dut):
    """Two D64 divides back to back, the held divisor of the second flipped
    at its count 0."""
    await run_pair(dut, "test_ddiv_pair_capture_second", D64_DIVISOR_CAPTURE, 1)


@cocotb.test()
async def test_bdiv_pair_quotient_first(dut):
    """Two B128 divides back to back, the quotient alias in the first."""
    await run_pair(dut, "test_bdiv_pair_quotient_first", B128_QUOTIENT, 0)


@cocotb.test()
async def test_bdiv_pair_capture_second(dut):
    """Two B128 divides back to back, the held divisor of the second flipped
    at its count 0."""
    await run_pair(dut, "test_bdiv_pair_capture_second", B128_DIVISOR_CAPTURE, 1)
