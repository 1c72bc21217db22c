# ============================================================================
# test_top_err_deferred.py : deferred divide and store errors
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model import Deferred, parity_error

from rdq_tb.agents import read
from rdq_tb.bench import open_bench
from rdq_tb.encodings import CAUSE, DEFS, FMT, OP, RM
from rdq_tb.faults import (CHECK_NETS, OFFER_DATA, OFFER_PARITY, OPERAND_DATA, OPERAND_PARITY,
                           STORE_DATA, STORE_PARITY, FaultInjector)
from rdq_tb.operands import D64, D128, binary128_exact, decimal_finite
from rdq_tb.program import Instr, arith, load, move_in, read_out, store, unary

S0, S1 = DEFS["RDQ_PSRC_S0"], DEFS["RDQ_PSRC_S1"]
CHECK_BIT = {FMT.D128: 0, FMT.B128: 1}
E4_OFFSET = {(OP.DIV, FMT.D128): DEFS["RDQ_K_DDIV34"], (OP.SQRT, FMT.D128): DEFS["RDQ_K_DSQRT34"],
             (OP.DIV, FMT.B128): DEFS["RDQ_K_BDIV"], (OP.SQRT, FMT.B128): DEFS["RDQ_K_BDIV"]}

# Register plan
NUMERATOR, DENOMINATOR, QUOTIENT, ONE, WIDE, SPARE = 1, 2, 10, 3, 4, 5
MEMORY = 0x6000


async def open_fault_bench(dut, name, **options):
    bench = await open_bench(dut, name, **options)
    return bench, FaultInjector(bench)


def operands(fmt):
    if fmt == FMT.D128:
        return decimal_finite(D128, 0, 10 ** 25 + 3, 0), decimal_finite(D128, 0, 7, 0)
    return binary128_exact(Fraction(10)), binary128_exact(Fraction(3))


def setup(fmt):
    numerator, denominator = operands(fmt)
    return (move_in(NUMERATOR, numerator) + move_in(DENOMINATOR, denominator)
            + move_in(ONE, decimal_finite(D64, 0, 1, 0))
            + move_in(WIDE, decimal_finite(D128, 0, 10 ** 30 + 1, -3)))


def younger(count, first=20):
    """Independent operations that commit while a divide runs."""
    program = []
    for index in range(count):
        if index % 3 == 2:
            program.append(Instr(OP.MVRL, src0=WIDE, note="younger"))
        else:
            program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, first + index % 8,
                                 note="younger"))
    return program


def divide(opcode, fmt, dst=QUOTIENT):
    if opcode == OP.SQRT:
        return unary(OP.SQRT, fmt, RM.RNE, NUMERATOR, dst, note="square root, check fails")
    return arith(OP.DIV, fmt, RM.RNE, NUMERATOR, DENOMINATOR, dst, note="divide, check fails")


async def fail_divide_check(bench, faults, instr):
    """Force the divide engine's check output for instr in its E6 cycle."""
    issued = await faults.issue_cycle(instr)
    e6 = issued + E4_OFFSET[(instr.opcode, instr.fmt)] + 2
    await faults.force_bit(CHECK_NETS["div"], CHECK_BIT[instr.fmt], 1, 1, e6)
    return issued


def whole_write(bench, reg, value):
    address = MEMORY + 0x100 + 16 * reg
    bench.l1.preload(address, value, 16)
    return load(FMT.D128, address, reg, note=f"whole write of r{reg}")


# ----------------------------------------------------------------------------
# Early-committed divide
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_deferred_divide(dut):
    """A divide or square root that committed early and whose check fails
    reports CHK with mask DDIV or BDIV. Younger operations that committed
    behind it report after it and the rest are discarded. Its destination
    holds the result with bad parity, so a read traps PAR, unless a younger
    operation wrote it first. A whole write repairs it."""
    bench, faults = await open_fault_bench(dut, "test_deferred_divide")
    cases = ((OP.DIV, FMT.D128, False), (OP.SQRT, FMT.B128, False),
             (OP.SQRT, FMT.D128, True), (OP.DIV, FMT.B128, True))
    for opcode, fmt, overwritten in cases:
        await bench.run(setup(fmt))
        instr = divide(opcode, fmt)
        instr.error = Deferred()
        program = [instr] + younger(6)
        if overwritten:
            program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, QUOTIENT, note="rewrites"))
        program += younger(6, first=24)
        traps = bench.scoreboard.traps
        bench.push(program)
        await fail_divide_check(bench, faults, instr)
        await bench.drain()
        board = bench.scoreboard
        bench.check(board.traps >= traps + 1, f"{instr.text()}: no trap predicted")

        # Read, partial write and whole write of the destination
        poisoned = bool(bench.model.bad[QUOTIENT])
        bench.check(poisoned != overwritten,
                    f"{instr.text()}: destination poisoned={poisoned} with a younger writer "
                    f"{overwritten}")
        await bench.run(read_out(QUOTIENT))
        await bench.run([Instr(OP.MVHL, src0=QUOTIENT, dst=QUOTIENT, host=1, note="keeps the bad half")])
        await bench.run([whole_write(bench, QUOTIENT, 0x77)] + read_out(QUOTIENT))
        bench.check(bench.model.bad[QUOTIENT] == 0, "whole write left r10 bad in the model")
    await bench.finish()


@cocotb.test()
async def test_deferred_divide_dense_commits(dut):
    """Younger operations arrive one a cycle behind the divide, so the
    deferred error is found in a cycle in which an operation is ready to
    commit. That operation must neither commit nor report, which the final
    read-back of every register checks."""
    bench, faults = await open_fault_bench(dut, "test_deferred_divide_dense_commits")
    await bench.run(setup(FMT.D128))
    instr = divide(OP.DIV, FMT.D128)
    instr.error = Deferred()
    reports = bench.scoreboard.reports
    bench.push([instr] + younger(60))
    await fail_divide_check(bench, faults, instr)
    await bench.drain()
    behind = bench.scoreboard.reports - reports - 1
    bench.log.info(f"DEFERRED dense behind={behind}")
    bench.check(behind > 5, f"only {behind} operations reported behind the divide")
    await bench.run([whole_write(bench, QUOTIENT, 0)])
    await bench.finish()


@cocotb.test()
async def test_deferred_and_precise_together(dut):
    """An illegal operation behind an early-committed divide traps while
    the divide runs, then the divide's check fails. Both reports arrive, the
    divide's first, and one trap_ack releases issue."""
    bench, faults = await open_fault_bench(dut, "test_deferred_and_precise_together",
                                           ack_delay=(20, 20))
    await bench.run(setup(FMT.D128))
    instr = divide(OP.DIV, FMT.D128)
    instr.error = Deferred()
    illegal = Instr(0x3F, note="illegal, traps while the divide runs")
    acks = len(bench.ack_log)
    bench.push([instr] + younger(2) + [illegal] + younger(4))
    await fail_divide_check(bench, faults, instr)
    await bench.drain()
    reported = [entry[2] for entry in bench.scoreboard.observed]
    bench.check(bench.scoreboard.last_cause == CAUSE.ILL
                and any(entry is illegal for entry in reported),
                "the illegal operation's trap was not reported behind the divide")
    honoured = [entry for entry in bench.ack_log[acks:] if entry[1] == "honoured"]
    bench.check(len(honoured) == 1, f"{len(honoured)} acknowledges honoured for the two traps")
    await bench.run([arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 21, note="after the acknowledge"),
                     whole_write(bench, QUOTIENT, 0)])
    await bench.finish()


# ----------------------------------------------------------------------------
# Operand parity of an early-commit divide
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_divide_operand_parity(dut):
    """A bad operand of a divide or square root that would commit early
    traps it with PAR. It must not commit, in an empty buffer and behind
    older operations."""
    bench, faults = await open_fault_bench(dut, "test_divide_operand_parity")
    cases = ((OP.DIV, FMT.D128, S0), (OP.DIV, FMT.D128, S1), (OP.SQRT, FMT.D128, S0),
             (OP.DIV, FMT.B128, S0), (OP.DIV, FMT.B128, S1), (OP.SQRT, FMT.B128, S0))
    for older in (0, 3):
        for number, (opcode, fmt, place) in enumerate(cases):
            await bench.run(setup(fmt))
            instr = divide(opcode, fmt)
            instr.error = parity_error(place)
            traps = bench.scoreboard.traps
            program = [arith(OP.ADD, FMT.D128, RM.RNE, WIDE, WIDE, 20 + index, note="older")
                       for index in range(older)]
            bench.push(program + [instr] + younger(4))
            issued = await faults.issue_cycle(instr)
            if number % 2:
                await faults.flip(OPERAND_PARITY[place], 1, issued + 1)
            else:
                await faults.flip(OPERAND_DATA[place], 9, issued + 1)
            await bench.drain()
            bench.check(bench.scoreboard.traps == traps + 1
                        and bench.scoreboard.last_cause == CAUSE.PAR,
                        f"{instr.text()} behind {older}: model gave no PAR trap")
    await bench.finish()


# ----------------------------------------------------------------------------
# Stores
# ----------------------------------------------------------------------------
def store_setup():
    return (move_in(NUMERATOR, decimal_finite(D128, 0, 10 ** 33 + 5, 0))
            + move_in(DENOMINATOR, decimal_finite(D128, 1, 4321, -7))
            + move_in(ONE, decimal_finite(D64, 0, 1, 0))
            + move_in(WIDE, decimal_finite(D128, 0, 10 ** 30 + 1, -3)))


async def restart(bench, program):
    """Reset before a round that injects into the store queue, so that its
    entries are allocated in order from the first again."""
    await bench.drain()
    await bench.reset()
    await bench.run(program)


def performed_at(bench, address):
    return [request for request in bench.l1.performed_stores if request.address == address]


@cocotb.test()
async def test_deferred_store_before_offer(dut):
    """A committed store whose queue data is damaged before it is offered
    is dropped: it reports CHK with mask STORE and never reaches the L1.
    The store ahead of it, offered and held by the L1, is performed."""
    bench, faults = await open_fault_bench(dut, "test_deferred_store_before_offer")
    await bench.run(store_setup())
    for round_index, (template, bit) in enumerate(((STORE_DATA, 77), (STORE_PARITY, 0))):
        if round_index:
            await restart(bench, store_setup())
        first = store(FMT.D128, NUMERATOR, MEMORY + 0x20 * round_index, note="held by the L1")
        failing = store(FMT.D128, DENOMINATOR, MEMORY + 0x20 * round_index + 0x10,
                        note="data damaged in the queue")
        failing.error = Deferred()
        bench.l1.ready_forced = 0
        bench.push([first, failing] + younger(4))
        written = await faults.write_cycle(failing)
        await faults.until(lambda: read(dut.mreq_valid) == 1, 100, "offer of the first store")
        await bench.wait_cycles(12)
        index = await faults.store_entry_of(failing, expected=bench.model.regs[DENOMINATOR])
        await faults.flip(template.format(index=index), bit, max(bench.cycle + 1, written + 14))
        bench.l1.ready_forced = None
        await bench.drain()
        bench.check(not performed_at(bench, failing.host),
                    f"dropped store reached the L1: {performed_at(bench, failing.host)}")
        bench.check(len(performed_at(bench, first.host)) == 1, "the store ahead was not performed")
    await bench.finish()


@cocotb.test()
async def test_offered_store_copies(dut):
    """A D128 store is held offered for 200 cycles while one word of each
    of its two copies is damaged, one copy before the other. The L1 gets
    the right data and nothing is reported. With both copies of one word
    bad at acceptance, the store reaches the L1 and reports CHK STORE."""
    bench, faults = await open_fault_bench(dut, "test_offered_store_copies")
    await bench.run(store_setup())
    rounds = (((STORE_DATA, 40), (OFFER_PARITY, 3)),
              ((OFFER_DATA, 5), (STORE_PARITY, 2)),
              ((STORE_DATA, 70), (OFFER_DATA, 66)))
    for round_index, flips in enumerate(rounds):
        if round_index:
            await restart(bench, store_setup())
        words = {bit // 32 if template in (STORE_DATA, OFFER_DATA) else bit
                 for template, bit in flips}
        instr = store(FMT.D128, NUMERATOR, MEMORY + 0x100 + 0x10 * round_index,
                      note=f"held offered, copies damaged in words {sorted(words)}")
        if len(words) == 1:
            instr.error = Deferred(reached=True, words=tuple(words))
        bench.l1.ready_forced = 0
        bench.push([instr])
        await faults.write_cycle(instr)
        await faults.until(lambda: read(dut.mreq_valid) == 1, 100, "store offer")
        start = bench.cycle
        wanted = bench.model.regs[NUMERATOR]
        index = await faults.store_entry_of(instr, expected=wanted)
        for step, (template, bit) in enumerate(flips):
            path = template.format(index=index) if "gen_entry" in template else template
            await faults.flip(path, bit, start + 40 + 80 * step)
        await bench.wait_cycles(max(0, start + 200 - bench.cycle))
        bench.check(read(dut.mreq_valid) == 1, "store offer withdrawn while held")
        bench.l1.ready_forced = 1
        await bench.wait_cycles(2)
        bench.l1.ready_forced = None
        await bench.drain()
        reached = performed_at(bench, instr.host)
        bench.check(len(reached) == 1, f"store performed {len(reached)} times")
        if len(words) > 1 and reached:
            bench.check(reached[0].data == wanted,
                        f"store data {reached[0].data:#x}, register {wanted:#x}")
    await bench.finish()
