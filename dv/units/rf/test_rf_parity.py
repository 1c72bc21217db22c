# =============================================================================
# test_rf_parity.py : register and load parity of fault-free runs
# =============================================================================
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rdq_model.seeding import seeded
from rf_bench import SIZE_BYTES, Bench, Op, parity, read

BASE = 0x0000_3C00_0000_2000
NREG = 32


async def new_bench(dut, name, **knobs):
    bench = Bench(dut, seeded(name, dut._log), dut._log)
    for key, value in knobs.items():
        setattr(bench, key, value)
    await bench.start()
    return bench


# -----------------------------------------------------------------------------
# Register file helpers
# -----------------------------------------------------------------------------
async def write(dut, writes):
    """Drives one cycle of writes, a list of (port, register, data, parity)."""
    await FallingEdge(dut.clk)
    for port in (0, 1):
        getattr(dut, f"rf_wen{port}").value = 0
    for port, register, data, par in writes:
        getattr(dut, f"rf_wen{port}").value = 1
        getattr(dut, f"rf_waddr{port}").value = register
        getattr(dut, f"rf_wdata{port}").value = data
        getattr(dut, f"rf_wpar{port}").value = par
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rf_wen0.value = 0
    dut.rf_wen1.value = 0


async def read_all(dut, register):
    """Reads one register on the three read ports in one cycle."""
    await FallingEdge(dut.clk)
    for port in (0, 1, 2):
        getattr(dut, f"rf_raddr{port}").value = register
    await ReadOnly()
    return [(read(getattr(dut, f"rf_rdata{port}")), read(getattr(dut, f"rf_rpar{port}")))
            for port in (0, 1, 2)]


# -----------------------------------------------------------------------------
# Register parity
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reg_parity_ports(dut):
    """Parity written on each port reads back on every read port as written,
    also parity that does not match the data. Port 0 wins a clash with its
    data and parity, and reset clears every register to zero parity."""
    bench = await new_bench(dut, "test_reg_parity_ports")
    rng = bench.rng
    errors = []

    for register in range(NREG):
        seen = await read_all(dut, register)
        if seen != [(0, 0)] * 3:
            errors.append(f"r{register} after reset: {seen}")

    expected = {}
    for register in range(NREG):
        port = register % 2
        data = rng.getrandbits(128)
        # Every fourth register is written with inverted parity
        par = parity(data) ^ (0xF if register % 4 == 3 else 0)
        await write(dut, [(port, register, data, par)])
        expected[register] = (data, par)
    for register in range(NREG):
        seen = await read_all(dut, register)
        if seen != [expected[register]] * 3:
            errors.append(f"r{register}: read {seen}, written {expected[register]}")

    # Both ports on one register, then on two registers in one cycle
    for register in (0, 7, 31):
        first = (rng.getrandbits(128), rng.getrandbits(4))
        second = (rng.getrandbits(128), first[1] ^ 0x5)
        await write(dut, [(0, register, *first), (1, register, *second)])
        seen = await read_all(dut, register)
        if seen != [first] * 3:
            errors.append(f"clash on r{register}: read {seen}, port 0 wrote {first}")
    pair = [(0, 4, rng.getrandbits(128), 0x9), (1, 5, rng.getrandbits(128), 0x6)]
    await write(dut, pair)
    for port, register, data, par in pair:
        seen = await read_all(dut, register)
        if seen != [(data, par)] * 3:
            errors.append(f"r{register} from port {port}: read {seen}, written {(data, par)}")

    await bench.reset(2)
    for register in range(NREG):
        seen = await read_all(dut, register)
        if seen != [(0, 0)] * 3:
            errors.append(f"r{register} after second reset: {seen}")
    assert not errors, f"{len(errors)} errors, first: {errors[:3]}"


# -----------------------------------------------------------------------------
# Load response parity
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_load_parity(dut):
    """Loads of every size and placement in a 64-byte window. The bench
    checks every write-back against the parity of the loaded bytes, with the
    words above the access size clear. The test also requires every word
    parity bit inside the size to have been seen at 1."""
    bench = await new_bench(dut, "test_load_parity", ready_probability=0.8, issue_probability=1.0,
                            commit_probability=1.0, delay=(0, 6))
    seen_par = {size: 0 for size in SIZE_BYTES}
    above = {size: 0 for size in SIZE_BYTES}
    loads = []
    for _ in range(6):
        for size in SIZE_BYTES:
            for offset in range(0, 64, SIZE_BYTES[size]):
                loads.append(Op("ld", BASE + offset, size))
    # A few stores change the bytes between rounds
    program = []
    for index, load in enumerate(loads):
        program.append(load)
        if index % 9 == 0:
            size = bench.rng.choice(list(SIZE_BYTES))
            addr = BASE + (bench.rng.randrange(64) & ~(SIZE_BYTES[size] - 1))
            program.append(Op("st", addr, size, bench.rng.getrandbits(128), latency=2))
    bench.program.extend(program)

    def watch():
        if read(dut.ldq_wb_valid) == 1:
            index = read(dut.ldq_wb_index)
            op = next((load for load in loads if load.cb == index and load.done < 0
                       and load.seen >= 0), None)
            par = read(dut.ldq_wb_par)
            if op is not None and par is not None:
                limit = (1 << (SIZE_BYTES[op.size] // 4)) - 1
                seen_par[op.size] |= par & limit
                above[op.size] |= par & ~limit & 0xF
        return False

    bench.hooks.append(watch)
    await bench.drain(20000)
    bench.memory_matches()
    bench.check("test_load_parity")
    assert seen_par == {0: 0x1, 1: 0x3, 2: 0xF}, f"parity bits seen at 1: {seen_par}"
    assert above == {0: 0, 1: 0, 2: 0}, f"parity above the size: {above}"
