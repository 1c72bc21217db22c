# ============================================================================
# test_top_basic.py : moves, control register and illegal encodings
# ============================================================================

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.bench import open_bench
from rdq_tb.encodings import (FMT, NREG, NX, OP, OPCODE_NAMES, RM,
                              control_value, LEGAL_FORMATS)
from rdq_tb.operands import D64, D128, B128, binary_word, decimal_finite
from rdq_tb.program import (Instr, arith, move_in, read_control, read_out,
                            write_control)


# ----------------------------------------------------------------------------
# Reset state
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_state(dut):
    bench = await open_bench(dut, "test_reset_state", ready=0.6)
    await bench.run([read_control(note="control register after reset")])
    await bench.finish()
    assert all(value == 0 for value in bench.model.regs)
    assert bench.scoreboard.reports == 2 * NREG + 2


# ----------------------------------------------------------------------------
# Observation nets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_observation_nets(dut):
    """The observation nets have the widths of the interface specification:
    one IS bit with its tag, one write bit and tag for each result source
    (pipeline, divide engine, load return) and the stall bit."""
    expected = {"obs_is_fire": 1, "obs_is_tag": 8, "obs_wb_fire": 1, "obs_wb_tag": 8,
                "obs_dwb_fire": 1, "obs_dwb_tag": 8, "obs_lwb_fire": 1, "obs_lwb_tag": 8,
                "obs_stall_struct": 1}
    widths = {name: len(getattr(dut, name)) for name in expected}
    assert widths == expected, f"widths {widths}, specified {expected}"


# ----------------------------------------------------------------------------
# Host moves
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_host_moves(dut):
    bench = await open_bench(dut, "test_host_moves", gap=0.3, ready=0.5)
    rng = seeded("test_host_moves")
    program = []
    for reg in range(NREG):
        program += move_in(reg, rng.getrandbits(128), high_first=reg % 2 == 1)
    for reg in rng.sample(range(NREG), 12):
        program += read_out(reg)
    for reg in range(0, NREG, 3):
        program.append(Instr(OP.MVHL, fmt=7, src0=reg, dst=reg,
                             host=rng.getrandbits(64), note="format ignored"))
    await bench.run(program)
    await bench.finish()


@cocotb.test()
async def test_half_move_merge(dut):
    """A 128-bit value built by two half moves in either order, with an
    operation reading the half-built register in between."""
    bench = await open_bench(dut, "test_half_move_merge", ready=0.8)
    value = decimal_finite(D128, 0, 1234567890123456789012345678901234, -20)
    other = decimal_finite(D128, 0, 5, -21)
    program = move_in(4, other)
    program += [
        Instr(OP.MVHH, src0=3, dst=3, host=value >> 64, note="high half first"),
        arith(OP.ADD, FMT.D128, RM.RNE, 3, 4, 5, note="reads half-built r3"),
        Instr(OP.MVHL, src0=3, dst=3, host=value & (2 ** 64 - 1), note="low half second"),
        arith(OP.ADD, FMT.D128, RM.RNE, 3, 4, 6, note="reads complete r3"),
        Instr(OP.MVHL, src0=7, dst=7, host=value & (2 ** 64 - 1), note="low half first"),
        arith(OP.SUB, FMT.D128, RM.RNE, 7, 4, 8, note="reads half-built r7"),
        Instr(OP.MVHH, src0=7, dst=7, host=value >> 64, note="high half second"),
        arith(OP.SUB, FMT.D128, RM.RNE, 7, 4, 9, note="reads complete r7"),
        Instr(OP.MVHL, src0=10, dst=10, host=0x1111, note="back to back"),
        Instr(OP.MVHH, src0=10, dst=10, host=0x2222, note="back to back"),
        Instr(OP.MVHL, src0=10, dst=10, host=0x3333, note="back to back"),
    ]
    for reg in (3, 5, 6, 7, 8, 9, 10):
        program += read_out(reg)
    await bench.run(program)
    assert bench.model.regs[3] == value and bench.model.regs[7] == value
    await bench.finish()


# ----------------------------------------------------------------------------
# Control register
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_control_register(dut):
    bench = await open_bench(dut, "test_control_register", gap=0.2, ready=0.7)
    rng = seeded("test_control_register")
    program = []
    for mode in range(5):
        program.append(write_control(control_value(0, rng.getrandbits(5), mode)
                                     | (rng.getrandbits(64) & ~0x71F1F),
                                     note="reserved bits set"))
        program.append(read_control())
    await bench.run(program)
    for mode in (5, 6, 7):
        await bench.run([write_control(control_value(0, 0x1F, mode), note="illegal mode"),
                         read_control(note="discarded or unchanged")])
        await bench.run([read_control(note="unchanged after illegal write")])
    await bench.run([write_control(0), read_control()])
    assert bench.scoreboard.traps == 3
    await bench.finish()


@cocotb.test()
async def test_sticky_flags(dut):
    """Sticky flags collect the flags of every committed operation until the
    control register is written."""
    bench = await open_bench(dut, "test_sticky_flags", ready=0.7)
    big = decimal_finite(D64, 0, D64.max_coefficient, D64.qmax)
    inexact = decimal_finite(D64, 0, 1, -30)
    one = decimal_finite(D64, 0, 1, 0)
    infinity = binary_word(B128, 0, B128.max_biased, 0)
    program = move_in(0, big) + move_in(1, inexact) + move_in(2, one) + move_in(3, infinity)
    program += [
        read_control(),
        arith(OP.ADD, FMT.D64, RM.RNE, 2, 2, 10, note="exact"),
        read_control(),
        arith(OP.ADD, FMT.D64, RM.RNE, 2, 1, 11, note="inexact"),
        read_control(),
        arith(OP.ADD, FMT.D64, RM.RNE, 0, 0, 12, note="overflow"),
        read_control(),
        arith(OP.SUB, FMT.B128, RM.RNE, 3, 3, 13, note="invalid"),
        read_control(),
        write_control(control_value(0, 0, RM.RUP)),
        read_control(note="sticky cleared"),
        arith(OP.ADD, FMT.D64, RM.DYN, 2, 1, 14, note="inexact upward"),
        read_control(),
    ]
    await bench.run(program)
    sticky = (bench.model.cr >> 8) & 0x1F
    assert sticky == NX, f"model sticky flags {sticky:#x}"
    await bench.finish()


# ----------------------------------------------------------------------------
# Illegal encodings
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_illegal_encodings(dut):
    """Every undefined opcode, every format not listed for the arithmetic
    operations, rounding attributes 5 and 6 and illegal WRCR values trap
    with ILL, write nothing and discard the operations behind them."""
    bench = await open_bench(dut, "test_illegal_encodings", ready=0.7, ack_delay=(0, 10))
    rng = seeded("test_illegal_encodings")
    setup = []
    for reg in range(8):
        setup += move_in(reg, rng.getrandbits(128))
    await bench.run(setup)

    illegal = []
    for opcode in range(64):
        if opcode not in OPCODE_NAMES:
            illegal.append(Instr(opcode, rng.randrange(8), rng.choice((0, 7)), 1, 2, 3, 24,
                                 rng.getrandbits(64), note="undefined opcode"))
    for opcode in (OP.ADD, OP.SUB):
        for fmt in range(8):
            if fmt not in LEGAL_FORMATS[opcode]:
                illegal.append(arith(opcode, fmt, RM.RNE, 1, 2, 25, note="format"))
        for rm in (5, 6):
            illegal.append(arith(opcode, FMT.D128, rm, 1, 2, 26, note="rounding attribute"))
    for opcode in (OP.MVHL, OP.MVHH, OP.MVRL, OP.MVRH, OP.RDCR):
        illegal.append(Instr(opcode, 0, rng.choice((5, 6)), 1, 0, 0, 27,
                             rng.getrandbits(64), note="rounding attribute on a move"))
    for mode in (5, 6, 7):
        illegal.append(write_control(control_value(0, 0, mode), note="illegal mode"))

    # Each one runs alone with younger operations behind it, so that none is
    # discarded behind the trap of the one before.
    for instr in illegal:
        await bench.run([instr,
                         arith(OP.ADD, FMT.B128, RM.RNE, 1, 2, 20, note="younger"),
                         Instr(OP.MVHL, src0=21, dst=21, host=rng.getrandbits(64), note="younger"),
                         read_control(note="younger")], settle=2)
    await bench.finish()
    assert bench.scoreboard.traps == len(illegal), \
        f"{bench.scoreboard.traps} traps for {len(illegal)} illegal operations"


@cocotb.test()
async def test_illegal_no_result_write(dut):
    """An illegal operation leaves IS like any other but has no result write
    on the observation nets."""
    bench = await open_bench(dut, "test_illegal_no_result_write", ready=1.0)
    program = [Instr(0x3F, note="undefined opcode"),
               arith(OP.ADD, 5, RM.RNE, 1, 2, 3, note="format 5"),
               arith(OP.SUB, FMT.D64, 6, 1, 2, 3, note="rounding attribute 6"),
               write_control(control_value(0, 0, 7), note="illegal mode")]
    for instr in program:
        await bench.run([instr], settle=4)
    await bench.finish()
    writes = bench.latency.illegal_writes
    assert not writes, f"{len(writes)} illegal operations wrote a result, first {writes[0]}"


# ----------------------------------------------------------------------------
# Memory port
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_no_memory_request(dut):
    """No load or store is issued, so the memory port stays idle while the
    L1 model offers ready and responses for tags that are not outstanding."""
    bench = await open_bench(dut, "test_no_memory_request", gap=0.1, ready=0.8)
    bench.l1.ready_probability = 0.5
    bench.l1.stray_probability = 0.2
    rng = seeded("test_no_memory_request")
    program = []
    for reg in range(16):
        program += move_in(reg, rng.getrandbits(128))
    for _ in range(150):
        program.append(arith(rng.choice((OP.ADD, OP.SUB)), rng.choice((FMT.D64, FMT.D128, FMT.B128)),
                             rng.randint(0, 4), rng.randrange(16), rng.randrange(16),
                             rng.randrange(16, 32)))
    await bench.run(program)
    await bench.finish()
    assert bench.l1.requests == 0
