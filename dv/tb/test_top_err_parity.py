# ============================================================================
# test_top_err_parity.py : parity errors of registers, entries and operands
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model import Spoil, parity_error

from rdq_tb.bench import RESET_TO_READY, open_bench
from rdq_tb.encodings import CAUSE, DEFS, FMT, OP, RM
from rdq_tb.faults import (ENTRY_DATA, ENTRY_PARITY, OPERAND_DATA, OPERAND_PARITY,
                           FaultInjector)
from rdq_tb.operands import D64, D128, binary128_exact, decimal_finite
from rdq_tb.program import Instr, arith, load, move_in, read_out

S0, S1, S2, ENTRY = (DEFS["RDQ_PSRC_S0"], DEFS["RDQ_PSRC_S1"], DEFS["RDQ_PSRC_S2"],
                     DEFS["RDQ_PSRC_ENTRY"])
FORMAT_WORDS = {FMT.D32: (0,), FMT.D64: (0, 1), FMT.D128: (0, 1, 2, 3), FMT.B128: (0, 1, 2, 3)}

# Register plan
A, B, C, RESULT, SLOW_A, SLOW_B, SPARE = 1, 2, 3, 8, 4, 5, 6
REPAIR_BASE = 0x4000


def values(fmt):
    if fmt == FMT.D64:
        return (decimal_finite(D64, 0, 12345, -2), decimal_finite(D64, 0, 7, 0),
                decimal_finite(D64, 1, 99, -1))
    if fmt == FMT.D128:
        return (decimal_finite(D128, 0, 10 ** 20 + 7, -5), decimal_finite(D128, 0, 3, 0),
                decimal_finite(D128, 0, 11, 4))
    return tuple(binary128_exact(Fraction(*pair)) for pair in ((3, 4), (5, 1), (-9, 8)))


def younger(count):
    return [arith(OP.ADD, FMT.D64, RM.RNE, SPARE, SPARE, 16 + index % 8, note="younger")
            for index in range(count)]


async def open_fault_bench(dut, name, **options):
    bench = await open_bench(dut, name, **options)
    return bench, FaultInjector(bench)


def place_value(bench, reg, value):
    """Put value in fresh memory for a whole write of reg. The model takes
    memory no store has written from the L1 once, so a place is never
    used twice."""
    places = [address for address in bench.l1.memory if address >= REPAIR_BASE]
    address = REPAIR_BASE + 16 * (len(places) // 16)
    bench.l1.preload(address, value, 16)
    return load(FMT.D128, address, reg, note=f"whole write of r{reg}")


def error_seen(bench, traps, cause, what):
    board = bench.scoreboard
    bench.check(board.traps == traps + 1 and board.last_cause == cause,
                f"{what}: model gave {board.traps - traps} traps, last cause {board.last_cause}")


# ----------------------------------------------------------------------------
# Register file
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_parity_register_places(dut):
    """A flipped data or parity bit of a register traps PAR with the bit of
    the place that reads it, s0, s1 and s2 of an FMA in each format. The
    FMA writes nothing and its younger operations are discarded. A whole
    write repairs the register."""
    bench, faults = await open_fault_bench(dut, "test_parity_register_places", ready=0.8)
    await bench.run(move_in(SPARE, decimal_finite(D64, 0, 1, 0)))
    case = 0
    for fmt in (FMT.D64, FMT.D128, FMT.B128):
        operands = values(fmt)
        repairs = [place_value(bench, reg, value) for reg, value in zip((A, B, C), operands)]
        await bench.run(repairs)
        for place in (S0, S1, S2):
            reg = (A, B, C)[place]
            words = FORMAT_WORDS[fmt]
            word = words[case % len(words)]
            if case % 2:
                await faults.upset_register(reg, word=word)
            else:
                await faults.upset_register(reg, bit=32 * word + (case * 7) % 32)
            traps = bench.scoreboard.traps
            fma = Instr(OP.FMA, fmt, RM.RNE, A, B, C, RESULT, note=f"reads r{reg} as s{place}")
            await bench.run([fma] + younger(4))
            error_seen(bench, traps, CAUSE.PAR, fma.text())
            await bench.run([repairs[place]] + read_out(reg))
            case += 1
    await bench.finish()


@cocotb.test()
async def test_parity_words_not_read(dut):
    """A bad word that an operation does not read raises nothing: a D32
    conversion reads word 0, MVRL words 0 and 1, MVRH words 2 and 3, and a
    half move reads the half it keeps and repairs the half it writes."""
    bench, faults = await open_fault_bench(dut, "test_parity_words_not_read")
    wide = decimal_finite(D128, 0, 10 ** 30 + 12345, 0)
    await bench.run(move_in(A, wide) + move_in(B, wide) + move_in(SPARE, decimal_finite(D64, 0, 1, 0)))

    # Word 1 of r1 bad
    await faults.upset_register(A, bit=40)
    await bench.run([Instr(OP.CVTW, FMT.D32, RM.RNE, A, 0, 0, 9, note="reads word 0"),
                     Instr(OP.MVRH, src0=A, note="reads words 2 and 3"),
                     Instr(OP.MVHL, src0=A, dst=A, host=0x1234, note="keeps words 2 and 3"),
                     Instr(OP.MVRL, src0=A, note="repaired")])

    # Word 2 of r2 bad, by its parity bit
    await faults.upset_register(B, word=2)
    await bench.run([Instr(OP.MVRL, src0=B, note="reads words 0 and 1"),
                     arith(OP.ADD, FMT.D64, RM.RNE, B, SPARE, 10, note="D64 reads words 0 and 1"),
                     Instr(OP.MVHH, src0=B, dst=B, host=0x5678, note="keeps words 0 and 1"),
                     Instr(OP.MVRH, src0=B, note="repaired")])
    bench.check(bench.scoreboard.traps == 0, f"model gave {bench.scoreboard.traps} traps")
    await bench.finish()


# ----------------------------------------------------------------------------
# Completion buffer
# ----------------------------------------------------------------------------
def slow_setup():
    return (move_in(SLOW_A, decimal_finite(D128, 0, 12345678901234567, 0))
            + move_in(SLOW_B, decimal_finite(D128, 0, 98765432109876543, 0)))


async def restart(bench, program):
    """Reset before a round that injects into the completion buffer, so
    that its entries are allocated in order from the first again."""
    await bench.drain()
    await bench.reset()
    await bench.run(program)


def slow():
    """A D128 multiply at the head keeps younger results in their entries
    for about 40 cycles."""
    return arith(OP.MUL, FMT.D128, RM.RNE, SLOW_A, SLOW_B, 12, note="holds the head")


@cocotb.test()
async def test_parity_entry_operand(dut):
    """A flipped data or parity bit in the entry of a result that a
    dependent then reads from the entry traps the dependent with PAR in its
    place. The producer commits the damaged value, which stays in its
    register until a whole write."""
    bench, faults = await open_fault_bench(dut, "test_parity_entry_operand")
    operands = values(FMT.D128)
    await bench.run(slow_setup() + move_in(A, operands[0]) + move_in(B, operands[1]))
    for round_index, (spoil, place) in enumerate(((Spoil(data_bits=(70,)), S0),
                                                  (Spoil(parity_words=(1,)), S1))):
        if round_index:
            await restart(bench, slow_setup() + move_in(A, operands[0]) + move_in(B, operands[1]))
        producer = arith(OP.ADD, FMT.D128, RM.RNE, A, B, RESULT, note="producer")
        producer.error = spoil
        bench.push([slow(), producer])
        written = await faults.write_cycle(producer)
        result = bench.model.regs[RESULT]
        for bit in spoil.data_bits:
            result ^= 1 << bit
        index = await faults.entry_of(producer, expected=result)
        if spoil.data_bits:
            await faults.flip(ENTRY_DATA.format(index=index), spoil.data_bits[0], written + 2)
        else:
            await faults.flip(ENTRY_PARITY.format(index=index), spoil.parity_words[0], written + 2)
        bench.log.info(f"ENTRY round={round_index} entry={index} write={written}")

        sources = (RESULT, A) if place == S0 else (A, RESULT)
        traps = bench.scoreboard.traps
        dependent = arith(OP.SUB, FMT.D128, RM.RNE, *sources, 9, note="reads the entry")
        await bench.run([dependent] + younger(3))
        error_seen(bench, traps, CAUSE.PAR, dependent.text())
        await bench.run([place_value(bench, RESULT, 0)])
    await bench.finish()


@cocotb.test()
async def test_parity_entry_host_result(dut):
    """A bad word 0 or 1 in the entry of a compare or MVRL traps it at the
    head with PAR and mask bit ENTRY. A bad word 2 of a MVRL entry does not
    leave in retire_host and raises nothing."""
    bench, faults = await open_fault_bench(dut, "test_parity_entry_host_result")
    operands = values(FMT.D128)
    await bench.run(slow_setup() + move_in(A, operands[0]) + move_in(B, operands[1]))
    low = (1 << 64) - 1
    rounds = ((arith(OP.CMPQ, FMT.D128, RM.RNE, A, B, 0, note="compare"), ENTRY_DATA, 0, True),
              (Instr(OP.MVRL, src0=A, note="move out"), ENTRY_PARITY, 1, True),
              (Instr(OP.MVRL, src0=B, note="move out, word 2 bad"), ENTRY_PARITY, 2, False))
    for round_index, (instr, template, bit, traps_expected) in enumerate(rounds):
        if round_index:
            await restart(bench, slow_setup() + move_in(A, operands[0]) + move_in(B, operands[1]))
        if traps_expected:
            instr.error = parity_error(ENTRY)
        traps = bench.scoreboard.traps
        bench.push([slow(), instr])
        written = await faults.write_cycle(instr)
        host = bench.scoreboard.lines[-1].model.regs[instr.src0] & low
        if instr.opcode == OP.CMPQ:
            host = None
        index = await faults.entry_of(instr, expected=host, mask=low)
        await faults.flip(template.format(index=index), bit, written + 2)
        await bench.drain()
        if traps_expected:
            error_seen(bench, traps, CAUSE.PAR, instr.text())
    await bench.finish()


# ----------------------------------------------------------------------------
# Operand flops of E1
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_parity_operand_flops(dut):
    """A bit of an E1 operand or its parity inverted in the E1 cycle traps
    the operation with PAR in that place. The register keeps its good value,
    so the same operation then commits."""
    bench, faults = await open_fault_bench(dut, "test_parity_operand_flops")
    operands = values(FMT.B128)
    await bench.run([place_value(bench, reg, value) for reg, value in zip((A, B, C), operands)])
    cases = ((FMT.B128, S0, OPERAND_DATA, 100), (FMT.B128, S1, OPERAND_PARITY, 3),
             (FMT.B128, S2, OPERAND_DATA, 5), (FMT.D64, S1, OPERAND_DATA, 33))
    for fmt, place, nets, bit in cases:
        if fmt == FMT.D64:
            await bench.run([place_value(bench, reg, decimal_finite(D64, 0, 5 + reg, 0))
                             for reg in (A, B, C)])
        traps = bench.scoreboard.traps
        instr = Instr(OP.FMA, fmt, RM.RNE, A, B, C, RESULT, note=f"E1 s{place} flipped",
                      error=parity_error(place))
        bench.push([instr] + younger(3))
        issued = await faults.issue_cycle(instr)
        await faults.flip(nets[place], bit, issued + 1)
        await bench.drain()
        error_seen(bench, traps, CAUSE.PAR, instr.text())
        await bench.run([Instr(OP.FMA, fmt, RM.RNE, A, B, C, RESULT, note="again, no fault")])
    await bench.finish()


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_parity_reset_after_error(dut):
    """Reset while a PAR trap is outstanding. The registers come back zero
    with good parity, so reads in the first cycle after the reset raise
    nothing."""
    bench, faults = await open_fault_bench(dut, "test_parity_reset_after_error",
                                           ack_delay=(10000, 10000))
    await bench.run(move_in(A, decimal_finite(D128, 0, 42, 0)))
    await faults.upset_register(A, bit=3)
    bench.push([Instr(OP.MVRL, src0=A, note="traps")] + younger(2))
    await faults.until(lambda: bench.trap_history and bench.trap_history[-1].reported is not None,
                       300, "PAR trap report")
    error_seen(bench, 0, CAUSE.PAR, "MVRL of the bad register")
    bench.push([Instr(OP.MVRL, src0=A, note="first after reset"),
                arith(OP.ADD, FMT.D128, RM.RNE, A, A, B, note="reads r1")])
    bench.trap.delay = (0, 6)
    await bench.reset()
    await bench.drain()
    bench.check(bench.first_accept and bench.first_accept[-1] == RESET_TO_READY,
                f"first acceptance {bench.first_accept[-1:]} cycles after the release edge")
    await bench.finish()
