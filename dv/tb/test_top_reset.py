# ============================================================================
# test_top_reset.py : reset under traffic and the first cycles after it
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.bench import CLOCK_PERIOD_PS, RANDOM_OPS, RESET_TO_READY, open_bench
from rdq_tb.encodings import FMT, OF, OP, RM, control_value
from rdq_tb.operands import D64, decimal_finite
from rdq_tb.program import (CONVERT_SHARE, Instr, RandomStream, StreamMix, arith, move_in,
                            write_control)


def in_cycle_offset(rng):
    return rng.randint(1, CLOCK_PERIOD_PS - 1)


# ----------------------------------------------------------------------------
# Reset in the middle of traffic
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Random traffic with traps enabled, cut by resets asserted and released
    at random points inside the clock period. Everything in flight is lost,
    registers and control register return to 0, and traffic restarts."""
    bench = await open_bench(dut, "test_reset_mid_traffic", gap=0.2, ready=0.6, ack_delay=(0, 8))
    rng = seeded("test_reset_mid_traffic")
    stream = RandomStream(rng, StreamMix(trap_enable=0.3, control_write=0.03,
                                         convert=CONVERT_SHARE))
    rounds = max(2, RANDOM_OPS // 1000)
    for _ in range(rounds):
        bench.push(stream.take(rng.randint(60, 200)))
        await bench.wait_cycles(rng.randint(10, 150))
        assert bench.scoreboard.accepted > 0
        bench.issue.queue.clear()
        await bench.reset(rng.randint(2, 6), in_cycle_offset(rng), in_cycle_offset(rng))
    bench.push(stream.take(200))
    await bench.finish()
    assert bench.release_count == rounds + 1
    assert all(delay == RESET_TO_READY for delay in bench.first_ready), bench.first_ready


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """issue_valid held high with an operation across reset assertion and
    release: it is first accepted in the second cycle after the internal
    reset ends, and every accepted operation retires."""
    bench = await open_bench(dut, "test_first_cycle_after_reset", gap=0.0, ready=1.0)
    rng = seeded("test_first_cycle_after_reset")
    for round_index in range(4):
        program = move_in(1, decimal_finite(D64, 0, 7, 0))
        program += [arith(OP.ADD, FMT.D64, RM.RNE, 1, 1, 2 + index) for index in range(20)]
        bench.push(program)
        await bench.wait_cycles(rng.randint(3, 12))
        await bench.reset(2 + round_index, in_cycle_offset(rng), in_cycle_offset(rng))
        await bench.drain()
        assert bench.first_accept[-1] == RESET_TO_READY, \
            f"first accepted {bench.first_accept[-1]} cycles after the release edge"
    await bench.finish()
    assert len(bench.first_ready) == 5


@cocotb.test()
async def test_reset_clears_trap(dut):
    """A reset while a trap waits for its acknowledge clears it, and issue
    resumes without trap_ack."""
    bench = await open_bench(dut, "test_reset_clears_trap", gap=0.0, ready=1.0,
                             ack_delay=(10 ** 6, 10 ** 6))
    program = move_in(1, decimal_finite(D64, 0, 1, 0)) + move_in(2, decimal_finite(D64, 0, 3, -30))
    program.append(Instr(0x3F, note="undefined opcode, traps"))
    program += [arith(OP.ADD, FMT.D64, RM.RNE, 1, 1, 4) for _ in range(6)]
    bench.push(program)
    for _ in range(200):
        await bench.wait_cycles(1)
        if bench.trap.outstanding:
            break
    assert bench.trap.outstanding, "trap report never arrived"
    await bench.wait_cycles(20)
    assert bench.scoreboard.discarded >= 1
    bench.issue.queue.clear()
    await bench.reset(3, 700, 900)
    bench.trap.delay = (0, 4)
    bench.push(move_in(1, decimal_finite(D64, 0, 1, 0)) + move_in(2, decimal_finite(D64, 0, 3, -30)))
    bench.push([arith(OP.ADD, FMT.D64, RM.RNE, 1, 2, 3, note="after reset")])
    await bench.finish()


@cocotb.test()
async def test_random_initial_state(dut):
    """Random values on every input before the first reset. After reset
    every control output is known and the block behaves as after any
    other reset."""
    bench = await open_bench(dut, "test_random_initial_state", gap=0.1, ready=0.7,
                             random_input_cycles=25)
    rng = seeded("test_random_initial_state")
    stream = RandomStream(rng, StreamMix(trap_enable=0.2))
    bench.push(stream.take(300))
    await bench.finish()


@cocotb.test()
async def test_reset_ack_ignored(dut):
    """trap_ack pulses while rst_n is low and right after release change
    nothing, and overflow traps work after the reset."""
    bench = await open_bench(dut, "test_reset_ack_ignored", gap=0.0, ready=0.9)
    bench.reset_ack_pulses = True
    await bench.reset(6, 300, 1100)
    bench.reset_ack_pulses = False
    top = decimal_finite(D64, 0, D64.max_coefficient, D64.qmax)
    program = move_in(1, top)
    program.append(write_control(control_value(OF, 0, RM.RNE)))
    program.append(arith(OP.ADD, FMT.D64, RM.RNE, 1, 1, 2, note="overflow"))
    program.append(arith(OP.SUB, FMT.D64, RM.RNE, 1, 1, 3))
    await bench.run(program)
    assert bench.scoreboard.traps == 1
    await bench.finish()
