# ============================================================================
# test_top_err_residue.py : residue checks caught by flipped datapath flops
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model import Deferred, check_error

from rdq_tb.bench import open_bench
from rdq_tb.encodings import CAUSE, DEFS, FMT, NX, OP, RM, control_value
from rdq_tb.faults import FaultInjector
from rdq_tb.operands import D64, D128, binary128_exact, decimal_finite
from rdq_tb.program import (Instr, arith, from_host, load, move_in, read_out, store, unary,
                            write_control)

CHK = {name: DEFS[f"RDQ_CHK_{name}"] for name in ("ADD", "BMUL", "BFMA", "BCVT", "DMUL", "DFMA",
                                                   "DDIV", "BDIV")}

# Register plan
D64_A, D64_B, D128_A, D128_B, B128_A, B128_B, ONE = 1, 2, 3, 4, 5, 6, 7
RESULT = 12
MEMORY = 0x7000


def k(name):
    return DEFS[f"RDQ_K_{name}"]


def setup():
    return (move_in(D64_A, decimal_finite(D64, 0, 1234567, -3))
            + move_in(D64_B, decimal_finite(D64, 1, 8091, 2))
            + move_in(D128_A, decimal_finite(D128, 0, 10 ** 25 + 3, -4))
            + move_in(D128_B, decimal_finite(D128, 0, 7, 0))
            + move_in(B128_A, binary128_exact(Fraction(10)))
            + move_in(B128_B, binary128_exact(Fraction(3)))
            + move_in(ONE, decimal_finite(D64, 0, 1, 0)))


def younger(count, first=20):
    """Independent work behind the failing operation, with a store of its
    destination, so that a corrupt result that commits reaches the memory
    port."""
    program = [store(FMT.D128, RESULT, MEMORY, note="store of the destination")]
    program += [arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, first + index % 8, note="younger")
                for index in range(count)]
    return program


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
# Flop, bit and cycle after IS, from doc/architecture.rst section 10: the
# adder (10.3) holds H0, H1 and HC in E6, which is IS + 6 for a pipeline
# operation and k + 2 for an engine result. The decimal multiplier (10.5)
# counts from L, the dmul_last cycle, which is E4 - 1 for a multiply and
# E4 - 4 for an FMA. The dividers (10.6) count c from IS + 3, and the binary
# multiplier (10.4) counts from E2, which is IS + 2.
ADD_CASES = (
    ("D64 ADD", arith(OP.ADD, FMT.D64, RM.RNE, D64_A, D64_B, RESULT),
     "u_add.u_e5.add_h0_e6", 37, 6),
    ("D128 SUB", arith(OP.SUB, FMT.D128, RM.RNE, D128_A, D128_B, RESULT),
     "u_add.u_e5.add_hc_e6", 90, 6),
    ("B128 ADD", arith(OP.ADD, FMT.B128, RM.RNE, B128_A, B128_B, RESULT),
     "u_add.u_e5.add_h1_e6", 61, 6),
    ("D64 MUL product", arith(OP.MUL, FMT.D64, RM.RNE, D64_A, D64_B, RESULT),
     "u_add.u_e5.add_h0_e6", 45, k("DMUL16") + 2),
    ("B128 MUL product", arith(OP.MUL, FMT.B128, RM.RNE, B128_A, B128_B, RESULT),
     "u_add.u_e5.add_h0_e6", 70, k("BMUL") + 2),
)

BMUL_CASES = (
    ("B128 MUL array", arith(OP.MUL, FMT.B128, RM.RNE, B128_A, B128_B, RESULT),
     "u_bmul.bmul_acc_sum", 30, 2 + 4, ("BMUL",)),
    ("B128 FMA array", Instr(OP.FMA, FMT.B128, RM.RNE, B128_A, B128_B, B128_A, RESULT),
     "u_bmul.bmul_acc_sum", 41, 2 + 3, ("BMUL", "BFMA")),
    ("B128 to D64 array", Instr(OP.CVTD64, FMT.B128, RM.RNE, B128_A, 0, 0, RESULT),
     "u_bmul.bmul_acc_sum", 52, 2 + 10, ("BMUL",)),
    ("B128 FMA fold", Instr(OP.FMA, FMT.B128, RM.RNE, B128_A, B128_B, B128_B, RESULT),
     "u_bmul.u_fma.fma_f3_mag", 77, 2 + 9, ("BFMA",)),
    ("D64 from integer", from_host(OP.CVTSF, FMT.D64, RM.RNE, 123456789012345, RESULT),
     "u_bmul.u_cvt.cvt_bcd", 13, 2 + 4, ("BCVT",)),
    ("D128 to B128 converter", Instr(OP.CVTB128, FMT.D128, RM.RNE, D128_A, 0, 0, RESULT),
     "u_bmul.u_xcv.u_xd2b.xd2b_value", 66, 2 + 5, ("BCVT",)),
)

DMUL_CASES = (
    ("D64 MUL multiple", arith(OP.MUL, FMT.D64, RM.RNE, D64_A, D64_B, RESULT),
     "u_dmul.dmul_x1", 5, k("DMUL16") - 2, "DMUL"),
    ("D128 MUL accumulator", arith(OP.MUL, FMT.D128, RM.RNE, D128_A, D128_B, RESULT),
     "u_dmul.dmul_acc_sum", 22, k("DMUL34") - 1, "DMUL"),
    ("D64 FMA fold", Instr(OP.FMA, FMT.D64, RM.RNE, D64_A, D64_B, ONE, RESULT),
     "u_dmul.u_fold.fold_mag", 9, k("DFMA16") - 1, "DFMA"),
    ("D128 FMA fold", Instr(OP.FMA, FMT.D128, RM.RNE, D128_A, D128_B, D128_A, RESULT),
     "u_dmul.u_fold.fold_mag", 130, k("DFMA34") - 1, "DFMA"),
)

# Divider flops hold the operation's data through the steps, so the flip is
# made at count 6, well inside every window of section 5.
DIV_COUNT = 6
DIV_CASES = (
    ("D128 DIV", arith(OP.DIV, FMT.D128, RM.RNE, D128_A, D128_B, RESULT),
     "u_div.u_ddiv.ddiv_norm0_e3", 17, "DDIV"),
    ("D64 SQRT", unary(OP.SQRT, FMT.D64, RM.RNE, D64_A, RESULT),
     "u_div.u_ddiv.ddiv_norm0_e3", 9, "DDIV"),
    ("B128 DIV", arith(OP.DIV, FMT.B128, RM.RNE, B128_A, B128_B, RESULT),
     "u_div.u_bdiv.bdiv_d", 40, "BDIV"),
    ("B128 SQRT", unary(OP.SQRT, FMT.B128, RM.RNE, B128_A, RESULT),
     "u_div.u_bdiv.bdiv_ws", 6, "BDIV"),
)


def fresh(instr):
    return Instr(instr.opcode, instr.fmt, instr.rm, instr.src0, instr.src1, instr.src2,
                 instr.dst, instr.host)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
async def flip_case(bench, faults, name, instr, path, bit, offset, error):
    instr.error = error
    instr.note = f"{name}, {path}[{bit}] flipped at IS + {offset}"
    board = bench.scoreboard
    traps = board.traps
    bench.push([instr] + younger(4))
    issued = await faults.issue_cycle(instr)
    await faults.flip(path, bit, issued + offset)
    await bench.drain()
    bench.check(board.traps == traps + 1 and board.last_cause == CAUSE.CHK,
                f"{name}: the model gave {board.traps - traps} traps, last cause "
                f"{board.last_cause}")


async def open_fault_bench(dut, name):
    bench = await open_bench(dut, name)
    faults = FaultInjector(bench)
    await bench.run(setup())
    return bench, faults


@cocotb.test()
async def test_residue_adder(dut):
    """A flipped H0, H1 or HC flop of the compound adder traps the operation
    with CHK and mask ADD, in decimal64, decimal128 and binary128 and for a
    decimal and a binary product handed to E4."""
    bench, faults = await open_fault_bench(dut, "test_residue_adder")
    for name, instr, path, bit, offset in ADD_CASES:
        await flip_case(bench, faults, name, fresh(instr), path, bit, offset,
                        check_error(CHK["ADD"]))
    await bench.finish()


@cocotb.test()
async def test_residue_binary_multiplier(dut):
    """A flipped accumulator of the binary multiplier array traps a B128
    MUL with mask BMUL, a B128 FMA with BMUL and BFMA and a conversion to
    decimal with BMUL. A flipped fold magnitude traps a B128 FMA with BFMA,
    and a flipped converter flop traps an integer and a radix conversion
    with BCVT."""
    bench, faults = await open_fault_bench(dut, "test_residue_binary_multiplier")
    for name, instr, path, bit, offset, checks in BMUL_CASES:
        await flip_case(bench, faults, name, fresh(instr), path, bit, offset,
                        check_error(*(CHK[check] for check in checks)))
    await bench.finish()


@cocotb.test()
async def test_residue_decimal_multiplier(dut):
    """A flipped multiple or accumulator of the decimal multiplier traps a
    D64 and a D128 MUL with mask DMUL, and a flipped fold magnitude traps a
    D64 and a D128 FMA with mask DFMA."""
    bench, faults = await open_fault_bench(dut, "test_residue_decimal_multiplier")
    for name, instr, path, bit, offset, check in DMUL_CASES:
        await flip_case(bench, faults, name, fresh(instr), path, bit, offset,
                        check_error(CHK[check]))
    await bench.finish()


@cocotb.test()
async def test_residue_divider_precise(dut):
    """With the inexact trap enabled no divide or square root with finite
    non-zero operands commits early, so a flipped divider flop gives a
    precise CHK trap with mask DDIV or BDIV and the quotient is never
    written."""
    bench, faults = await open_fault_bench(dut, "test_residue_divider_precise")
    await bench.run([write_control(control_value(NX, 0, RM.RNE))])
    for name, instr, path, bit, check in DIV_CASES:
        await flip_case(bench, faults, name, fresh(instr), path, bit, 3 + DIV_COUNT,
                        check_error(CHK[check]))
    await bench.run([write_control(control_value(0, 0, RM.RNE))])
    await bench.finish()


@cocotb.test()
async def test_residue_divider_deferred(dut):
    """Without trap enables the divide or square root commits early, so the
    flipped divider flop gives a deferred CHK error when its result leaves
    the engine. The younger operations that committed report after it, the
    others are discarded, and its destination holds bad parity until a
    whole write."""
    bench, faults = await open_fault_bench(dut, "test_residue_divider_deferred")
    for name, instr, path, bit, check in DIV_CASES:
        instr = fresh(instr)
        instr.error = Deferred()
        instr.note = f"{name}, {path}[{bit}] flipped at count {DIV_COUNT}, committed early"
        board = bench.scoreboard
        traps = board.traps
        bench.push([instr] + younger(8))
        issued = await faults.issue_cycle(instr)
        await faults.flip(path, bit, issued + 3 + DIV_COUNT)
        await bench.drain()
        bench.check(board.traps >= traps + 1, f"{name}: no trap predicted")
        bench.check(bool(bench.model.bad[RESULT]), f"{name}: destination not poisoned in "
                    f"the model")
        bench.l1.preload(MEMORY + 0x100, 0x55, 16)
        await bench.run([load(FMT.D128, MEMORY + 0x100, RESULT, note="whole write")]
                        + read_out(RESULT))
    await bench.finish()
