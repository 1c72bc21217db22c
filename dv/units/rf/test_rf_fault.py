# =============================================================================
# test_rf_fault.py : injected parity faults in registers and stores
# =============================================================================
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rdq_model.seeding import seeded
from rf_bench import SQ_DEPTH, Bench, Op, parity, read, size_mask

BASE = 0x0000_7700_0000_4000
HOLD_CYCLES = 200
FIRST_FLIP = 40
SECOND_FLIP = 120
# The first offer cycle after the hold, in which the L1 accepts
ACCEPT_FLIP = HOLD_CYCLES + 1


async def new_bench(dut, name, **knobs):
    bench = Bench(dut, seeded(name, dut._log), dut._log)
    for key, value in knobs.items():
        setattr(bench, key, value)
    await bench.start()
    return bench


def flip(handle, bit):
    value = read(handle)
    assert value is not None, f"{handle._path} is unknown"
    handle.value = value ^ (1 << bit)


def entry_of(dut, store):
    """Store queue entry that holds a committed store, found by its data."""
    for index in range(SQ_DEPTH):
        entry = dut.u_mem.u_sq.gen_entry[index]
        if read(entry.valid_q) == 1 and read(entry.done_q) == 1 and \
                read(entry.data_q) == store.data:
            return entry
    raise AssertionError(f"store seq {store.seq} is in no committed entry")


def store_offered(dut):
    return read(dut.mreq_valid) == 1 and read(dut.mreq_write) == 1


# -----------------------------------------------------------------------------
# Check before offer
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_drop_bad_parity(dut):
    """A store committed with a parity bit inverted inside its size is never
    offered. It leaves with rf_st_accept and rf_st_error in one cycle, and the
    issue model traps in that cycle. A parity bit inverted above the size is
    not part of the store and the store is sent."""
    bench = await new_bench(dut, "test_drop_bad_parity", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=1.0)
    rng = bench.rng
    dropped = []
    kept = []
    for size, words in ((0, 1), (1, 2), (2, 4)):
        for word in range(4):
            store = Op("st", BASE + 16 * len(dropped + kept), size, rng.getrandbits(128),
                       latency=2, par_flip=1 << word)
            (dropped if word < words else kept).append(store)
            bench.program.append(store)
            await bench.drain(400)
    if any(store.left_bad < 0 or store.accepted != store.left_bad for store in dropped):
        bench.error("a store with bad parity did not leave as dropped")
    if any(store.left_bad >= 0 or store.accepted < 0 for store in kept):
        bench.error("a store with bad parity above its size was not sent")
    if bench.stores_dropped != len(dropped) or bench.flushes != len(dropped):
        bench.error(f"{bench.stores_dropped} drops and {bench.flushes} traps, "
                    f"expected {len(dropped)}")
    bench.memory_matches()
    bench.check("test_drop_bad_parity")


@cocotb.test()
async def test_drop_waits_for_offered(dut):
    """A failing store behind an offered one is dropped in the cycle after
    the offered store is accepted, and no load is offered in between."""
    bench = await new_bench(dut, "test_drop_waits_for_offered", issue_probability=1.0,
                            commit_probability=1.0)
    rng = bench.rng
    bench.ready_override = 0
    older = Op("st", BASE, 2, rng.getrandbits(128), latency=1)
    bad = Op("st", BASE + 0x40, 1, rng.getrandbits(128), latency=1, par_flip=0x2)
    bench.program.extend([older, bad])
    await bench.run_until(lambda: len(bench.committed_stores) == 2, 100, "both committed")
    await bench.run(10)
    if bad.left_bad >= 0:
        bench.error("failing store dropped while an older store was offered")
    bench.ready_override = 1
    await bench.run_until(lambda: bad.left_bad >= 0, 20, "drop")
    if bad.left_bad != older.accepted + 1:
        bench.error(f"drop in cycle {bad.left_bad}, older store accepted in {older.accepted}")
    bench.ready_override = None
    await bench.drain(400)
    bench.memory_matches()
    bench.check("test_drop_waits_for_offered")


@cocotb.test()
async def test_drop_fault_in_queue(dut):
    """A store that commits with good parity and takes a fault in its queue
    entry while it waits is dropped. The fault is put into the data of one
    store and into the parity of the next."""
    bench = await new_bench(dut, "test_drop_fault_in_queue", issue_probability=1.0,
                            commit_probability=1.0)
    rng = bench.rng
    bench.ready_override = 0
    older = Op("st", BASE, 2, rng.getrandbits(128), latency=1)
    hit_data = Op("st", BASE + 0x20, 2, rng.getrandbits(128), latency=1)
    hit_par = Op("st", BASE + 0x40, 1, rng.getrandbits(128), latency=1)
    after = Op("st", BASE + 0x60, 0, rng.getrandbits(128), latency=1)
    bench.program.extend([older, hit_data, hit_par, after])
    await bench.run_until(lambda: len(bench.committed_stores) == 4, 100, "stores committed")
    await bench.run(2)

    def inject():
        flip(entry_of(dut, hit_data).data_q, 77)
        flip(entry_of(dut, hit_par).par_q, 1)
        hit_data.corrupt = True
        hit_par.corrupt = True
        return True

    bench.hooks.append(inject)
    await bench.run(10)
    bench.ready_override = 1
    bench.flush_on_store_error = False
    await bench.drain(400)
    if hit_data.left_bad < 0 or hit_par.left_bad < 0:
        bench.error("a store with a fault in its entry was not dropped")
    if older.accepted < 0 or after.accepted < 0 or after.left_bad >= 0:
        bench.error("a good store was not sent")
    bench.memory_matches()
    bench.check("test_drop_fault_in_queue")


@cocotb.test()
async def test_drop_releases_load(dut):
    """A load that waits for a dropped store is released as it would be by
    the store's acceptance, and reads the L1 without the store's bytes. The
    issue model takes no trap here, so the load stays live."""
    bench = await new_bench(dut, "test_drop_releases_load", ready_probability=1.0,
                            issue_probability=1.0, commit_probability=1.0, delay=(0, 0))
    bench.flush_on_store_error = False
    rng = bench.rng
    gaps = {}
    for case in ("sent", "dropped"):
        flip_mask = 0x8 if case == "dropped" else 0
        store = Op("st", BASE + 0x100, 2, rng.getrandbits(128), latency=6, par_flip=flip_mask)
        load = Op("ld", BASE + 0x108, 0)
        bench.program.extend([store, load])
        await bench.drain(400)
        if load.seen < 0 or store.accepted < 0:
            bench.error(f"{case}: load or store did not complete")
            continue
        gaps[case] = load.seen - store.accepted
        if case == "dropped" and store.left_bad < 0:
            bench.error("store was not dropped")
    if gaps.get("sent") != gaps.get("dropped"):
        bench.error(f"load offered {gaps} cycles after the store left")
    dut._log.info(f"test_drop_releases_load: load offered {gaps} cycles after the store left")
    bench.memory_matches()
    bench.check("test_drop_releases_load")


# -----------------------------------------------------------------------------
# Offered store held by the L1
# -----------------------------------------------------------------------------
def copy_handles(dut, store):
    """Data and parity flops of the two copies of the offered store."""
    entry = entry_of(dut, store)
    return {
        "request": (dut.u_mem.mreq_wdata, dut.u_mem.mreq_wpar),
        "queue": (entry.data_q, entry.par_q),
    }


async def held_store(dut, name, size, flips, lost):
    """A store of the given size is offered and held for HOLD_CYCLES by the
    L1, which accepts it in the next cycle. Each flip is (offer cycle, copy,
    'data' or 'parity', word, bit). The bench checks in every cycle that the
    offered request does not change, unless both copies of one word are
    lost, and that rf_st_error is high exactly in the cycle of the last flip
    when that flip loses a word. The store still leaves at acceptance."""
    bench = await new_bench(dut, name, issue_probability=1.0, commit_probability=1.0)
    store = Op("st", BASE + 0x200, size, bench.rng.getrandbits(128), latency=1)
    bench.ready_override = 0
    bench.program.append(store)
    await bench.run_until(lambda: store_offered(dut), 100, "store offered")
    start = bench.now
    handles = copy_handles(dut, store)
    pending = sorted(flips)
    lost_cycle = []

    def inject():
        offer_cycle = bench.now - start + 1
        while pending and pending[0][0] == offer_cycle:
            _, copy, part, word, bit = pending.pop(0)
            data, par = handles[copy]
            if part == "data":
                flip(data, 32 * word + bit)
            else:
                flip(par, word)
            if lost and not pending:
                store.lost = True
                lost_cycle.append(bench.now)
        return not pending

    bench.hooks.append(inject)
    await bench.run_until(lambda: bench.now - start + 1 >= HOLD_CYCLES, HOLD_CYCLES + 5, "hold")
    if store.accepted >= 0 or not store_offered(dut):
        bench.error("store left the port while held")
    bench.ready_override = 1
    await bench.drain(400)
    if store.accepted < 0:
        bench.error("held store was not accepted")
    if lost != (store.left_bad >= 0):
        bench.error(f"left with lost data {store.left_bad >= 0}, expected {lost}")
    if lost and store.left_bad != store.accepted:
        bench.error(f"lost store left in cycle {store.left_bad}, accepted in {store.accepted}")
    if lost and (not lost_cycle or store.lost_at != lost_cycle[0]):
        bench.error(f"error for the lost store in cycle {store.lost_at}, "
                    f"both copies bad from cycle {lost_cycle}")
    if lost and (bench.flushes != 1 or bench.last_flush != store.lost_at):
        bench.error(f"{bench.flushes} traps, last in cycle {bench.last_flush}, expected one "
                    f"in cycle {store.lost_at}")
    if not lost and bench.flushes:
        bench.error(f"{bench.flushes} traps with no word lost")
    bench.memory_matches()
    bench.check(name)
    return store


@cocotb.test()
async def test_held_flip_request_data(dut):
    """decimal128 store held 200 cycles, a bit of the request register's
    data flips in the 40th. The L1 still gets the good data."""
    await held_store(dut, "test_held_flip_request_data", 2,
                     [(FIRST_FLIP, "request", "data", 2, 13)], lost=False)


@cocotb.test()
async def test_held_flip_queue_data(dut):
    """The same with the flip in the store queue copy."""
    await held_store(dut, "test_held_flip_queue_data", 2,
                     [(FIRST_FLIP, "queue", "data", 1, 30)], lost=False)


@cocotb.test()
async def test_held_flip_parity(dut):
    """A parity bit flips in the request register, and later one in the
    store queue copy of another word."""
    await held_store(dut, "test_held_flip_parity", 2,
                     [(FIRST_FLIP, "request", "parity", 3, 0),
                      (SECOND_FLIP, "queue", "parity", 0, 0)], lost=False)


@cocotb.test()
async def test_held_flip_request_then_queue(dut):
    """Request register word 1 flips, then the store queue copy of word 2."""
    await held_store(dut, "test_held_flip_request_then_queue", 2,
                     [(FIRST_FLIP, "request", "data", 1, 5),
                      (SECOND_FLIP, "queue", "data", 2, 17)], lost=False)


@cocotb.test()
async def test_held_flip_queue_then_request(dut):
    """Store queue word 3 flips, then request register word 0."""
    await held_store(dut, "test_held_flip_queue_then_request", 2,
                     [(FIRST_FLIP, "queue", "data", 3, 31),
                      (SECOND_FLIP, "request", "data", 0, 0)], lost=False)


@cocotb.test()
async def test_held_flip_masked_word(dut):
    """A 4-byte store, and a bit of request word 2, above the size, flips.
    The word still leaves as 0."""
    await held_store(dut, "test_held_flip_masked_word", 0,
                     [(FIRST_FLIP, "request", "data", 2, 9)], lost=False)


@cocotb.test()
async def test_held_lost_request_first(dut):
    """Word 3 flips in the request register and later in the store queue
    copy. rf_st_error is high in the cycle of the second flip, and the store
    still leaves at acceptance, 80 cycles later."""
    await held_store(dut, "test_held_lost_request_first", 2,
                     [(FIRST_FLIP, "request", "data", 3, 4),
                      (SECOND_FLIP, "queue", "data", 3, 21)], lost=True)


@cocotb.test()
async def test_held_lost_queue_first(dut):
    """Word 0 flips in the store queue copy and later in the request
    register."""
    await held_store(dut, "test_held_lost_queue_first", 1,
                     [(FIRST_FLIP, "queue", "data", 0, 8),
                      (SECOND_FLIP, "request", "data", 0, 8)], lost=True)


@cocotb.test()
async def test_held_lost_at_accept(dut):
    """Word 1 flips in the request register while held, and its store queue
    copy flips in the cycle the L1 accepts the store. rf_st_error comes with
    rf_st_accept in that cycle."""
    store = await held_store(dut, "test_held_lost_at_accept", 2,
                             [(FIRST_FLIP, "request", "data", 1, 11),
                              (ACCEPT_FLIP, "queue", "data", 1, 3)], lost=True)
    assert store.lost_at == store.accepted, \
        f"word lost in cycle {store.lost_at}, store accepted in {store.accepted}"


@cocotb.test()
async def test_held_lost_both_at_accept(dut):
    """Parity of word 2 flips in both copies in the cycle the L1 accepts
    the store."""
    store = await held_store(dut, "test_held_lost_both_at_accept", 2,
                             [(ACCEPT_FLIP, "request", "parity", 2, 0),
                              (ACCEPT_FLIP, "queue", "parity", 2, 0)], lost=True)
    assert store.lost_at == store.accepted, \
        f"word lost in cycle {store.lost_at}, store accepted in {store.accepted}"


# -----------------------------------------------------------------------------
# Register flops
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_register_fault_kept(dut):
    """A register keeps the parity it was written with. A flip in its value or
    in its parity shows at the read ports as a word whose parity fails, and
    inverted write parity stays inverted."""
    bench = await new_bench(dut, "test_register_fault_kept")
    rng = bench.rng
    errors = []
    values = {register: rng.getrandbits(128) for register in (3, 12, 21)}
    await FallingEdge(dut.clk)
    dut.rf_wen0.value = 1
    dut.rf_waddr0.value = 3
    dut.rf_wdata0.value = values[3]
    dut.rf_wpar0.value = parity(values[3])
    dut.rf_wen1.value = 1
    dut.rf_waddr1.value = 12
    dut.rf_wdata1.value = values[12]
    dut.rf_wpar1.value = parity(values[12]) ^ 0xF
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rf_waddr0.value = 21
    dut.rf_wdata0.value = values[21]
    dut.rf_wpar0.value = parity(values[21])
    dut.rf_wen1.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rf_wen0.value = 0
    flip(dut.gen_reg[3].value_q, 70)
    flip(dut.gen_reg[21].par_q, 3)
    await FallingEdge(dut.clk)
    expect = {3: 0x4, 12: 0xF, 21: 0x8}
    for register, failing in expect.items():
        for port in (0, 1, 2):
            getattr(dut, f"rf_raddr{port}").value = register
        await ReadOnly()
        for port in (0, 1, 2):
            data = read(getattr(dut, f"rf_rdata{port}"))
            par = read(getattr(dut, f"rf_rpar{port}"))
            if parity(data) ^ par != failing:
                errors.append(f"r{register} port {port}: failing words "
                              f"{parity(data) ^ par:#x}, expected {failing:#x}")
        await FallingEdge(dut.clk)
    bench.check("test_register_fault_kept")
    assert not errors, f"{len(errors)} errors, first: {errors[:3]}"


@cocotb.test()
async def test_load_response_fault(dut):
    """A flip in the registered load response after it is written leaves
    its parity as formed, so the word fails its check downstream."""
    bench = await new_bench(dut, "test_load_response_fault", ready_probability=1.0,
                            issue_probability=1.0, delay=(0, 0))
    load = Op("ld", BASE + 0x300, 2)
    bench.program.append(load)
    await bench.drain(200)
    await FallingEdge(dut.clk)
    data = read(dut.ldq_wb_data)
    par = read(dut.ldq_wb_par)
    expected = load.expected & size_mask(2)
    assert (data, par) == (expected, parity(expected)), \
        f"held response {data:#x}/{par:#x}, load returned {expected:#x}"
    flip(dut.u_mem.u_lq.ldq_wb_data, 100)
    await ReadOnly()
    failing = parity(read(dut.ldq_wb_data)) ^ read(dut.ldq_wb_par)
    assert failing == 0x8, f"failing words {failing:#x} after a flip in word 3"
    bench.check("test_load_response_fault")
