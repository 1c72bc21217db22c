# ============================================================================
# test_iss_pass.py : NEG, ABS, CPSGN and illegal encodings against the model
# ============================================================================
import sys
from pathlib import Path

# The top-level bench lives beside the top-level tests, which the simulator
# run does not put on the module path of a unit testbench.
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402

from rdq_model.seeding import seeded  # noqa: E402

from rdq_tb.bench import open_bench  # noqa: E402
from rdq_tb.encodings import FMT, NREG, OP, RM  # noqa: E402
from rdq_tb.program import Instr, arith, move_in, read_out  # noqa: E402

SIGN_OPS = (OP.NEG, OP.ABS, OP.CPSGN)
FORMATS = (FMT.D64, FMT.D128, FMT.B128)
MASK64 = (1 << 64) - 1

# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------
# Raw register values chosen for their sign bits and for the bits that must
# pass unchanged: NaNs with payloads, infinities, zeros, non-canonical
# encodings, and decimal64 values whose upper register half is not clear.
SPECIAL = (
    0x0000_0000_0000_0000_0000_0000_0000_0000,
    0x8000_0000_0000_0000_0000_0000_0000_0000,
    0x7FFF_8000_0000_0000_0000_0000_0000_1234,  # binary128 quiet NaN
    0xFFFF_4000_0000_0000_0000_0000_0000_0001,  # binary128 signaling NaN
    0x7FFF_0000_0000_0000_0000_0000_0000_0000,  # binary128 infinity
    0x7E00_0000_0000_0000_0000_0000_0000_0042,  # decimal128 signaling NaN
    0xFC00_0000_0000_0000_0000_0000_0000_0042,  # decimal128 quiet NaN
    0x6FFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF_FFFF,  # decimal128 non-canonical
    0x2208_0000_0000_0000_0000_0000_0000_0001,  # decimal128 1
    0xDEAD_BEEF_0000_0001_2238_0000_0000_0001,  # decimal64 1, upper half set
    0x1234_5678_9ABC_DEF0_A238_0000_0000_0001,  # decimal64 -1, upper half set
    0xFFFF_FFFF_FFFF_FFFF_7E00_0000_0000_0007,  # decimal64 signaling NaN
    0x0000_0000_0000_0000_F800_0000_0000_0000,  # decimal64 -infinity
    0x8000_0000_0000_0001_0000_0000_0000_0000,  # bit 127 set, decimal64 +0
)


async def load_registers(bench, values):
    program = []
    for reg, value in enumerate(values):
        program += move_in(reg, value, high_first=reg % 2 == 1)
    await bench.run(program)


# ----------------------------------------------------------------------------
# Directed
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sign_ops_special(dut):
    """Every sign operation and format on every special operand pair, with
    results written to registers outside the operands and read back."""
    bench = await open_bench(dut, "test_sign_ops_special", gap=0.2, ready=0.7)
    await load_registers(bench, SPECIAL)
    base = len(SPECIAL)
    program = []
    destination = base
    for opcode in SIGN_OPS:
        for fmt in FORMATS:
            for src0 in range(base):
                src1 = (src0 * 5 + 3) % base
                program.append(arith(opcode, fmt, RM.RNE, src0, src1, destination,
                                     note="special operand"))
                program += read_out(destination)
                destination = base + (destination - base + 1) % (NREG - base)
    await bench.run(program)
    await bench.finish()


@cocotb.test()
async def test_sign_ops_chain(dut):
    """Back-to-back dependent sign operations, so each operand is forwarded
    from E8 or read from the completion buffer, in place and across
    registers, with the unused rounding attribute DYN."""
    bench = await open_bench(dut, "test_sign_ops_chain")
    rng = seeded("test_sign_ops_chain")
    await load_registers(bench, [rng.getrandbits(128) for _ in range(4)])
    program = []
    for step in range(120):
        opcode = SIGN_OPS[step % 3]
        fmt = FORMATS[(step // 3) % 3]
        dst = rng.randrange(4)
        program.append(Instr(opcode, fmt, RM.DYN, src0=rng.randrange(4),
                             src1=rng.randrange(4), dst=dst, note="chain"))
        if step % 10 == 9:
            program.append(arith(OP.ADD, FMT.D128, RM.RNE, dst, dst, 5, note="add reader"))
    await bench.run(program)
    await bench.finish()


@cocotb.test()
async def test_sign_ops_illegal(dut):
    """Sign operations with formats and rounding attributes outside the
    table trap as illegal."""
    bench = await open_bench(dut, "test_sign_ops_illegal", ack_delay=(0, 3))
    program = []
    for opcode in SIGN_OPS:
        for fmt in (FMT.D32, FMT.B64, 5, 6, 7):
            program.append(arith(opcode, fmt, RM.RNE, 1, 2, 3, note="illegal format"))
        for rm in (5, 6):
            program.append(arith(opcode, FMT.D128, rm, 1, 2, 3, note="illegal attribute"))
    await bench.run(program)
    await bench.finish()


# Source formats of the radix conversions in the operation table. Every
# other format code, and the rounding attributes 5 and 6, make them illegal,
# so they trap before any result is formed.
CONVERSION_SOURCES = {
    OP.CVTD32: (FMT.B64, FMT.B128),
    OP.CVTD64: (FMT.B64, FMT.B128),
    OP.CVTD128: (FMT.B64, FMT.B128),
    OP.CVTB64: (FMT.D32, FMT.D64, FMT.D128),
    OP.CVTB128: (FMT.D32, FMT.D64, FMT.D128),
}


@cocotb.test()
async def test_conversion_illegal(dut):
    """The radix conversions with a format that is not their source format,
    or with rounding attribute 5 or 6, trap as illegal, write nothing and
    discard the operation behind them."""
    bench = await open_bench(dut, "test_conversion_illegal", ack_delay=(0, 3))
    illegal = []
    for opcode, sources in CONVERSION_SOURCES.items():
        for fmt in range(8):
            if fmt not in sources:
                illegal.append(Instr(opcode, fmt, RM.RNE, src0=1, dst=3, note="illegal format"))
        for rm in (5, 6):
            illegal.append(Instr(opcode, sources[0], rm, src0=1, dst=3,
                                 note="illegal attribute"))
    for instr in illegal:
        await bench.run([instr, arith(OP.NEG, FMT.D128, RM.RNE, 3, 0, 4, note="younger")])
    await bench.finish()
    assert bench.scoreboard.traps == len(illegal), \
        f"{bench.scoreboard.traps} traps for {len(illegal)} illegal conversions"


# ----------------------------------------------------------------------------
# Random
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sign_ops_random(dut):
    """Random sign operations mixed with add and host moves, random register
    values and backpressure on the retire port."""
    bench = await open_bench(dut, "test_sign_ops_random", gap=0.1, ready=0.6)
    rng = seeded("test_sign_ops_random")
    await load_registers(bench, [rng.getrandbits(128) for _ in range(NREG)])
    program = []
    for _ in range(400):
        choice = rng.random()
        src0, src1, dst = (rng.randrange(NREG) for _ in range(3))
        if choice < 0.7:
            program.append(arith(rng.choice(SIGN_OPS), rng.choice(FORMATS), RM.RNE,
                                 src0, src1, dst, note="random"))
        elif choice < 0.8:
            program.append(arith(OP.ADD, rng.choice(FORMATS), RM.RNE, src0, src1, dst))
        elif choice < 0.9:
            program.append(Instr(OP.MVHL, fmt=0, dst=dst, host=rng.getrandbits(64)))
        else:
            program += read_out(src0)
    await bench.run(program)
    await bench.finish()
