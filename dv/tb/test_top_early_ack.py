# ============================================================================
# test_top_early_ack.py : trap acknowledged before its report
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.bench import RANDOM_OPS, open_bench
from rdq_tb.encodings import FMT, NX, OP, RM, control_value
from rdq_tb.operands import D64, decimal_finite
from rdq_tb.program import (CONVERT_SHARE, Instr, RandomStream, StreamMix, arith, move_in,
                            read_control, write_control)

# Operand registers
ONE, TINY = 0, 1

# Calibrated pulses are placed by the driver's own delay after the trap is
# seen, and a late acknowledge must not land on them.
LATE_DELAY = (2, 2)


def setup():
    program = move_in(ONE, decimal_finite(D64, 0, 1, 0))
    program += move_in(TINY, decimal_finite(D64, 0, 11, -200))
    program.append(write_control(control_value(NX, 0, RM.RNE)))
    return program


def younger(count):
    """Exact operations that read no recent result, so IS never waits."""
    program = []
    for index in range(count):
        choice = index % 4
        if choice == 0:
            program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 2 + index % 6, note="younger"))
        elif choice == 1:
            program.append(Instr(OP.MVHL, src0=16 + index % 16, dst=16 + index % 16,
                                 host=0x1000 + index, note="younger"))
        elif choice == 2:
            program.append(Instr(OP.MVRL, src0=ONE, note="younger"))
        else:
            program.append(read_control(note="younger"))
    return program


def trap_round(older):
    program = [arith(OP.ADD, FMT.D64, RM.RNE, ONE, ONE, 8, note="older") for _ in range(older)]
    program.append(arith(OP.ADD, FMT.D64, RM.RNE, ONE, TINY, 15, note="inexact, traps"))
    program += younger(4)
    return program


async def wait_for(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await bench.wait_cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles\n{bench.summary()}")


async def held_round(bench, older, schedule=None):
    """One trap with retire_ready low. The trap report waits in the report
    queue until the acknowledge and more work are in. schedule maps the trap
    record to a cycle for an extra trap_ack pulse."""
    traps = len(bench.trap_history)
    discarded = bench.scoreboard.discarded
    bench.retire.ready_probability = 0.0
    bench.push(trap_round(older))
    await wait_for(bench, lambda: len(bench.trap_history) > traps, 200, "trapping operation")
    record = bench.trap_history[traps]
    if schedule is not None:
        bench.trap.scheduled.add(schedule(record))

    # The stream stops short of the trap and resumes once the trap is seen.
    # An operation transferred in the cycle the trap is taken would leave two
    # in the issue queue as counted, and the drop of issue_ready would no
    # longer show the trap.
    await wait_for(bench, lambda: record.outstanding_from is not None, 200, "trap taken")
    bench.push(younger(40))
    await wait_for(bench, lambda: record.acked is not None, 200, "acknowledge")
    await bench.wait_cycles(12)

    bench.check(record.reported is None,
                f"trap report of tag {record.tag} left at cycle {record.reported} "
                f"with retire_ready low")
    after = [cycle for cycle in bench.accept_cycles if cycle > record.acked]
    bench.check(after and after[0] == record.acked + 1,
                f"acknowledge at cycle {record.acked}, first acceptance after it "
                f"{after[0] if after else 'none'}, expected {record.acked + 1}")
    bench.check(len(after) >= 8, f"only {len(after)} operations accepted after the acknowledge")

    bench.retire.ready_probability = 1.0
    await bench.drain(settle=4)
    bench.check(record.reported is not None and record.reported > record.acked,
                f"trap report at cycle {record.reported}, acknowledge at {record.acked}")
    bench.check(bench.scoreboard.discarded > discarded, "no operation was discarded by the trap")
    bench.log.info(f"EARLY tag={record.tag} accepted={record.accepted} clear={record.clear_until} "
                   f"outstanding={record.outstanding_from} ack={record.acked} "
                   f"report={record.reported} after={len(after)}")
    return record


# ----------------------------------------------------------------------------
# Report waiting in the report queue
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_early_ack_report_waiting(dut):
    """Acknowledge in the cycle after issue_ready drops, while the trap
    report waits behind retire_ready low, once behind older reports and once
    at the head of the report queue. Operations offered from the first open
    cycle execute and report after the trap."""
    bench = await open_bench(dut, "test_early_ack_report_waiting", ack_mode="early",
                             early_delay=(1, 1))
    await bench.run(setup())
    for older in (3, 0, 6):
        record = await held_round(bench, older)
        bench.check(record.acked == record.outstanding_from + 2,
                    f"trap seen at cycle {record.outstanding_from}, acknowledged at {record.acked}")
    await bench.finish()


# ----------------------------------------------------------------------------
# Pulse in the cycle the trap is taken and in the next one
# ----------------------------------------------------------------------------
async def calibrated_pulse(dut, name, offset):
    """Measure the cycle the trap is taken, counted from the acceptance of
    the trapping operation, then repeat the same round after a reset with
    one trap_ack pulse at that cycle plus offset."""
    bench = await open_bench(dut, name, ack_mode="early", early_delay=(1, 1))
    await bench.run(setup())
    calibration = await held_round(bench, 3)
    assert calibration.taken is not None, \
        (f"taken cycle not bounded: clear until {calibration.clear_until}, "
         f"outstanding from {calibration.outstanding_from}")
    delay = calibration.taken - calibration.accepted

    bench.trap.early_delay = LATE_DELAY
    await bench.reset()
    await bench.run(setup())
    record = await held_round(bench, 3, lambda record: record.accepted + delay + offset)
    taken = record.accepted + delay
    bench.check(record.taken == taken,
                f"replay took the trap at {record.taken}, calibration at {taken}")
    pulses = [(cycle, verdict) for cycle, verdict, _ in bench.ack_log if cycle == taken + offset]
    await bench.finish()
    return bench, record, taken, pulses


@cocotb.test()
async def test_early_ack_taken_cycle(dut):
    """A pulse in the cycle the trap is taken is ignored, because the trap
    is outstanding only from the next cycle. Issue stays closed until the
    next acknowledge."""
    bench, record, taken, pulses = await calibrated_pulse(dut, "test_early_ack_taken_cycle", 0)
    assert pulses == [(taken, "ignored")], f"pulse at cycle {taken}: {pulses}"
    late = taken + 2 + LATE_DELAY[0]
    assert record.acked == late, f"acknowledged at cycle {record.acked}, expected {late}"


@cocotb.test()
async def test_early_ack_next_cycle(dut):
    """A pulse in the cycle after the trap is taken is honoured, and issue
    opens in the cycle after it."""
    bench, record, taken, pulses = await calibrated_pulse(dut, "test_early_ack_next_cycle", 1)
    assert pulses == [(taken + 1, "honoured")], f"pulse at cycle {taken + 1}: {pulses}"
    assert record.acked == taken + 1, f"acknowledged at cycle {record.acked}"


# ----------------------------------------------------------------------------
# Random streams
# ----------------------------------------------------------------------------
ACK_MODES = ("report", "early", "mix", "early")


@cocotb.test()
async def test_early_ack_random(dut):
    """Random stream with trap enables, illegal operations and conversions,
    in segments that acknowledge after the report, early or in a random mix,
    with retire stops that keep trap reports waiting."""
    name = "test_early_ack_random"
    bench = await open_bench(dut, name, gap=0.1, ready=0.6, ack_delay=(0, 12), ack_mode="mix")
    rng = seeded(name)
    mix = StreamMix(dependent=0.4, reload=0.1, control_write=0.05, trap_enable=0.7,
                    illegal=0.01, convert=CONVERT_SHARE)
    stream = RandomStream(rng, mix)
    total = max(400, int(RANDOM_OPS * 0.15))
    sent = 0
    modes = []
    # The modes take turns from a random start, early in every other
    # segment, so that a short run has enough early acknowledges whatever
    # the stream draws.
    turn = rng.randrange(len(ACK_MODES))
    while sent < total:
        bench.trap.mode = ACK_MODES[turn % len(ACK_MODES)]
        turn += 1
        bench.trap.early_delay = rng.choice(((0, 0), (0, 3), (2, 12)))
        bench.trap.delay = rng.choice(((0, 0), (0, 6), (4, 20)))
        bench.issue.gap = rng.choice((0.0, 0.0, 0.1, 0.3))
        # An early acknowledge needs the trap report to wait, so segments
        # that acknowledge early keep retire ready low most of the time.
        if bench.trap.mode == "report":
            duty = rng.choice((0.2, 0.6, 1.0))
        else:
            duty = rng.choice((0.1, 0.2, 0.3))
        bench.retire.ready_probability = duty
        modes.append(bench.trap.mode)
        chunk = stream.take(min(150, total - sent))
        sent += len(chunk)
        bench.push(chunk)
        while len(bench.issue.queue) > 40:
            if rng.random() < 0.05:
                bench.retire.ready_probability = 0.0
                await bench.wait_cycles(rng.randint(20, 120))
                bench.retire.ready_probability = duty
            await bench.wait_cycles(10)
    await bench.finish()

    records = bench.trap_history
    early = [record for record in records if record.early]
    late = [record for record in records if record.acked is not None and not record.early]
    overlapped = sum(1 for record in early
                     if any(record.acked < cycle < record.reported for cycle in bench.accept_cycles))
    stacked = sum(1 for older, newer in zip(records, records[1:])
                  if older.reported is not None and newer.accepted < older.reported)
    bench.log.info(f"EARLY random modes={'/'.join(modes)} traps={len(records)} early={len(early)} "
                   f"late={len(late)} accepted_before_report={overlapped} stacked={stacked}")
    assert len(early) >= 10, f"only {len(early)} early acknowledges"
    assert len(late) >= 10, f"only {len(late)} acknowledges after the report"
    assert overlapped >= 3, f"only {overlapped} early acknowledges with work accepted before the report"
