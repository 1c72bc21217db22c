# ============================================================================
# test_top_trap.py : precise traps, cause priority and acknowledge
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.bench import open_bench
from rdq_tb.encodings import DZ, FMT, NV, NX, OF, OP, RM, UF, CAUSE, control_value
from rdq_tb.operands import B128, D64, binary_word, decimal_finite, decimal_nan
from rdq_tb.program import Instr, arith, move_in, read_control, read_out, write_control

# Operand registers shared by the trap tests
ONE, TINY, HUGE, INF, SNAN, ZERO, SUB_A, SUB_B = range(8)


def operand_setup():
    program = []
    program += move_in(ONE, decimal_finite(D64, 0, 1, 0))
    program += move_in(TINY, decimal_finite(D64, 0, 11, -200))
    program += move_in(HUGE, decimal_finite(D64, 0, D64.max_coefficient, D64.qmax))
    program += move_in(INF, binary_word(B128, 0, B128.max_biased, 0))
    program += move_in(SNAN, decimal_nan(D64, 1, payload=42, signaling=True))
    program += move_in(ZERO, decimal_finite(D64, 0, 0, 0))
    program += move_in(SUB_A, decimal_finite(D64, 0, 1234, D64.qmin))
    program += move_in(SUB_B, decimal_finite(D64, 0, 99, D64.qmin))
    return program


def inexact(dst):
    return arith(OP.ADD, FMT.D64, RM.RNE, ONE, TINY, dst, note="inexact")


def younger_ops(rng, count):
    """Operations behind a trap: writes, a would-be trap, moves and control
    register accesses. Those accepted before the acknowledge are discarded."""
    program = []
    for index in range(count):
        choice = index % 5
        if choice == 0:
            program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 16 + index % 8, note="younger"))
        elif choice == 1:
            program.append(Instr(OP.MVHL, src0=24, dst=24, host=rng.getrandbits(64), note="younger"))
        elif choice == 2:
            program.append(arith(OP.ADD, FMT.D64, RM.RNE, HUGE, HUGE, 25, note="younger overflow"))
        elif choice == 3:
            program.append(read_control(note="younger"))
        else:
            program.append(write_control(control_value(0, 0, RM.RTZ), note="younger"))
    return program


async def trap_sequence(dut, name, enables, trapping, expect_cause, ack_delay=(0, 12), ready=0.7):
    """Older operations, the trapping one, younger ones offered with
    issue_valid held high, then the acknowledge and more work."""
    bench = await open_bench(dut, name, gap=0.0, ready=ready, ack_delay=ack_delay)
    rng = seeded(name)
    program = operand_setup()
    program.append(write_control(control_value(enables, 0, RM.RNE)))
    program += [arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 10, note="older")]
    program += read_out(10)
    program.append(trapping)
    program += younger_ops(rng, 12)
    await bench.run(program)
    traps_seen = bench.scoreboard.traps
    assert traps_seen >= 1, "model predicted no trap, the test is wrong"
    program = [read_control(note="after acknowledge"),
               write_control(control_value(0, 0, RM.RNE)),
               arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 11, note="after acknowledge")]
    await bench.run(program)
    await bench.finish()
    if expect_cause is not None:
        cause = bench.scoreboard.last_cause
        assert cause == expect_cause, f"model cause {cause}, test expects {expect_cause}"
    return bench


# ----------------------------------------------------------------------------
# One enabled flag at a time
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_trap_inexact(dut):
    await trap_sequence(dut, "test_trap_inexact", NX, inexact(12), CAUSE.NX)


@cocotb.test()
async def test_trap_overflow(dut):
    await trap_sequence(dut, "test_trap_overflow", OF,
                        arith(OP.ADD, FMT.D64, RM.RNE, HUGE, HUGE, 12, note="overflow"),
                        CAUSE.OF)


@cocotb.test()
async def test_trap_invalid(dut):
    await trap_sequence(dut, "test_trap_invalid", NV,
                        arith(OP.SUB, FMT.B128, RM.RNE, INF, INF, 12, note="inf - inf"),
                        CAUSE.NV)


@cocotb.test()
async def test_trap_invalid_snan(dut):
    await trap_sequence(dut, "test_trap_invalid_snan", NV,
                        arith(OP.ADD, FMT.D64, RM.RNE, ONE, SNAN, 12, note="sNaN operand"),
                        CAUSE.NV)


@cocotb.test()
async def test_trap_underflow(dut):
    """Underflow needs an inexact tiny result, which no sum or difference
    produces, so a decimal64 multiply raises it."""
    await trap_sequence(dut, "test_trap_underflow", UF,
                        arith(OP.MUL, FMT.D64, RM.RNE, TINY, TINY, 12, note="tiny product"),
                        CAUSE.UF)


@cocotb.test()
async def test_trap_divide_by_zero(dut):
    await trap_sequence(dut, "test_trap_divide_by_zero", DZ,
                        arith(OP.DIV, FMT.D64, RM.RNE, ONE, ZERO, 12, note="1 / 0"),
                        CAUSE.DZ)


# ----------------------------------------------------------------------------
# Priority and flags that must not trap
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_trap_cause_priority(dut):
    """Overflow with NX and OF both enabled reports OF with both flags, and
    an invalid result with every enable reports NV."""
    bench = await open_bench(dut, "test_trap_cause_priority", ready=0.8)
    await bench.run(operand_setup())
    await bench.run([write_control(control_value(NX | OF, 0, RM.RNE)),
                     arith(OP.ADD, FMT.D64, RM.RNE, HUGE, HUGE, 12, note="overflow")])
    assert bench.scoreboard.last_cause == CAUSE.OF
    await bench.run([write_control(control_value(NX | OF | UF | DZ | NV, 0, RM.RNE)),
                     arith(OP.SUB, FMT.B128, RM.RNE, INF, INF, 13, note="inf - inf")])
    assert bench.scoreboard.last_cause == CAUSE.NV
    await bench.run([write_control(control_value(NX | OF | UF | DZ | NV, 0, RM.RNE)),
                     arith(OP.ADD, FMT.D64, RM.RNE, SNAN, HUGE, 14, note="sNaN + max"),
                     read_control()])
    assert bench.scoreboard.last_cause == CAUSE.NV
    assert bench.scoreboard.traps == 3, f"{bench.scoreboard.traps} traps"
    await bench.finish()


@cocotb.test()
async def test_exact_tiny_no_trap(dut):
    """An exact subnormal result raises no flag, so neither the underflow
    nor the inexact enable traps on it."""
    bench = await open_bench(dut, "test_exact_tiny_no_trap", ready=0.8)
    program = operand_setup()
    program.append(write_control(control_value(UF | NX, 0, RM.RNE)))
    program.append(arith(OP.ADD, FMT.D64, RM.RNE, SUB_A, SUB_B, 12, note="exact subnormal"))
    program.append(arith(OP.SUB, FMT.D64, RM.RDN, SUB_B, SUB_A, 13, note="exact subnormal"))
    program += move_in(14, binary_word(B128, 0, 0, 12345))
    program += move_in(15, binary_word(B128, 0, 0, 678))
    program.append(arith(OP.ADD, FMT.B128, RM.RNE, 14, 15, 16, note="exact binary subnormal"))
    program.append(read_control())
    await bench.run(program)
    assert bench.scoreboard.traps == 0
    await bench.finish()


# ----------------------------------------------------------------------------
# Acknowledge handling
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_trap_valid_held(dut):
    """issue_valid stays high through the trap until after the acknowledge:
    operations offered meanwhile are discarded or held, and issue resumes
    in the cycle after trap_ack."""
    bench = await trap_sequence(dut, "test_trap_valid_held", NX, inexact(12), CAUSE.NX,
                                ack_delay=(20, 30), ready=1.0)
    assert bench.scoreboard.discarded >= 1


@cocotb.test()
async def test_trap_backpressure(dut):
    """The trap report waits behind retire backpressure while younger work
    is discarded."""
    bench = await trap_sequence(dut, "test_trap_backpressure", OF,
                                arith(OP.ADD, FMT.D64, RM.RNE, HUGE, HUGE, 12, note="overflow"),
                                CAUSE.OF, ack_delay=(0, 3), ready=0.2)
    assert bench.scoreboard.discarded >= 1


@cocotb.test()
async def test_trap_ack_without_trap(dut):
    """trap_ack pulses while no trap is outstanding are ignored."""
    bench = await open_bench(dut, "test_trap_ack_without_trap", gap=0.2, ready=0.8)
    bench.trap.stray = [bench.cycle + 3 + 7 * index for index in range(30)]
    program = operand_setup()
    for index in range(60):
        program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, index % 8, 16 + index % 16))
    program.append(write_control(control_value(NX, 0, RM.RNE)))
    program.append(inexact(12))
    program += younger_ops(seeded("test_trap_ack_without_trap"), 8)
    program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 13))
    await bench.run(program)
    assert not bench.trap.stray, "stray acknowledges were not all sent"
    await bench.finish()


@cocotb.test()
async def test_trap_repeated(dut):
    """Many traps in a row, each acknowledged after a random delay, with
    random gaps and backpressure."""
    bench = await open_bench(dut, "test_trap_repeated", gap=0.3, ready=0.5, ack_delay=(0, 9))
    rng = seeded("test_trap_repeated")
    program = operand_setup()
    program.append(write_control(control_value(NX | OF | NV, 0, RM.RNE)))
    for _ in range(25):
        program += [arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 16 + rng.randrange(8))
                    for _ in range(rng.randint(0, 4))]
        program.append(rng.choice((inexact(12),
                                   arith(OP.ADD, FMT.D64, RM.RNE, HUGE, HUGE, 13),
                                   arith(OP.ADD, FMT.D64, RM.RNE, SNAN, ONE, 14),
                                   Instr(0x3F, note="undefined opcode"))))
        program += younger_ops(rng, rng.randint(0, 6))
        program.append(write_control(control_value(NX | OF | NV, 0, RM.RNE)))
    program.append(read_control())
    await bench.run(program)
    assert bench.scoreboard.traps >= 10, f"only {bench.scoreboard.traps} traps"
    await bench.finish()
