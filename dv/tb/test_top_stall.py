# ============================================================================
# test_top_stall.py : structural stall count of serialized operations
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_tb.bench import open_bench
from rdq_tb.encodings import FMT, OP, RM, control_value
from rdq_tb.operands import D128, binary128_exact, decimal_finite
from rdq_tb.program import arith, move_in, read_control, write_control

A     = 1
B     = 2
ONE   = 3
FOUR  = 4
SUM   = 5
QUOT  = 6
CHAIN = 7
SECOND = 8


def setup():
    program = move_in(A, decimal_finite(D128, 0, 12345, -2))
    program += move_in(B, decimal_finite(D128, 0, 678, 0))
    program += move_in(ONE, binary128_exact(Fraction(1)))
    program += move_in(FOUR, binary128_exact(Fraction(4)))
    return program


def control(mode):
    return write_control(control_value(0, 0, mode), note="WRCR")


# ----------------------------------------------------------------------------
# Cycle log
# ----------------------------------------------------------------------------
def attach_log(bench):
    """Record the IS cycle of every tag, the acceptance cycle of every
    operation and obs_stall_struct in every cycle."""
    log = {"accept": {}, "fire": {}, "stall": {}}
    accepted = bench.issue.accepted
    sample = bench.latency.sample

    def log_accept(ready):
        taken = accepted(ready)
        if taken is not None:
            instr, tag = taken
            log["accept"][id(instr)] = (bench.cycle, tag)
        return taken

    def log_sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall):
        if is_fire:
            log["fire"][is_tag] = cycle
        log["stall"][cycle] = stall
        sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall)

    bench.issue.accepted = log_accept
    bench.latency.sample = log_sample
    return log


def wait_window(log, older, waiting):
    """Cycles in which the waiting operation sat in IS behind the older one."""
    accept, tag = log["accept"][id(waiting)]
    older_tag = log["accept"][id(older)][1]
    first = max(log["fire"][older_tag] + 1, accept + 1)
    return range(first, log["fire"][tag])


# ----------------------------------------------------------------------------
# WRCR serialization
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_wrcr_stall_count(dut):
    """WRCR behind an add (completion buffer not empty), WRCR behind an
    early-committed divide (divide engine busy) and an add behind a WRCR
    that has not committed. Each waits with its sources available, and so
    does the closing RDCR behind a WRCR, so
    obs_stall_struct must be high in every cycle of the wait and nowhere
    else, and the stall count must grow by the length of the waits, as it
    does for a divide waiting for the busy divide engine. A dependent add,
    which waits for its source, must not count."""
    bench = await open_bench(dut, "test_wrcr_stall_count", gap=0.0, ready=1.0)
    log = attach_log(bench)
    await bench.run(setup())

    add = arith(OP.ADD, FMT.D128, RM.RNE, A, B, SUM, note="add")
    divide = arith(OP.DIV, FMT.B128, RM.RNE, ONE, FOUR, QUOT, note="early-committed divide")
    first = control(RM.RTZ)
    second = control(RM.RNE)
    third = control(RM.RUP)
    behind = arith(OP.ADD, FMT.D128, RM.DYN, A, B, SUM, note="add behind WRCR")
    producer = arith(OP.ADD, FMT.D128, RM.RNE, A, B, CHAIN, note="producer")
    consumer = arith(OP.ADD, FMT.D128, RM.RNE, CHAIN, B, CHAIN, note="dependent")
    engine = arith(OP.DIV, FMT.B128, RM.RNE, ONE, FOUR, QUOT, note="divide")
    queued = arith(OP.DIV, FMT.B128, RM.RNE, FOUR, ONE, SECOND, note="divide behind a divide")
    cases = (("WRCR behind an add", [add, first], add, first, True),
             ("WRCR behind a divide", [divide, second], divide, second, True),
             ("add behind a WRCR", [third, behind], third, behind, True),
             ("divide behind a divide", [engine, queued], engine, queued, True),
             ("dependent add", [producer, consumer], producer, consumer, False))
    serializing = (first, second, third)

    failures = []
    for label, program, older, waiting, structural in cases:
        count = bench.latency.stall_cycles
        start = bench.cycle
        after = read_control(note="after")
        await bench.run(program + [after])
        end = bench.cycle
        window = list(wait_window(log, older, waiting))
        # The closing RDCR waits behind a WRCR that has not committed, which
        # is a structural stall of its own.
        if waiting in serializing:
            window += [cycle for cycle in wait_window(log, waiting, after) if cycle not in window]
        stalls = [cycle for cycle in range(start, end) if log["stall"].get(cycle)]
        inside = [cycle for cycle in window if log["stall"].get(cycle)]
        outside = [cycle for cycle in stalls if cycle not in window]
        counted = bench.latency.stall_cycles - count
        wanted = len(window) if structural else 0
        bench.log.info(f"STALL case={label!r} wait={len(window)} high_in_wait={len(inside)} "
                       f"high_outside={len(outside)} counted={counted} expected={wanted}")
        if len(window) == 0:
            failures.append(f"{label}: the operation did not wait")
        if structural and len(inside) != len(window):
            failures.append(f"{label}: obs_stall_struct high in {len(inside)} of the "
                            f"{len(window)} cycles of the wait")
        if not structural and inside:
            failures.append(f"{label}: obs_stall_struct high in {len(inside)} cycles of a "
                            f"wait for a source")
        if outside:
            failures.append(f"{label}: obs_stall_struct high outside the wait in cycles "
                            f"{outside[:8]}")
        if counted != wanted:
            failures.append(f"{label}: stall count grew by {counted}, expected {wanted}")
    await bench.finish()
    assert not failures, "; ".join(failures)
