# ============================================================================
# test_top_retire_store.py : store report placeholders under L1 backpressure
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.retire import (CAPACITY, RELEASES, close, constants, due, held_store, mixed,
                           open_retire_bench, wait_stopped, wait_until)


async def hold_store(bench, rng, behind, hold):
    """One store with behind operations after it while the L1 holds
    mreq_ready low for hold cycles after the store's request is offered.
    Return the number of reports that left while it waited."""
    bench.l1.ready_forced = 0
    offered = len(bench.seen[-1])
    bench.push([held_store(rng, note="held store")] + mixed(rng, behind))
    await wait_until(bench, lambda: bench.l1.offered is not None, 200, "the store request")
    await bench.wait_cycles(hold)
    early = len(bench.seen[-1]) - offered
    bench.l1.ready_forced = None
    await wait_until(bench, lambda: not bench.issue.busy and due(bench) == 0, 4000, "drain")
    return early


# ----------------------------------------------------------------------------
# Wait lengths
# ----------------------------------------------------------------------------
# The L1 may hold mreq_ready low for any number of cycles. These cases take
# the wait apart from the queue depth behind the store.
@cocotb.test()
async def test_store_wait_long(dut):
    """A store with ten operations behind it waits 40, 120, 250 and 350
    cycles for mreq_ready, with retire_ready high."""
    name = "test_store_wait_long"
    bench = await open_retire_bench(dut, name, l1_ready=1.0)
    rng = seeded(name)
    await bench.run(constants())
    for hold in (40, 120, 250, 350):
        early = await hold_store(bench, rng, 10, hold)
        bench.log.info(f"STORE wait={hold} behind=10 reports_while_waiting={early}")
        bench.check(early == 0, f"{early} reports left while the store waited {hold} cycles")
    await close(bench)


@cocotb.test()
async def test_store_wait_queue_depth(dut):
    """A store that waits 40 cycles for mreq_ready with 30, 62, 63, 64 and 100
    operations behind it, so that the report queue fills behind the store
    and issue backs up."""
    name = "test_store_wait_queue_depth"
    bench = await open_retire_bench(dut, name, l1_ready=1.0)
    rng = seeded(name)
    await bench.run(constants())
    for behind in (30, 62, 63, 64, 100):
        early = await hold_store(bench, rng, behind, 40 + behind)
        bench.log.info(f"STORE wait={40 + behind} behind={behind} reports_while_waiting={early}")
        bench.check(early == 0, f"{early} reports left while the store waited")
    await close(bench)


# ----------------------------------------------------------------------------
# Placeholder at the head of a full queue
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_retire_store_head(dut):
    """A store at the head of the report queue waits for the L1, which holds
    mreq_ready low, while younger reports fill the queue behind it and issue
    backs up. Nothing may be offered until the store is accepted, and the
    reports then leave in order under each retire_ready pattern."""
    name = "test_retire_store_head"
    bench = await open_retire_bench(dut, name, l1_ready=1.0)
    rng = seeded(name)
    await bench.run(constants())
    for release in RELEASES + ("random",):
        bench.pattern.set(release, 0.5)
        bench.l1.ready_forced = 0
        offered = len(bench.seen[-1])
        bench.push([held_store(rng, note="held store")] + mixed(rng, CAPACITY + 20))
        taken = await wait_stopped(bench, quiet=40)
        bench.log.info(f"STORE release={release} accepted_behind_store={taken}")
        bench.check(len(bench.seen[-1]) == offered,
                    f"{release}: {len(bench.seen[-1]) - offered} reports left while the store "
                    f"waited for mreq_ready")
        bench.check(taken >= CAPACITY,
                    f"{release}: {taken} operations accepted behind a waiting store, the "
                    f"queues hold {CAPACITY}")
        bench.check(bench.stalled_since(16),
                    f"{release}: issue did not back up behind the waiting store")
        await bench.wait_cycles(rng.randint(0, 100))
        bench.l1.ready_forced = None
        await wait_until(bench, lambda: not bench.issue.busy and due(bench) == 0, 12000,
                         f"{release}: drain")

    # Stores spread through the stream with a slow L1
    bench.l1.ready_probability = 0.15
    bench.l1.delay = (1, 40)
    program = []
    for _ in range(12):
        program += [held_store(rng)] + mixed(rng, rng.randint(0, 12))
    bench.pattern.set("pulse")
    bench.push(program)
    await wait_until(bench, lambda: not bench.issue.busy and due(bench) == 0, 12000, "drain")
    bench.check(bench.head_wait["store"] > 0, "no cycle with a store placeholder at the head")
    await close(bench, minimum_held=50)
