# ============================================================================
# test_top_xstart.py : control outputs known after reset from power-up
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from rdq_model.seeding import seed_key

from rdq_tb.agents import read
from rdq_tb.bench import CLOCK_PERIOD_PS, RESET_TO_READY

CONTROL_OUTPUTS = ("issue_ready", "retire_valid", "retire_trap", "retire_cause", "mreq_valid")
DATA_OUTPUTS = ("retire_tag", "retire_flags", "retire_host", "mreq_write", "mreq_size",
                "mreq_addr", "mreq_tag", "mreq_wdata")
CONTROL_INPUTS = ("issue_valid", "trap_ack", "mrsp_valid", "retire_ready", "mreq_ready")
DATA_INPUTS = (("issue_opcode", 6), ("issue_format", 3), ("issue_rm", 3), ("issue_src0", 5),
               ("issue_src1", 5), ("issue_src2", 5), ("issue_dst", 5), ("issue_tag", 8),
               ("issue_host", 64), ("mrsp_tag", 3), ("mrsp_data", 128), ("mrsp_error", 1))

RESET_CYCLES = 4
X_DATA_CYCLES = 32
DRIVEN_CYCLES = 32


@cocotb.test()
async def test_control_outputs_known(dut):
    """This module's only test, so the block starts from power-up. rst_n is
    low from time 0 with the valid, ready and acknowledge inputs low and the
    data inputs never driven. After the release every control output must be
    known in every cycle, first with the data inputs still X, then with random
    data, ready and trap_ack values while no operation is offered."""
    rng = random.Random(seed_key("test_control_outputs_known"))
    dut.rst_n.value = 0
    for name in CONTROL_INPUTS:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi").start())

    errors = []
    control_x = {}
    data_x = {}
    first_ready = None

    def sample(cycle, released):
        nonlocal first_ready
        for name in CONTROL_OUTPUTS:
            value = read(getattr(dut, name))
            if value is None:
                if name not in control_x:
                    errors.append(f"cycle {cycle}: {name} is {getattr(dut, name).value}")
                control_x[name] = control_x.get(name, 0) + 1
            elif name in ("retire_valid", "mreq_valid") and value:
                errors.append(f"cycle {cycle}: {name} high with nothing issued")
        ready = read(dut.issue_ready)
        if not released and ready:
            errors.append(f"cycle {cycle}: issue_ready high in reset")
        if released and ready and first_ready is None:
            first_ready = cycle
        for name in DATA_OUTPUTS:
            if read(getattr(dut, name)) is None:
                data_x[name] = data_x.get(name, 0) + 1

    # Reset from X
    # rst_n rises in cycle 0, so the edge that ends it is the first to sample
    # it high, and issue_ready is due RESET_TO_READY cycles after that edge.
    for cycle in range(-RESET_CYCLES, 0):
        await RisingEdge(dut.clk)
        await ReadOnly()
        sample(cycle, released=False)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    release = 0

    # Data inputs X
    for cycle in range(release, release + X_DATA_CYCLES):
        await ReadOnly()
        sample(cycle, released=True)
        await RisingEdge(dut.clk)

    # Data inputs random
    for cycle in range(release + X_DATA_CYCLES, release + X_DATA_CYCLES + DRIVEN_CYCLES):
        for name, width in DATA_INPUTS:
            getattr(dut, name).value = rng.getrandbits(width)
        dut.retire_ready.value = rng.getrandbits(1)
        dut.mreq_ready.value = rng.getrandbits(1)
        dut.trap_ack.value = int(rng.random() < 0.2)
        await ReadOnly()
        sample(cycle, released=True)
        await RisingEdge(dut.clk)

    checked = X_DATA_CYCLES + DRIVEN_CYCLES
    dut._log.info(f"XSTART cycles={checked} first_ready={first_ready} "
                  f"control_x_cycles={control_x or 'none'} data_x_cycles={data_x or 'none'}")
    if first_ready != RESET_TO_READY + 1:
        errors.append(f"issue_ready first high in cycle {first_ready}, "
                      f"expected {RESET_TO_READY + 1}")
    assert not errors, "\n".join(errors[:40])
