# =============================================================================
# test_rf_directed.py : overlap, full queue, trap and reset cases
# =============================================================================
import cocotb

from rdq_model.seeding import seeded
from rf_bench import SIZE_BYTES, Bench, Op, overlaps, read

BASE = 0x0000_5A00_0000_1000
WINDOW = 32


def placements():
    for size in SIZE_BYTES:
        for offset in range(0, WINDOW, SIZE_BYTES[size]):
            yield BASE + offset, size


async def new_bench(dut, name, **knobs):
    bench = Bench(dut, seeded(name, dut._log), dut._log)
    for key, value in knobs.items():
        setattr(bench, key, value)
    await bench.start()
    return bench


# -----------------------------------------------------------------------------
# Overlap on byte ranges
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mem_overlap(dut):
    """Every store placement against every load placement in a 32-byte window.
    An overlapping load waits for the store and returns its bytes, and a
    disjoint load is sent while the store still waits for commit."""
    bench = await new_bench(dut, "test_mem_overlap", ready_probability=1.0, delay=(0, 4),
                            issue_probability=1.0, commit_probability=1.0)
    rng = bench.rng
    early = 0
    for store_addr, store_size in placements():
        for load_addr, load_size in placements():
            store = Op("st", store_addr, store_size, rng.getrandbits(128), latency=12)
            older = Op("ld", load_addr, load_size)
            load = Op("ld", load_addr, load_size)
            bench.program.extend([older, store, load])
            await bench.drain(400)
            overlap = overlaps(store_addr, store_size, load_addr, load_size)
            if overlap and load.seen <= store.accepted:
                bench.error(f"load {load_addr:#x}/{load_size} seen in cycle {load.seen} before "
                            f"store {store_addr:#x}/{store_size} accepted in {store.accepted}")
            if not overlap:
                if load.seen < 0 or load.seen >= store.issued + store.latency:
                    bench.error(f"disjoint load {load_addr:#x}/{load_size} waited for store "
                                f"{store_addr:#x}/{store_size}")
                early += 1
            if older.seen < 0 or older.seen >= store.issued + store.latency:
                bench.error(f"older load {load_addr:#x}/{load_size} waited for a younger store")
    dut._log.info(f"test_mem_overlap: {early} disjoint pairs sent early")
    bench.memory_matches()
    bench.check("test_mem_overlap")


@cocotb.test()
async def test_mem_overlap_chain(dut):
    """Stores of all sizes to one block, then loads of all sizes, with slow
    ready and long delays, so the youngest older store decides every byte."""
    bench = await new_bench(dut, "test_mem_overlap_chain", ready_probability=0.4,
                            issue_probability=1.0)
    rng = bench.rng
    for _ in range(60):
        ops = []
        for _ in range(rng.randint(2, 6)):
            addr, size = rng.choice(list(placements()))
            kind = rng.choice(("st", "ld", "ld"))
            ops.append(Op(kind, addr, size, rng.getrandbits(128), latency=rng.randint(1, 20)))
        bench.program.extend(ops)
        await bench.drain(2000)
    bench.memory_matches()
    bench.check("test_mem_overlap_chain")


# -----------------------------------------------------------------------------
# Full load queue
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_lq_full(dut):
    """Eight loads outstanding at the L1 and the ninth refused until one answers."""
    bench = await new_bench(dut, "test_lq_full", ready_probability=1.0, issue_probability=1.0)
    bench.respond = False
    loads = [Op("ld", BASE + 16 * index, 2) for index in range(9)]
    bench.program.extend(loads)
    await bench.run_until(lambda: len(bench.outstanding) == 8, 100, "eight loads outstanding")
    await bench.run(20)
    if read(dut.rf_lq_full) != 1:
        bench.error("rf_lq_full low with eight loads outstanding")
    if loads[8].issued >= 0:
        bench.error("ninth load allocated while eight were outstanding")
    if read(dut.mreq_valid) != 0:
        bench.error("request offered with no load waiting")
    bench.delay = (0, 0)
    bench.respond = True
    await bench.drain(400)
    if loads[8].tag not in range(8) or loads[8].done < 0:
        bench.error("ninth load did not complete")
    first_answer = min(load.done for load in loads[:8])
    if loads[8].issued < first_answer:
        bench.error("ninth load allocated before an entry was freed")
    bench.check("test_lq_full")


@cocotb.test()
async def test_request_throughput(dut):
    """With ready high, eight loads and then eight committed stores leave on
    consecutive cycles."""
    bench = await new_bench(dut, "test_request_throughput", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=1.0, delay=(20, 20))
    loads = [Op("ld", BASE + 16 * index, 2) for index in range(8)]
    bench.program.extend(loads)
    await bench.drain(400)
    seen = sorted(load.seen for load in loads)
    if seen != list(range(seen[0], seen[0] + 8)):
        bench.error(f"loads offered in cycles {seen}, not back to back")

    bench.ready_override = 0
    stores = [Op("st", BASE + 16 * index, 2, bench.rng.getrandbits(128), latency=1)
              for index in range(8)]
    bench.program.extend(stores)
    await bench.run_until(lambda: len(bench.committed_stores) == 8, 200, "stores committed")
    bench.ready_override = 1
    await bench.drain(400)
    accepted = [store.accepted for store in stores]
    if accepted != list(range(accepted[0], accepted[0] + 8)):
        bench.error(f"stores accepted in cycles {accepted}, not back to back")
    bench.memory_matches()
    bench.check("test_request_throughput")


# -----------------------------------------------------------------------------
# Traps
# -----------------------------------------------------------------------------
async def flush_case(dut, bench, answer):
    """A load behind a trapping operation is accepted, and its response is
    given before the trap, in the trap cycle or after it."""
    trap = Op("alu", latency=30, trap=True)
    load = Op("ld", BASE + 0x40, 1)
    bench.respond = False
    bench.program.extend([trap, load])
    await bench.run_until(lambda: load.accepted >= 0, 100, "load accepted")
    trap_cycle = trap.issued + trap.latency
    if answer == "before":
        bench.respond = True
        await bench.run_until(lambda: load.done >= 0, 100, "load written back")
    elif answer == "same":
        await bench.run_until(lambda: bench.now == trap_cycle - 1, 100, "cycle before trap")
        bench.commit_probability = 1.0
        bench.respond = True
        await bench.cycle()
        if bench.flushes != 1 or load.done >= 0:
            bench.error(f"response not in the trap cycle: flushes {bench.flushes}")
    else:
        await bench.run_until(lambda: bench.flushes == 1, 100, "trap")
        await bench.run(10)
        bench.respond = True
    await bench.drain(200)
    if bench.flushes != 1 or not load.discarded:
        bench.error("trap did not discard the load")

    # Every tag is used again after the trap
    reuse = [Op("ld", BASE + 16 * index, 2) for index in range(8)]
    bench.delay = (0, 10)
    bench.program.extend(reuse)
    await bench.drain(400)
    if load.tag not in [op.tag for op in reuse]:
        bench.error(f"tag {load.tag} of the discarded load was not used again")


@cocotb.test()
async def test_flush_response_before(dut):
    """Response before the trap: written back, then discarded by the trap."""
    bench = await new_bench(dut, "test_flush_response_before", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=1.0, delay=(0, 0))
    await flush_case(dut, bench, "before")
    bench.check("test_flush_response_before")


@cocotb.test()
async def test_flush_response_same_cycle(dut):
    """Response in the trap cycle: nothing is written back."""
    bench = await new_bench(dut, "test_flush_response_same_cycle", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=0.0, delay=(0, 0))
    await flush_case(dut, bench, "same")
    bench.check("test_flush_response_same_cycle")


@cocotb.test()
async def test_flush_response_after(dut):
    """Response after the trap: nothing is written back and the tag is freed."""
    bench = await new_bench(dut, "test_flush_response_after", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=1.0, delay=(0, 0))
    await flush_case(dut, bench, "after")
    if bench.discarded_responses != 1:
        bench.error(f"{bench.discarded_responses} discarded responses, expected 1")
    bench.check("test_flush_response_after")


@cocotb.test()
async def test_flush_keeps_committed_stores(dut):
    """Committed stores stay across a trap and are sent in order. Younger
    stores and a waiting load are dropped."""
    bench = await new_bench(dut, "test_flush_keeps_committed_stores", issue_probability=1.0,
                            commit_probability=1.0)
    rng = bench.rng
    bench.ready_override = 0
    committed = [Op("st", BASE + 8 * index, 1, rng.getrandbits(128), latency=1)
                 for index in range(4)]
    trap = Op("alu", latency=10, trap=True)
    younger = [Op("st", BASE + 8 * index, 1, rng.getrandbits(128), latency=1)
               for index in range(4, 7)]
    waiting = Op("ld", BASE, 1)
    bench.program.extend(committed + [trap] + younger + [waiting])
    await bench.run_until(lambda: bench.flushes == 1, 200, "trap")
    if len(bench.committed_stores) != 4:
        bench.error(f"{len(bench.committed_stores)} committed stores waiting at the trap")
    await bench.run(5)
    bench.ready_override = None
    bench.ready_probability = 0.5
    await bench.drain(400)
    if [store.accepted >= 0 for store in committed] != [True] * 4:
        bench.error("a committed store was lost at the trap")
    if any(store.accepted >= 0 for store in younger) or waiting.seen >= 0:
        bench.error("a discarded store or load was sent")
    bench.memory_matches()

    # The queues work normally after the trap
    follow = [Op("ld", BASE + 8 * index, 1) for index in range(7)]
    bench.program.extend(follow)
    await bench.drain(400)
    bench.check("test_flush_keeps_committed_stores")


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_under_loads(dut):
    """Reset with eight loads outstanding. New loads take the same tags, and
    the old responses, given in reset and before the new requests are
    accepted, are ignored."""
    bench = await new_bench(dut, "test_reset_under_loads", ready_probability=1.0,
                            issue_probability=1.0)
    bench.respond = False
    old = [Op("ld", BASE + 16 * index, 2) for index in range(8)]
    bench.program.extend(old)
    await bench.run_until(lambda: len(bench.outstanding) == 8, 100, "eight loads outstanding")
    stale = len(bench.pending)
    await bench.reset(3, keep_stale=True)
    bench.ready_override = 0
    fresh = [Op("ld", BASE + 0x100 + 16 * index, 2) for index in range(8)]
    bench.program.extend(fresh)
    await bench.run_until(lambda: not bench.stale, 200, "stale responses delivered")
    await bench.run(5)
    bench.ready_override = None
    bench.respond = True
    await bench.drain(400)
    reused = sorted(op.tag for op in fresh)
    if reused != list(range(8)):
        bench.error(f"new loads took tags {reused}")
    if bench.stray_responses != stale:
        bench.error(f"{bench.stray_responses} stale responses given, {stale} expected")
    if any(op.done < 0 for op in fresh):
        bench.error("a new load did not complete")
    bench.check("test_reset_under_loads")


@cocotb.test()
async def test_reset_first_cycle(dut):
    """mreq_valid is low in reset and in the first cycle after it, and a load
    and a store allocated in that first cycle complete."""
    bench = await new_bench(dut, "test_reset_first_cycle", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=1.0)
    bench.program.extend([Op("st", BASE, 2, bench.rng.getrandbits(128), latency=1),
                          Op("ld", BASE + 4, 0)])
    await bench.drain(200)

    # Reset with a request offered and stores queued
    bench.ready_override = 0
    bench.program.extend([Op("st", BASE + 32, 1, bench.rng.getrandbits(128), latency=1),
                          Op("ld", BASE + 64, 2)])
    await bench.run_until(lambda: read(dut.mreq_valid) == 1, 50, "request offered")
    await bench.run(3)
    await bench.reset(2)
    release = bench.now
    bench.ready_override = None
    first = Op("ld", BASE + 8, 1)
    store = Op("st", BASE + 8, 1, bench.rng.getrandbits(128), latency=2)
    again = Op("ld", BASE + 8, 1)
    bench.program.extend([first, store, again])
    await bench.cycle()
    if read(dut.mreq_valid) != 0:
        bench.error("mreq_valid high in the first cycle after reset")
    if first.issued != release + 1:
        bench.error(f"load allocated in cycle {first.issued}, first cycle is {release + 1}")
    await bench.drain(200)
    if first.done < 0 or again.done < 0 or store.accepted < 0:
        bench.error("accesses after reset did not complete")
    bench.memory_matches()
    bench.check("test_reset_first_cycle")
