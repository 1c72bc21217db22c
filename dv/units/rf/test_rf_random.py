# =============================================================================
# test_rf_random.py : random load and store streams against the L1 model
# =============================================================================
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rdq_model.seeding import seeded
from rf_bench import Bench, Stream

STREAM_OPS = 3000


async def random_run(dut, name, ops, **knobs):
    rng = seeded(name, dut._log)
    bench = Bench(dut, rng, dut._log)
    stream_knobs = {key: knobs.pop(key) for key in list(knobs) if key in ("window", "far", "trap")}
    for key, value in knobs.items():
        setattr(bench, key, value)
    await bench.start()
    stream = Stream(rng, **stream_knobs)
    count = [0]

    def limited():
        count[0] += 1
        if count[0] >= ops:
            bench.generator = None
        return stream()

    bench.generator = limited
    await bench.run_until(lambda: bench.generator is None, ops * 40, "stream issued")
    await bench.drain(ops * 10)
    bench.memory_matches()
    bench.check(name)
    return bench


@cocotb.test()
async def test_random_stream(dut):
    """Mixed stream with random ready, delays of 0 to 50 cycles, errors and traps."""
    await random_run(dut, "test_random_stream", STREAM_OPS, error_probability=0.02,
                     stray_probability=0.05)


@cocotb.test()
async def test_random_backpressure(dut):
    """Low L1 ready and back-to-back issue, so both queues run full."""
    bench = await random_run(dut, "test_random_backpressure", STREAM_OPS, ready_probability=0.15,
                             issue_probability=1.0, delay=(0, 8))
    assert bench.lq_full_seen and bench.sq_full_seen, "a queue never ran full"


@cocotb.test()
async def test_random_fast(dut):
    """Ready always high and short delays, with a wide address window."""
    await random_run(dut, "test_random_fast", STREAM_OPS, ready_probability=1.0,
                     issue_probability=1.0, delay=(0, 3), window=4096, far=0.2,
                     commit_probability=1.0)


@cocotb.test()
async def test_random_traps(dut):
    """Frequent traps, also with an allocation in the trap cycle."""
    bench = await random_run(dut, "test_random_traps", STREAM_OPS, trap=0.08,
                             error_probability=0.05, alloc_at_flush=0.5,
                             stray_probability=0.1)
    assert bench.flushes > 20, f"only {bench.flushes} traps"
    assert bench.discarded_responses > 0, "no response reached a discarded load"


@cocotb.test()
async def test_register_file(dut):
    """Random writes through both write ports, port 0 winning a clash on one
    register, and reads of every register through the three read ports,
    against a list model. Parity is written at random, apart from the data,
    and must read back as written. The registers start cleared after reset,
    with zero parity, and are cleared again by a reset half way."""
    rng = seeded("test_register_file", dut._log)
    bench = Bench(dut, rng, dut._log)
    await bench.start()
    model = [(0, 0)] * 32
    mismatches = []
    clashes = 0
    for step in range(3000):
        if step == 1500:
            await bench.reset(2)
            model = [(0, 0)] * 32
        await FallingEdge(dut.clk)
        addresses = [rng.randrange(32) for _ in range(3)]
        if step < 32 or 1500 <= step < 1532:
            addresses[0] = step % 32
        for port, address in enumerate(addresses):
            getattr(dut, f"rf_raddr{port}").value = address
        await ReadOnly()
        for port, address in enumerate(addresses):
            seen = (int(getattr(dut, f"rf_rdata{port}").value),
                    int(getattr(dut, f"rf_rpar{port}").value))
            if seen != model[address]:
                mismatches.append(f"step {step} port {port} r{address}: {seen[0]:#x}/{seen[1]:#x}, "
                                  f"expected {model[address][0]:#x}/{model[address][1]:#x}")
        await FallingEdge(dut.clk)
        writes = []
        for port in (0, 1):
            enable = rng.random() < 0.6
            address = rng.randrange(32)
            data = rng.getrandbits(128)
            par = rng.getrandbits(4)
            getattr(dut, f"rf_wen{port}").value = int(enable)
            getattr(dut, f"rf_waddr{port}").value = address
            getattr(dut, f"rf_wdata{port}").value = data
            getattr(dut, f"rf_wpar{port}").value = par
            if enable:
                writes.append((port, address, data, par))
        if len(writes) == 2 and rng.random() < 0.3:
            dut.rf_waddr1.value = writes[0][1]
            writes[1] = (1, writes[0][1], writes[1][2], writes[1][3])
            clashes += 1
        await RisingEdge(dut.clk)
        for port, address, data, par in sorted(writes, reverse=True):
            model[address] = (data, par)
        await FallingEdge(dut.clk)
        dut.rf_wen0.value = 0
        dut.rf_wen1.value = 0
    dut._log.info(f"test_register_file: {clashes} clashes on one register")
    assert clashes > 100, f"only {clashes} clashes"
    assert not mismatches, f"{len(mismatches)} reads differ, first: {mismatches[:3]}"
