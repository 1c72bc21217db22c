# ============================================================================
# test_iss_ctl.py : engine hand-back, flush and pass data on the control line
# ============================================================================
import random
import sys
from pathlib import Path

# The radix conversion opcodes are read from the shared include file by the
# top-level bench package, which the simulator run does not put on the
# module path.
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge, Timer  # noqa: E402

from rdq_model import defs  # noqa: E402

from rdq_tb.encodings import OP  # noqa: E402

STAGES = 8
E4 = 3
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
MASK128 = (1 << 128) - 1
STORE_MASK = {defs.FMT_D32: MASK32, defs.FMT_D64: MASK64, defs.FMT_B64: MASK64,
              defs.FMT_D128: MASK128, defs.FMT_B128: MASK128}


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Line:
    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        dut = self.dut
        for name in ("ctl_flush", "ctl_keep_div", "ctl_issue", "ctl_engine", "ctl_div",
                     "ctl_opcode", "ctl_format", "ctl_rm", "ctl_index", "ctl_arith",
                     "ctl_pass", "ctl_inject", "ctl_inject_div", "ctl_inject_opcode",
                     "ctl_inject_format", "ctl_inject_rm", "ctl_inject_index",
                     "ctl_src0_e1", "ctl_src1_e1", "ctl_host_e1", "ctl_par0_e1",
                     "ctl_host_par_e1", "ctl_chk_e6"):
            getattr(dut, name).value = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns", impl="gpi").start())
        self.idle()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")

    async def step(self):
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")
        self.idle()

    def issue(self, opcode, fmt, index, engine=False, div=False, arith=False, passed=False,
              rm=0):
        dut = self.dut
        dut.ctl_issue.value = 1
        dut.ctl_opcode.value = opcode
        dut.ctl_format.value = fmt
        dut.ctl_rm.value = rm
        dut.ctl_index.value = index
        dut.ctl_engine.value = int(engine)
        dut.ctl_div.value = int(div)
        dut.ctl_arith.value = int(arith)
        dut.ctl_pass.value = int(passed)

    def inject(self, opcode, fmt, rm, index, div=False):
        dut = self.dut
        dut.ctl_inject.value = 1
        dut.ctl_inject_div.value = int(div)
        dut.ctl_inject_opcode.value = opcode
        dut.ctl_inject_format.value = fmt
        dut.ctl_inject_rm.value = rm
        dut.ctl_inject_index.value = index

    def valid(self):
        return int(self.dut.ctl_valid_all.value)

    def field(self, name, width, stage):
        return (int(getattr(self.dut, name).value) >> (stage * width)) & ((1 << width) - 1)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Engine operations of the binary multiplier, with a source format of each
ENGINE_OPS = ((defs.OP_MUL, defs.FMT_B128), (OP.CVTD32, defs.FMT_B64),
              (OP.CVTD64, defs.FMT_B128), (OP.CVTD128, defs.FMT_B64),
              (OP.CVTB64, defs.FMT_D32), (OP.CVTB128, defs.FMT_D128))


@cocotb.test()
async def test_engine_leaves_and_returns(dut):
    """An engine operation, a radix conversion included, is valid in E1 and
    E2 only, and its result comes back into E4 from the injection with the
    injected fields."""
    line = Line(dut)
    await line.start()
    for index, (opcode, fmt) in enumerate(ENGINE_OPS):
        line.issue(opcode, fmt, index=index, engine=True, arith=True, rm=2)
        trace = []
        for _ in range(6):
            await line.step()
            trace.append(line.valid())
        assert trace == [0b1, 0b10, 0, 0, 0, 0], f"op {opcode:#04x}: valid per cycle {trace}"

        line.inject(opcode, fmt, 3, index=index)
        await line.step()
        seen = []
        for stage in range(E4, STAGES):
            assert line.valid() == 1 << stage, f"valid {line.valid():#b} for E{stage + 1}"
            assert line.field("ctl_opcode_all", 6, stage) == opcode
            assert line.field("ctl_format_all", 3, stage) == fmt
            assert line.field("ctl_rm_all", 3, stage) == 3
            seen.append(stage)
            if stage == STAGES - 1:
                assert int(dut.ctl_index_e8.value) == index
                assert int(dut.ctl_arith_e8.value) == 1
                assert int(dut.ctl_pass_e8.value) == 0
                assert int(dut.ctl_div_e8.value) == 0
            await line.step()
        assert seen == list(range(E4, STAGES))
        assert line.valid() == 0


@cocotb.test()
async def test_flush_keeps_early_divide(dut):
    """A flush drops every stage except those of a divide that committed
    early, and never keeps a divide in E1 or E2."""
    line = Line(dut)
    await line.start()
    for keep in (0, 1):
        line.inject(defs.OP_DIV, defs.FMT_D64, 0, index=9, div=True)
        await line.step()
        line.issue(defs.OP_ADD, defs.FMT_D64, index=10, arith=True)
        await line.step()
        line.issue(defs.OP_DIV, defs.FMT_D64, index=11, engine=True, div=True, arith=True)
        await line.step()
        # E1 holds the new divide, E2 the add and E5 the injected divide
        assert line.valid() == (1 << 0) | (1 << 1) | (1 << 5), f"{line.valid():#b}"
        dut.ctl_flush.value = 1
        dut.ctl_keep_div.value = keep
        await line.step()
        expected = (1 << 6) if keep else 0
        assert line.valid() == expected, f"keep {keep}: valid {line.valid():#b}"
        for _ in range(STAGES):
            await line.step()
        assert line.valid() == 0


@cocotb.test()
async def test_store_data(dut):
    """A store carries its s0 value to E8 with the bytes above its access
    size cleared, and the host data reaches E2 one cycle after E1."""
    line = Line(dut)
    await line.start()
    rng = random.Random(7)
    for fmt, mask in STORE_MASK.items():
        value = rng.getrandbits(128)
        host = rng.getrandbits(64)
        line.issue(defs.OP_ST, fmt, index=2, passed=True)
        await line.step()
        dut.ctl_src0_e1.value = value
        dut.ctl_src1_e1.value = rng.getrandbits(128)
        dut.ctl_host_e1.value = host
        await line.step()
        assert int(dut.ctl_host_e2.value) == host
        for _ in range(STAGES - 2):
            await line.step()
        await ReadOnly()
        assert int(dut.ctl_pass_e8.value) == 1 and int(dut.ctl_arith_e8.value) == 0
        data = int(dut.ctl_pass_data_e8.value)
        assert data == value & mask, f"format {fmt}: {data:#x}, wanted {value & mask:#x}"
        await line.step()


# ----------------------------------------------------------------------------
# Pass-through parity
# ----------------------------------------------------------------------------
def parity(value, words=4):
    return sum((((value >> (32 * word)) & MASK32).bit_count() & 1) << word
               for word in range(words))


# Pass-through operations and formats: the E8 data follows the rules of the
# interface specification, and the E8 parity must be the parity of that data
# when the source and host parity are good.
PASS_OPS = ((OP.MVHL, defs.FMT_D128), (OP.MVHH, defs.FMT_D128), (OP.MVRL, defs.FMT_D128),
            (OP.MVRH, defs.FMT_D128), (OP.WRCR, defs.FMT_D128), (OP.NEG, defs.FMT_D64),
            (OP.NEG, defs.FMT_D128), (OP.ABS, defs.FMT_D64), (OP.ABS, defs.FMT_B128),
            (OP.CPSGN, defs.FMT_D64), (OP.CPSGN, defs.FMT_D128), (OP.ST, defs.FMT_D32),
            (OP.ST, defs.FMT_D64), (OP.ST, defs.FMT_B128))

# Result words that come from source 0 and from the host data, by opcode
SOURCE_WORDS = {OP.MVHL: ((2, 2), (3, 3)), OP.MVHH: ((0, 0), (1, 1)),
                OP.MVRL: ((0, 0), (1, 1)), OP.MVRH: ((2, 0), (3, 1))}
HOST_WORDS = {OP.MVHL: ((0, 0), (1, 1)), OP.MVHH: ((0, 2), (1, 3)),
              OP.WRCR: ((0, 0), (1, 1))}


async def pass_through(line, opcode, fmt, value, other, host, par0, host_par):
    dut = line.dut
    line.issue(opcode, fmt, index=5, passed=True)
    await line.step()
    dut.ctl_src0_e1.value = value
    dut.ctl_src1_e1.value = other
    dut.ctl_host_e1.value = host
    dut.ctl_par0_e1.value = par0
    dut.ctl_host_par_e1.value = host_par
    for _ in range(STAGES - 1):
        await line.step()
    await ReadOnly()
    data = int(dut.ctl_pass_data_e8.value)
    par = int(dut.ctl_pass_par_e8.value)
    await line.step()
    return data, par


@cocotb.test()
async def test_pass_parity(dut):
    """With good source and host parity, every pass-through result reaches
    E8 with the parity of its data."""
    line = Line(dut)
    await line.start()
    rng = random.Random(11)
    for opcode, fmt in PASS_OPS:
        for _ in range(8):
            value = rng.getrandbits(128)
            host = rng.getrandbits(64)
            data, par = await pass_through(line, opcode, fmt, value, rng.getrandbits(128), host,
                                           parity(value), parity(host, 2))
            assert par == parity(data), (
                f"opcode {opcode} format {fmt}: parity {par:#x} of {data:#x}, "
                f"wanted {parity(data):#x}")


@cocotb.test()
async def test_pass_parity_carried(dut):
    """A bad parity bit of source 0 or of the host data reaches E8 in the
    result word that its data went to, and in no other, so the value is not
    given fresh parity on the way."""
    line = Line(dut)
    await line.start()
    rng = random.Random(12)
    for opcode, words in SOURCE_WORDS.items():
        for source, result in words:
            value = rng.getrandbits(128)
            host = rng.getrandbits(64)
            data, par = await pass_through(line, opcode, defs.FMT_D128, value, 0, host,
                                           parity(value) ^ (1 << source), parity(host, 2))
            assert par == parity(data) ^ (1 << result), (
                f"opcode {opcode}: bad source word {source} gave parity {par:#x} of {data:#x}")
    for opcode, words in HOST_WORDS.items():
        for source, result in words:
            value = rng.getrandbits(128)
            host = rng.getrandbits(64)
            data, par = await pass_through(line, opcode, defs.FMT_D128, value, 0, host,
                                           parity(value), parity(host, 2) ^ (1 << source))
            assert par == parity(data) ^ (1 << result), (
                f"opcode {opcode}: bad host word {source} gave parity {par:#x} of {data:#x}")
    for fmt, top in ((defs.FMT_D64, 1), (defs.FMT_D128, 3)):
        for opcode in (OP.NEG, OP.ABS, OP.CPSGN):
            value = rng.getrandbits(128)
            data, par = await pass_through(line, opcode, fmt, value, rng.getrandbits(128), 0,
                                           parity(value) ^ (1 << top), 0)
            assert par == parity(data) ^ (1 << top), (
                f"opcode {opcode} format {fmt}: bad sign word gave parity {par:#x}")
