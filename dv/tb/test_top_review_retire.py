# ============================================================================
# test_top_review_retire.py : traps and capacity at a held retire port
# ============================================================================

from fractions import Fraction

import cocotb

from rdq_model.seeding import run_seed, seed_key, seed_origin, seeded

from rdq_tb.encodings import CAUSE, FMT, NX, OP, OPCODE_NAMES, RM, control_value
from rdq_tb.operands import D64, D128, binary128_exact, decimal_finite
from rdq_tb.program import Instr, arith, load, move_in, read_control, store, write_control
from rdq_tb.retire import RetireBench, close, wait_stopped, wait_until

# ----------------------------------------------------------------------------
# Queue sizes of the interface specification
# ----------------------------------------------------------------------------
REPORT_QUEUE      = 64
COMPLETION_BUFFER = 16
ISSUE_QUEUE       = 2
CAPACITY          = REPORT_QUEUE + COMPLETION_BUFFER + ISSUE_QUEUE

# ----------------------------------------------------------------------------
# Register plan
# ----------------------------------------------------------------------------
# r0 and r1 are never written, so the adds that fill the queues stay exact
# and independent. Random data goes only to r14 to r21, which are read as
# bits and never by arithmetic, so no younger operation can raise a flag.
ZERO_A    = 0
ZERO_B    = 1
ONE       = 2
TINY      = 3
B_ONE     = 4
B_THREE   = 5
SUMS      = list(range(6, 14))
MOVES     = list(range(14, 22))
QUOTIENTS = list(range(22, 26))
TRAP_DST  = 26
LOADED    = list(range(27, 30))
BASE      = 30
STEP      = 31

MEMORY        = 0x4000
ERROR_ADDRESS = 0x4800
ILLEGAL       = 0x3F
assert ILLEGAL not in OPCODE_NAMES

HOLD_CYCLES = 300
FILL_COUNTS = (62, 63, 64, 65, 66)


def setup():
    program = move_in(ONE, decimal_finite(D64, 0, 1, 0))
    program += move_in(TINY, decimal_finite(D64, 0, 11, -200))
    program += move_in(B_ONE, binary128_exact(Fraction(1)))
    program += move_in(B_THREE, binary128_exact(Fraction(3)))
    program += move_in(BASE, decimal_finite(D128, 0, 987654321987654321987, 0))
    program += move_in(STEP, decimal_finite(D128, 0, 10 ** 25 + 1, 0))
    return program


# ----------------------------------------------------------------------------
# Programs
# ----------------------------------------------------------------------------
def fill_adds(count, note="fill"):
    return [arith(OP.ADD, FMT.D128, RM.RNE, ZERO_A, ZERO_B, SUMS[index % len(SUMS)],
                  note=f"{note} {index}") for index in range(count)]


def illegal(note="illegal"):
    return Instr(ILLEGAL, FMT.D128, RM.RNE, ZERO_A, ZERO_B, 0, TRAP_DST, 0, note)


def inexact_add(note="inexact add"):
    return arith(OP.ADD, FMT.D64, RM.RNE, ONE, TINY, TRAP_DST, note=note)


def failing_load(note="load error"):
    return load(FMT.D128, ERROR_ADDRESS, TRAP_DST, note=note)


def younger(rng, count, memory=True):
    """Writes with random data, reads, an exact add, a control read and,
    with memory, stores and loads over one window. Each of them leaves a
    visible trace if a trap fails to discard it."""
    program = []
    for index in range(count):
        choice = index % 6 if memory else index % 4
        reg = MOVES[rng.randrange(len(MOVES))]
        if choice == 0:
            program.append(Instr(OP.MVHL, src0=reg, dst=reg, host=rng.getrandbits(64),
                                 note="younger move"))
        elif choice == 1:
            program.append(Instr(OP.MVRL, src0=reg, note="younger read"))
        elif choice == 2:
            program.append(arith(OP.ADD, FMT.D128, RM.RNE, BASE, STEP, SUMS[index % len(SUMS)],
                                 note="younger add"))
        elif choice == 3:
            program.append(read_control(note="younger control read"))
        elif choice == 4:
            program.append(store(FMT.D128, reg, MEMORY + 16 * rng.randrange(4),
                                 note="younger store"))
        else:
            program.append(load(FMT.D128, MEMORY + 16 * rng.randrange(4),
                                LOADED[rng.randrange(len(LOADED))], note="younger load"))
    return program


def early_divide(dst, note="divide"):
    """1 / 3 in binary128 with no trap enabled, so it commits early and
    reports NX."""
    return arith(OP.DIV, FMT.B128, RM.RNE, B_ONE, B_THREE, dst, note=note)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class ReviewBench(RetireBench):
    """Retire bench that also logs every acceptance with its model report
    and every divide result write."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.accept_log = []
        self.divide_writes = []
        accept = self.scoreboard.accept
        sample = self.latency.sample

        def log_accept(instr, tag, cycle):
            op, report = accept(instr, tag, cycle)
            self.accept_log.append((cycle, tag, instr, report))
            return op, report

        def log_sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall):
            if wb_fire >> 1 & 1:
                self.divide_writes.append((cycle, (wb_tags >> 8) & 0xFF))
            sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall)

        self.scoreboard.accept = log_accept
        self.latency.sample = log_sample

        # Issue can be held back until a given cycle, so that an operation
        # is first offered in a cycle computed by the test.
        self.issue_from = None
        drive = self.issue.drive

        def gated_drive():
            gap = self.issue.gap
            if self.issue_from is not None and self.cycle < self.issue_from:
                self.issue.gap = 1.0
            drive()
            self.issue.gap = gap

        self.issue.drive = gated_drive

    def accepted_at(self, instr):
        for cycle, _, logged, _ in reversed(self.accept_log):
            if logged is instr:
                return cycle
        return None

    def record_of(self, instr):
        cycle = self.accepted_at(instr)
        for record in reversed(self.trap_history):
            if record.accepted == cycle:
                return record
        return None

    def ready_cycles(self, first, last):
        """Cycles from first to last with issue_ready high."""
        return [cycle for cycle, _, _, _, ready in self.issue_log
                if first <= cycle <= last and ready]

    def divide_written(self, instr):
        start = self.accepted_at(instr)
        tag = next(tag for cycle, tag, logged, _ in self.accept_log if logged is instr)
        return next((cycle for cycle, written in self.divide_writes
                     if written == tag and cycle > start), None)


async def open_review_bench(dut, name, ready="high", ack_delay=(0, 6), l1_ready=0.8):
    """retire_ready follows its pattern from before the first reset, so a
    test can hold it low from the end of reset."""
    bench = ReviewBench(dut, seed_key(f"{name}/bench"))
    bench.trap.delay = ack_delay
    bench.l1.ready_probability = l1_ready
    bench.l1.delay = (1, 12)
    bench.l1.error_addresses = {ERROR_ADDRESS}
    bench.pattern.set(ready)
    await bench.start()
    bench.log.info(f"SEED test={name} run={run_seed()} from={seed_origin()}")
    return bench


async def restart(bench, ready="low"):
    bench.issue.queue.clear()
    bench.pattern.set(ready)
    await bench.reset()


# ----------------------------------------------------------------------------
# Round checks
# ----------------------------------------------------------------------------
def check_trap_round(bench, label, base, older, trapping, cause, discard=True):
    """The reports from base on are the older operations in order, then one
    trap report, then only operations accepted after the acknowledge.
    issue_ready stays low from the first offer of the trap report until the
    acknowledge, and every operation accepted between the trapping one and
    the acknowledge is discarded."""
    wanted = bench.wanted[-1][base:]
    seen = bench.seen[-1][base:]
    count = len(older)
    record = bench.record_of(trapping)
    if record is None or record.acked is None:
        bench.error(f"{label}: trap of {trapping.text()} was never acknowledged")
        return None
    if len(wanted) <= count or any(wanted[index][1] is not instr
                                   for index, instr in enumerate(older)):
        bench.error(f"{label}: model reports do not start with the {count} older operations")
        return None
    fields, instr = wanted[count]
    if instr is not trapping or fields[2:] != (1, cause, 0):
        bench.error(f"{label}: model report {fields} for {instr.text()}, expected a trap "
                    f"with cause {cause}")
        return None

    # Report order
    bench.check(len(seen) == len(wanted),
                f"{label}: {len(seen)} reports for {len(wanted)} due")
    traps = [index for index, (seen_fields, _, _) in enumerate(seen) if seen_fields[2]]
    bench.check(traps == [count],
                f"{label}: trap reports at positions {traps}, expected exactly one at {count}")
    for index, (seen_fields, _, cycle) in enumerate(seen[:count + 1]):
        if seen_fields != wanted[index][0]:
            bench.error(f"{label}: report {index} at cycle {cycle} is {seen_fields}, model "
                        f"{wanted[index][0]} for {wanted[index][1].text()}")
            break
    for fields, instr in wanted[count + 1:]:
        accepted = bench.accepted_at(instr)
        if accepted is None or accepted <= record.acked:
            bench.error(f"{label}: {instr.text()} accepted at {accepted} is reported after "
                        f"the trap but was not accepted after the acknowledge at {record.acked}")
            break

    # Discard window
    discarded = [(cycle, instr) for cycle, _, instr, report in bench.accept_log
                 if record.accepted < cycle <= record.acked]
    bench.check(all(report is None for cycle, _, _, report in bench.accept_log
                    if record.accepted < cycle <= record.acked),
                f"{label}: an operation accepted before the acknowledge has a model report")
    if discard:
        bench.check(len(discarded) > 0, f"{label}: no younger operation was accepted before "
                    f"the trap, so none was discarded")

    # Issue port
    if len(seen) > count:
        offered = seen[count][1]
        opened = bench.ready_cycles(offered, record.acked)
        bench.check(not opened, f"{label}: issue_ready high in cycles {opened[:5]} between the "
                    f"trap report offer at {offered} and the acknowledge at {record.acked}")
        bench.check(record.outstanding_from is not None and record.outstanding_from <= offered,
                    f"{label}: trap seen outstanding at {record.outstanding_from}, after its "
                    f"report was offered at {offered}")
    bench.check(bench.ready_cycles(record.acked + 1, record.acked + 1) == [record.acked + 1],
                f"{label}: issue_ready low in the cycle after the acknowledge at {record.acked}")
    bench.log.info(f"TRAP {label} older={count} accepted={record.accepted} "
                   f"outstanding={record.outstanding_from} reported={record.reported} "
                   f"acked={record.acked} discarded={len(discarded)} "
                   f"after={len(wanted) - count - 1}")
    return record


# ----------------------------------------------------------------------------
# Trap at a full report queue
# ----------------------------------------------------------------------------
async def full_queue_rounds(dut, name, kind):
    """For each fill count and for a steady and a random release: the adds,
    the trapping operation and younger operations are offered back to back
    while retire_ready is low, then retire_ready is released after
    HOLD_CYCLES. Registers are read back before each reset."""
    bench = await open_review_bench(dut, name, ready="low")
    rng = seeded(name)
    cause = {"illegal": CAUSE.ILL, "inexact": CAUSE.NX, "load": CAUSE.LDERR}[kind]
    for count in FILL_COUNTS:
        for release in ("high", "random"):
            label = f"{kind} adds={count} release={release}"
            await restart(bench, ready="low")

            # The inexact trap needs operands and its enable first. They are
            # drained with retire_ready high, so the report queue starts
            # empty as after reset.
            if kind == "inexact":
                bench.pattern.set("high")
                await bench.run(setup() + [write_control(control_value(NX, 0, RM.RNE))],
                                settle=4)
                bench.pattern.set("low")
            base = len(bench.seen[-1])
            older = fill_adds(count)
            trapping = {"illegal": illegal, "inexact": inexact_add, "load": failing_load}[kind]()
            bench.push(older + [trapping] + younger(rng, 30, memory=kind != "inexact"))
            first = bench.scoreboard.accepted
            start = bench.cycle
            await bench.wait_cycles(HOLD_CYCLES)
            accepted = bench.scoreboard.accepted - first
            bench.log.info(f"HOLD {label} accepted_while_low={accepted}")

            # Issue is closed well before the hold ends, by the outstanding
            # trap or by the full queues.
            opened = bench.ready_cycles(start + HOLD_CYCLES // 3, bench.cycle)
            bench.check(not opened, f"{label}: issue_ready high in cycles {opened[:5]} late "
                        f"in the hold")

            # From 64 adds on, the trapping operation waits at the head of
            # a full completion buffer behind a full report queue.
            if count >= REPORT_QUEUE:
                bench.check(accepted == CAPACITY,
                            f"{label}: {accepted} operations accepted with retire_ready low, "
                            f"expected {CAPACITY}")
            bench.pattern.set(release, 0.4)
            await bench.drain(settle=8)
            check_trap_round(bench, label, base, older, trapping, cause)
            bench.check(bench.stores_checked == len(bench.model.stores),
                        f"{label}: {bench.stores_checked} store requests for "
                        f"{len(bench.model.stores)} committed stores")
            bench.pattern.set("random", 0.7)
            await bench.check_registers()
    await close(bench, minimum_held=len(FILL_COUNTS) * HOLD_CYCLES)


@cocotb.test()
async def test_full_queue_trap_illegal(dut):
    """An illegal opcode after 62 to 66 adds with retire_ready low from the
    end of reset, so the trap is taken before, at and after the report queue
    fills."""
    await full_queue_rounds(dut, "test_full_queue_trap_illegal", "illegal")


@cocotb.test()
async def test_full_queue_trap_inexact(dut):
    """An inexact add with the NX trap enabled after 62 to 66 adds, with
    retire_ready low from an empty report queue."""
    await full_queue_rounds(dut, "test_full_queue_trap_inexact", "inexact")


@cocotb.test()
async def test_full_queue_trap_load_error(dut):
    """A load answered with mrsp_error after 62 to 66 adds with retire_ready
    low from the end of reset."""
    await full_queue_rounds(dut, "test_full_queue_trap_load_error", "load")


# ----------------------------------------------------------------------------
# Trap behind a placeholder
# ----------------------------------------------------------------------------
def pre_ops(rng, count):
    program = []
    for index in range(count):
        if index % 2:
            program.append(Instr(OP.MVRH, src0=rng.choice(MOVES + [BASE]), note="older read"))
        else:
            program.append(arith(OP.ADD, FMT.D128, RM.RNE, BASE, STEP, SUMS[index % len(SUMS)],
                                 note="older add"))
    return program


async def trap_seen(bench, trapping, limit, what):
    await wait_until(bench, lambda: bench.accepted_at(trapping) is not None, 400,
                     f"{what}: the trapping operation accepted")
    record = bench.record_of(trapping)
    await wait_until(bench, lambda: record.outstanding_from is not None, limit,
                     f"{what}: the trap taken")
    return record


async def store_round(bench, rng, label, hold, release, between):
    """A store whose request the L1 holds for hold cycles, between older
    operations after it, then the illegal operation and three younger ones
    that the trap discards: a move, a store to the same address and an
    add. None of them waits for a source, so the issue queue is empty when
    the trap is taken and the drop of issue_ready shows it."""
    base = len(bench.seen[-1])
    bench.pattern.set("low" if release == "held" else release, 0.4)
    bench.l1.ready_forced = 0
    address = MEMORY + 16 * rng.randrange(4)
    source, other = rng.sample(MOVES, 2)
    older = [Instr(OP.MVHL, src0=source, dst=source, host=rng.getrandbits(64), note="data"),
             Instr(OP.MVHH, src0=source, dst=source, host=rng.getrandbits(64), note="data")]
    older += pre_ops(rng, 3)
    held = store(FMT.D128, source, address, note="held store")
    older += [held] + pre_ops(rng, between)
    trapping = illegal()
    discarded = [Instr(OP.MVHL, src0=other, dst=other, host=rng.getrandbits(64),
                       note="discarded move"),
                 store(FMT.D128, BASE, address, note="discarded store"),
                 arith(OP.ADD, FMT.D128, RM.RNE, BASE, STEP, source, note="discarded add")]
    requests = len(bench.l1.accepted_log)
    bench.push(older + [trapping] + discarded)

    # The trap is taken while the store waits
    record = await trap_seen(bench, trapping, hold, label)
    await wait_until(bench, lambda: bench.l1.offered is not None, 200, f"{label}: store request")
    waited = bench.cycle
    await bench.wait_cycles(max(0, hold - (bench.cycle - record.accepted)))
    bench.push(younger(rng, 12) + [load(FMT.D128, address, LOADED[0], note="reload")])
    bench.l1.ready_forced = None
    if release == "held":
        bench.pattern.set("high")
    await bench.drain(settle=8)

    accepts = [cycle for cycle, request in bench.l1.accepted_log[requests:] if request.write]
    bench.check(accepts and record.outstanding_from < accepts[0],
                f"{label}: trap seen at {record.outstanding_from}, store accepted at "
                f"{accepts[:1]}")
    check_trap_round(bench, label, base, older, trapping, CAUSE.ILL)
    bench.check(bench.stores_checked == len(bench.model.stores),
                f"{label}: {bench.stores_checked} store requests for "
                f"{len(bench.model.stores)} committed stores")
    bench.log.info(f"STORE {label} request_offered={waited} accepted={accepts[:1]}")


async def divide_round(bench, rng, label, release, between, dst):
    """An early-committed binary128 divide, older operations after it, the
    illegal operation and three younger ones: an add to the divide's
    destination, a move and a second divide, all discarded."""
    base = len(bench.seen[-1])
    bench.pattern.set("low" if release == "held" else release, 0.4)
    quotient = early_divide(dst, note="early divide")
    older = pre_ops(rng, 2) + [quotient] + pre_ops(rng, between)
    trapping = illegal()
    discarded = [arith(OP.ADD, FMT.D128, RM.RNE, BASE, STEP, dst, note="discarded overwrite"),
                 Instr(OP.MVHL, src0=MOVES[0], dst=MOVES[0], host=rng.getrandbits(64),
                       note="discarded move"),
                 arith(OP.DIV, FMT.B128, RM.RNE, B_THREE, B_ONE, TRAP_DST,
                       note="discarded divide")]
    bench.push(older + [trapping] + discarded)

    # The trap is taken while the divide runs
    record = await trap_seen(bench, trapping, 200, label)
    bench.check(bench.divide_written(quotient) is None,
                f"{label}: the divide finished before the trap was taken, so it did not "
                f"commit early")
    bench.push(younger(rng, 12) + [Instr(OP.MVRL, src0=dst, note="quotient read"),
                                   Instr(OP.MVRH, src0=dst, note="quotient read")])
    await bench.wait_cycles(rng.randint(20, 80))
    if release == "held":
        bench.pattern.set("high")
    await bench.drain(settle=8)

    written = bench.divide_written(quotient)
    bench.check(written is not None, f"{label}: the divide never wrote its result")
    check_trap_round(bench, label, base, older, trapping, CAUSE.ILL)
    bench.log.info(f"DIVIDE {label} outstanding={record.outstanding_from} written={written} "
                   f"reported={record.reported}")


@cocotb.test()
async def test_trap_behind_store(dut):
    """An illegal operation reaches the head of the completion buffer while
    an older store waits 100 or 300 cycles for mreq_ready, with retire_ready
    high, random, or low until the store is accepted."""
    name = "test_trap_behind_store"
    bench = await open_review_bench(dut, name, l1_ready=1.0)
    rng = seeded(name)
    await bench.run(setup())
    for hold in (100, 300):
        for release, between in (("high", 0), ("random", 4), ("held", 2)):
            await store_round(bench, rng, f"store hold={hold} retire={release} between={between}",
                              hold, release, between)
    await close(bench)


@cocotb.test()
async def test_trap_behind_divide(dut):
    """An illegal operation behind a binary128 divide that commits early,
    with none or a few operations between them and retire_ready high,
    random, or low while the divide runs."""
    name = "test_trap_behind_divide"
    bench = await open_review_bench(dut, name)
    rng = seeded(name)
    await bench.run(setup())
    rounds = (("high", 0), ("random", 3), ("held", 0), ("held", 6))
    for dst, (release, between) in zip(QUOTIENTS, rounds):
        await divide_round(bench, rng, f"divide retire={release} between={between}", release,
                           between, dst)
    await close(bench)


# ----------------------------------------------------------------------------
# Earliest acknowledge
# ----------------------------------------------------------------------------
# A trap is outstanding from the cycle after it is taken, so that cycle is
# the first in which trap_ack is honoured. The bench sees the taken cycle as
# the last cycle with issue_ready high before it drops with the issue queue
# empty. Each case is run once to measure that cycle from the acceptance of
# the trapping operation and again after a reset with the pulse placed.
EARLY_CASES = ((20, "low"), (63, "low"), (0, "low"), (0, "high"))
BACKSTOP    = (2, 2)


async def early_round(bench, rng, label, older_count, ready, delay=None, offset=1):
    """Adds, the illegal operation, then younger operations first offered
    in the cycle after the trap is taken. Without delay, the round measures
    the taken cycle and returns its distance from the acceptance."""
    await restart(bench, ready)
    base = len(bench.seen[-1])
    older = fill_adds(older_count, note="older")
    trapping = illegal()
    bench.push(older + [trapping])
    await wait_until(bench, lambda: bench.accepted_at(trapping) is not None, 400,
                     f"{label}: the trapping operation accepted")
    accepted = bench.accepted_at(trapping)
    record = bench.record_of(trapping)
    if delay is not None:
        taken = accepted + delay
        bench.trap.scheduled.add(taken + offset)
        bench.issue_from = taken + 1
        bench.push(younger(rng, 40))
    await wait_until(bench, lambda: record.outstanding_from is not None, 400,
                     f"{label}: the trap taken")
    if delay is None:
        bench.push(younger(rng, 40))
    await bench.wait_cycles(100)
    bench.pattern.set("high")
    await bench.drain(settle=8)
    bench.issue_from = None
    check_trap_round(bench, label, base, older, trapping, CAUSE.ILL, discard=False)
    await bench.check_registers()
    if delay is None:
        if record.taken is None:
            bench.error(f"{label}: taken cycle not bounded, issue_ready high until "
                        f"{record.clear_until}, trap seen from {record.outstanding_from}")
            return None
        return record.taken - record.accepted, record

    bench.check(record.taken == taken,
                f"{label}: trap taken at {record.taken}, the measuring run predicts {taken}")
    pulses = [(cycle, verdict) for cycle, verdict, _ in bench.ack_log if cycle == taken + offset]
    after = [cycle for cycle in bench.accept_cycles if cycle > (record.acked or 0)]
    if offset == 1:
        bench.check(pulses == [(taken + 1, "honoured")] and record.acked == taken + 1,
                    f"{label}: pulse in the cycle after the trap is taken judged {pulses}, "
                    f"acknowledged at {record.acked}")
    else:
        bench.check(pulses == [(taken, "ignored")],
                    f"{label}: pulse in the cycle the trap is taken judged {pulses}")
        opened = bench.ready_cycles(taken + 1, record.acked)
        bench.check(record.acked > taken + 1 and not opened,
                    f"{label}: issue_ready high in {opened[:5]} after a pulse in the taken "
                    f"cycle, acknowledged at {record.acked}")
    bench.check(after and after[0] == record.acked + 1,
                f"{label}: first acceptance after the acknowledge at {record.acked} is in "
                f"cycle {after[:1]}")
    if ready == "low":
        overlap = [cycle for cycle in after if cycle < record.reported]
        bench.check(record.acked < record.reported and overlap,
                    f"{label}: acknowledged at {record.acked}, trap report left at "
                    f"{record.reported}, {len(overlap)} operations accepted in between")
    bench.log.info(f"EARLY {label} taken={taken} pulse={taken + offset} acked={record.acked} "
                   f"reported={record.reported} first_accept={after[:1]}")
    return None


@cocotb.test()
async def test_early_ack_earliest(dut):
    """trap_ack in the first cycle the trap is outstanding, with the trap
    report behind 20 or 63 held reports, at the head of a held report queue,
    or offered in that same cycle with retire_ready high. A pulse in the
    taken cycle itself is ignored."""
    name = "test_early_ack_earliest"
    bench = await open_review_bench(dut, name, ready="low")
    bench.trap.mode = "early"
    bench.trap.early_delay = BACKSTOP
    rng = seeded(name)
    for older_count, ready in EARLY_CASES:
        label = f"early older={older_count} retire={ready}"
        measured = await early_round(bench, rng, f"{label} measure", older_count, ready)
        if measured is None:
            continue
        delay, _ = measured
        await early_round(bench, rng, f"{label} offset=1", older_count, ready, delay, 1)
        if older_count == 20:
            await early_round(bench, rng, f"{label} offset=0", older_count, ready, delay, 0)
    await close(bench)


# ----------------------------------------------------------------------------
# Capacity
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_capacity(dut):
    """With retire_ready low from the end of reset, a stream of independent
    adds is accepted until the report queue (64), the completion buffer (16)
    and the issue queue (2) are full, 64 + 16 + 2 = 82 operations. Then
    retire_ready is released, steadily and at random, and every report must
    arrive in order."""
    name = "test_capacity"
    bench = await open_review_bench(dut, name, ready="low")
    for release in ("high", "random"):
        await restart(bench, "low")
        base = len(bench.seen[-1])
        adds = fill_adds(CAPACITY + 40, note="stream")
        bench.push(adds)
        taken = await wait_stopped(bench, quiet=40)
        await bench.wait_cycles(100)
        opened = bench.ready_cycles(bench.accept_cycles[-1] + 1, bench.cycle)
        bench.log.info(f"CAPACITY release={release} accepted_while_low={taken} "
                       f"expected={CAPACITY}")
        bench.check(taken == CAPACITY,
                    f"{release}: {taken} operations accepted with retire_ready low, "
                    f"expected {REPORT_QUEUE} + {COMPLETION_BUFFER} + {ISSUE_QUEUE} = {CAPACITY}")
        bench.check(not opened, f"{release}: issue_ready high in {opened[:5]} with the queues full")
        bench.check(bench.stalled_since(16), f"{release}: obs_stall_struct low with the "
                    f"completion buffer full")
        bench.pattern.set(release, 0.4)
        await bench.drain(settle=8)
        wanted = bench.wanted[-1][base:]
        seen = bench.seen[-1][base:]
        bench.check(len(wanted) == len(adds)
                    and all(instr is add for (_, instr), add in zip(wanted, adds)),
                    f"{release}: model reports are not the adds in order")
        bench.check([fields for fields, _, _ in seen] == [fields for fields, _ in wanted],
                    f"{release}: {len(seen)} reports, not the {len(wanted)} adds in order")
        bench.pattern.set("random", 0.7)
        await bench.check_registers()
    await close(bench, minimum_held=200)
