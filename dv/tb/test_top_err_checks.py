# ============================================================================
# test_top_err_checks.py : precise residue check errors of each check
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model import check_error

from rdq_tb.bench import open_bench
from rdq_tb.encodings import CAUSE, DEFS, FMT, NX, OP, RM, control_value
from rdq_tb.faults import CHECK_NETS, FaultInjector
from rdq_tb.operands import D64, D128, binary128_exact, decimal_finite
from rdq_tb.program import Instr, arith, move_in, write_control

CHK = {name: DEFS[f"RDQ_CHK_{name}"] for name in ("ADD", "BMUL", "BFMA", "BCVT", "DMUL",
                                                   "DFMA", "DDIV", "BDIV")}

# Register plan
D64_A, D64_B, D128_A, D128_B, B128_A, B128_B, SPARE = 1, 2, 3, 4, 5, 6, 7
RESULT = 12


def setup():
    return (move_in(D64_A, decimal_finite(D64, 0, 123456, -3))
            + move_in(D64_B, decimal_finite(D64, 0, 789, 1))
            + move_in(D128_A, decimal_finite(D128, 0, 10 ** 22 + 9, -4))
            + move_in(D128_B, decimal_finite(D128, 0, 37, 0))
            + move_in(B128_A, binary128_exact(Fraction(7, 2)))
            + move_in(B128_B, binary128_exact(Fraction(-3, 8)))
            + move_in(SPARE, decimal_finite(D64, 0, 1, 0)))


def younger(count):
    return [arith(OP.ADD, FMT.D64, RM.RNE, SPARE, SPARE, 16 + index % 8, note="younger")
            for index in range(count)]


def stage(offset_name, stage_number):
    """Cycles from IS to the given stage of an engine result that enters E4
    at the class offset."""
    return DEFS[f"RDQ_K_{offset_name}"] + stage_number - 4


# Operation, check net, net bit, cycles from IS to the forced cycle, check.
# The check nets' bit order follows the mask (doc/architecture.rst section 10).
CASES = (
    (arith(OP.ADD, FMT.D128, RM.RNE, D128_A, D128_B, RESULT), "add", 0, 8, "ADD"),
    (arith(OP.MUL, FMT.D64, RM.RNE, D64_A, D64_B, RESULT), "add", 0,
     DEFS["RDQ_LAT_DMUL16"], "ADD"),
    (arith(OP.MUL, FMT.B128, RM.RNE, B128_A, B128_B, RESULT), "bmul", 0, stage("BMUL", 6), "BMUL"),
    (Instr(OP.FMA, FMT.B128, RM.RNE, B128_A, B128_B, B128_A, RESULT), "bmul", 1,
     stage("FMA", 6), "BFMA"),
    (Instr(OP.CVTFS, FMT.D64, RM.RNE, D64_A, 0, 0, RESULT), "bmul", 2, stage("DCVT", 6), "BCVT"),
    (arith(OP.MUL, FMT.D128, RM.RNE, D128_A, D128_B, RESULT), "dmul", 0, stage("DMUL34", 6),
     "DMUL"),
    (Instr(OP.FMA, FMT.D64, RM.RNE, D64_A, D64_B, D64_A, RESULT), "dmul", 1, stage("DFMA16", 6),
     "DFMA"),
)


async def run_case(bench, faults, instr, net, bit, offset, check):
    instr.error = check_error(CHK[check])
    instr.note = f"{check} check fails"
    traps = bench.scoreboard.traps
    bench.push([instr] + younger(4))
    issued = await faults.issue_cycle(instr)
    await faults.force_bit(CHECK_NETS[net], bit, 1, 1, issued + offset)
    await bench.drain()
    board = bench.scoreboard
    bench.check(board.traps == traps + 1 and board.last_cause == CAUSE.CHK,
                f"{instr.text()}: model gave {board.traps - traps} traps")


@cocotb.test()
async def test_check_each_unit(dut):
    """A failing check of each unit, forced in the cycle its result joins
    the pipeline, traps the operation precisely with CHK and that check's
    mask bit. The operation writes nothing and its younger operations are
    discarded."""
    bench = await open_bench(dut, "test_check_each_unit")
    faults = FaultInjector(bench)
    await bench.run(setup())
    for case in CASES:
        await run_case(bench, faults, *case)
    await bench.finish()


@cocotb.test()
async def test_check_divide_not_early(dut):
    """With the inexact trap enabled a D128 and a B128 divide cannot commit
    early, so a failing divider check is a precise CHK trap and the
    quotient is never written."""
    bench = await open_bench(dut, "test_check_divide_not_early")
    faults = FaultInjector(bench)
    await bench.run(setup() + [write_control(control_value(NX, 0, RM.RNE))])
    for fmt, a, b, check, offset in ((FMT.D128, D128_A, D128_B, "DDIV", "DDIV34"),
                                     (FMT.B128, B128_A, B128_B, "BDIV", "BDIV")):
        instr = arith(OP.DIV, fmt, RM.RNE, a, b, RESULT)
        await run_case(bench, faults, instr, "div", 0 if check == "DDIV" else 1,
                       stage(offset, 6), check)
    await bench.run([write_control(control_value(0, 0, RM.RNE))])
    await bench.finish()


@cocotb.test()
async def test_check_with_parity_error(dut):
    """An operation with a bad operand and a failing check reports PAR
    alone."""
    bench = await open_bench(dut, "test_check_with_parity_error")
    faults = FaultInjector(bench)
    await bench.run(setup())
    await faults.upset_register(D128_B, bit=97)
    instr = arith(OP.ADD, FMT.D128, RM.RNE, D128_A, D128_B, RESULT, note="bad s1, ADD check fails")
    instr.error = check_error(CHK["ADD"])
    bench.push([instr] + younger(3))
    issued = await faults.issue_cycle(instr)
    await faults.force_bit(CHECK_NETS["add"], 0, 1, 1, issued + 8)
    await bench.drain()
    bench.check(bench.scoreboard.last_cause == CAUSE.PAR, "model did not give PAR")
    await bench.run([arith(OP.ABS, FMT.D128, RM.RNE, D128_A, 0, D128_B, note="whole write")])
    await bench.finish()
