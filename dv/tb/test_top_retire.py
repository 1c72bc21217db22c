# ============================================================================
# test_top_retire.py : retire backpressure, placeholders, traps and reset
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.agents import read
from rdq_tb.bench import RANDOM_OPS
from rdq_tb.encodings import NV, OF, RM, control_value
from rdq_tb.program import CONVERT_SHARE, RandomStream, StreamMix, write_control
from rdq_tb.retire import (CAPACITY, MEMORY, PATTERNS, RELEASES, REPORT_DEPTH, RESULTS, close,
                           constants, divide, due, head, held_store, mixed, open_retire_bench,
                           overflow, wait_stopped, wait_until)

# ----------------------------------------------------------------------------
# Patterns on a random stream
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_retire_patterns(dut):
    """Every built operation, loads, stores and divides included, under each
    retire_ready pattern in turn: random at three rates, long stalls broken
    by short bursts, and one-cycle pulses."""
    name = "test_retire_patterns"
    bench = await open_retire_bench(dut, name, gap=0.05)
    rng = seeded(name)
    mix = StreamMix(dependent=0.4, reload=0.1, control_write=0.01, memory_base=MEMORY,
                    memory_span=256, misaligned=0.0, convert=CONVERT_SHARE)
    stream = RandomStream(rng, mix)
    total = max(600, RANDOM_OPS // 10)
    segment = max(100, total // (2 * len(PATTERNS)))
    sent = 0
    while sent < total:
        mode, share = PATTERNS[(sent // segment) % len(PATTERNS)]
        bench.pattern.set(mode, share)
        chunk = stream.take(segment)
        sent += len(chunk)
        bench.push(chunk)
        while bench.issue.busy:
            await bench.wait_cycles(10)
    await close(bench, minimum_held=500)


# ----------------------------------------------------------------------------
# Full report queue
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_retire_full_queue(dut):
    """retire_ready held low until acceptance stops, so the report queue,
    the completion buffer and the issue queue are full and IS waits on a
    structural stall. Then it is released by pulses, by stalls, at random and
    at once, with more operations arriving while the queue drains."""
    name = "test_retire_full_queue"
    bench = await open_retire_bench(dut, name)
    rng = seeded(name)
    await bench.run(constants())
    for release in RELEASES:
        bench.pattern.set("low")
        bench.push(mixed(rng, CAPACITY + 30))
        taken = await wait_stopped(bench)
        bench.log.info(f"FULL release={release} accepted_while_low={taken} due={due(bench)}")
        bench.check(taken >= CAPACITY,
                    f"{release}: {taken} operations accepted with retire_ready low, the "
                    f"queues hold {CAPACITY}")
        bench.check(bench.stalled_since(16),
                    f"{release}: issue_ready low and obs_stall_struct high not seen while "
                    f"the queues are full")
        bench.pattern.set(release, 0.4)
        bench.push(mixed(rng, 60))
        await wait_until(bench, lambda: not bench.issue.busy and due(bench) == 0, 12000,
                         f"{release}: drain")
    await close(bench, minimum_held=4 * CAPACITY)


# ----------------------------------------------------------------------------
# Placeholders at the head
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_retire_divide_head(dut):
    """An early-committed divide or square root reaches the head of the report
    queue while it is still running, and younger reports pile up behind it
    with retire_ready low until issue backs up. Its report may only be
    offered after its result is forwarded, and the reports behind it keep
    their order under each retire_ready pattern."""
    name = "test_retire_divide_head"
    bench = await open_retire_bench(dut, name)
    rng = seeded(name)
    await bench.run(constants())
    rounds = 12
    reached = 0
    for round_index in range(rounds):
        release = RELEASES[round_index % len(RELEASES)]
        waits = bench.head_wait["divide"]
        bench.pattern.set("high")
        slow = divide(rng, note="divide at head", slow=True)
        bench.push(mixed(rng, rng.randint(0, 8), control_read=False) + [slow]
                   + mixed(rng, CAPACITY + 10, control_read=False))
        await wait_until(bench, lambda: head(bench) is slow, 400, "the divide at the head")
        bench.pattern.set("low")
        taken = await wait_stopped(bench)
        bench.check(bench.stalled_since(16),
                    f"round {round_index}: issue did not back up behind the divide")
        bench.pattern.set(release, 0.3)
        await wait_until(bench, lambda: not bench.issue.busy and due(bench) == 0, 12000,
                         f"round {round_index}: drain")
        waited = bench.head_wait["divide"] - waits
        reached += waited > 0
        bench.log.info(f"DIVIDE round={round_index} release={release} accepted_while_low={taken} "
                       f"head_wait={waited}")
    bench.check(reached >= rounds // 2,
                f"the divide waited at the head of the report queue in {reached} of {rounds} rounds")
    await close(bench, minimum_held=100)


# ----------------------------------------------------------------------------
# Traps
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_retire_across_trap(dut):
    """An overflow trap behind a full report queue, with an early-committed
    divide still running ahead of it and younger operations that must be
    discarded. The divide is reported before the trap, the trap report is
    the last before the acknowledge, and the acknowledge comes before or
    after the trap report leaves."""
    name = "test_retire_across_trap"
    bench = await open_retire_bench(dut, name, ack_delay=(0, 20), ack_mode="mix")
    rng = seeded(name)
    enables = control_value(OF | NV, 0, RM.RNE)
    await bench.run(constants() + [write_control(enables)])
    traps = bench.scoreboard.traps
    rounds = 12
    for round_index in range(rounds):
        release = RELEASES[round_index % len(RELEASES)]
        bench.pattern.set("low")
        older = mixed(rng, rng.randint(0, REPORT_DEPTH + 4))
        older.insert(rng.randint(0, len(older)), divide(rng, note="divide before trap"))
        younger = mixed(rng, rng.randint(1, 30))
        younger.insert(rng.randint(0, len(younger)), divide(rng, note="divide after trap"))
        younger.insert(rng.randint(0, len(younger)), held_store(rng, note="store after trap"))
        bench.push(older + [overflow(rng.choice(RESULTS), note="trap")] + younger)
        await bench.wait_cycles(rng.randint(20, 120))
        bench.pattern.set(release, 0.4)
        await bench.drain(settle=8)
        await bench.run([write_control(enables)], settle=4)
    bench.check(bench.scoreboard.traps - traps == rounds,
                f"{bench.scoreboard.traps - traps} trap reports for {rounds} trapping operations")

    # Trap enables in a random stream under every pattern
    mix = StreamMix(dependent=0.4, reload=0.1, control_write=0.04, trap_enable=0.6,
                    illegal=0.01, memory_base=MEMORY, memory_span=256, convert=CONVERT_SHARE)
    stream = RandomStream(rng, mix)
    total = max(400, RANDOM_OPS // 20)
    sent = 0
    while sent < total:
        mode, share = PATTERNS[rng.randrange(len(PATTERNS))]
        bench.pattern.set(mode, share)
        chunk = stream.take(100)
        sent += len(chunk)
        bench.push(chunk)
        while bench.issue.busy:
            await bench.wait_cycles(10)
    await close(bench, minimum_held=200)


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_retire_across_reset(dut):
    """Reset with reports held in a full queue, with a store placeholder at
    the head, with an early-committed divide running, and in a cycle in which
    a report is offered with retire_ready high. No report from before the
    reset may arrive after it, and the reports after it start afresh."""
    name = "test_retire_across_reset"
    bench = await open_retire_bench(dut, name)
    rng = seeded(name)
    cases = ("full", "store", "divide", "offered") * 3
    for case in cases:
        await bench.run(constants())
        bench.l1.ready_forced = None
        if case == "full":
            bench.pattern.set("low")
            bench.push(mixed(rng, CAPACITY + 10))
            await wait_stopped(bench)
        elif case == "store":
            bench.pattern.set("random", 0.5)
            bench.l1.ready_forced = 0
            bench.push([held_store(rng)] + mixed(rng, rng.randint(10, CAPACITY)))
            await bench.wait_cycles(rng.randint(20, 150))
        elif case == "divide":
            bench.pattern.set("pulse")
            bench.push(mixed(rng, rng.randint(0, 20)) + [divide(rng)] + mixed(rng, 40))
            await bench.wait_cycles(rng.randint(15, 60))
        else:
            bench.pattern.set("low")
            bench.push(mixed(rng, 20))
            await wait_until(bench, lambda: read(dut.retire_valid) == 1, 200, "an offered report")
            await bench.wait_cycles(rng.randint(0, 3))
            bench.pattern.set("high")
        bench.issue.queue.clear()
        due_before = due(bench)
        await bench.reset(rng.randint(2, 5))
        bench.l1.ready_forced = None
        bench.log.info(f"RESET case={case} reports_due_at_reset={due_before}")
        bench.pattern.set(rng.choice(("random", "pulse", "high")), 0.5)
        await bench.run(mixed(rng, 30))
    bench.check(bench.lost > 0, "no report was lost at a reset")
    await close(bench, minimum_held=100)
