# ============================================================================
# test_iss_xcv.py : radix conversion decode and issue rules in rdq_iss
# ============================================================================
import sys
from dataclasses import dataclass, field
from pathlib import Path

# The encodings are read from the shared include file by the top-level
# bench package, which the simulator run does not put on the module path.
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge, Timer  # noqa: E402

from rdq_tb.encodings import CAUSE, FMT, NX, OP, RM, control_value  # noqa: E402

# ----------------------------------------------------------------------------
# Rules of the interface specification
# ----------------------------------------------------------------------------
# Latencies of section 13.1. An engine result takes E4 four cycles before
# its latency ends (section 13.2), and the binary multiplier classes are at
# least 7 cycles apart.
LATENCY = {"PIPE": 8, "BMUL": 13, "FMA": 16, "DCVT": 13, "DDIV16": 28, "DDIV34": 48,
           "BDIV": 66, "CVDB": 42, "CVBD": 46}
MUL_INTERVAL = 7
E4_BEFORE_END = 4
WATCHDOG = 3000
SETTLE = 80

# Legal source formats of section 11.1
TO_DECIMAL = (OP.CVTD32, OP.CVTD64, OP.CVTD128)
TO_BINARY = (OP.CVTB64, OP.CVTB128)
LEGAL_SOURCE = {**{opcode: (FMT.B64, FMT.B128) for opcode in TO_DECIMAL},
                **{opcode: (FMT.D32, FMT.D64, FMT.D128) for opcode in TO_BINARY}}
ROUNDING = (RM.RNE, RM.RTZ, RM.RUP, RM.RDN, RM.RNA, RM.DYN)


def conversion_class(opcode):
    return "CVBD" if opcode in TO_DECIMAL else "CVDB"


def offset(name):
    return LATENCY[name] - E4_BEFORE_END


# ----------------------------------------------------------------------------
# Operations
# ----------------------------------------------------------------------------
@dataclass
class Op:
    opcode: int
    fmt: int
    rm: int = RM.RNE
    src0: int = 0
    src1: int = 0
    src2: int = 0
    dst: int = 0
    host: int = 0
    flags: int = 0
    at: int = 0
    note: str = ""
    tag: int = -1
    seq: int = -1
    accepted: int = -1
    issued: int = -1
    written: int = -1
    report: tuple = None
    discarded: bool = False
    stalls: list = field(default_factory=list)

    def done(self):
        return self.discarded or self.report is not None


def convert(opcode, fmt, src0=1, dst=2, rm=RM.RNE, **extra):
    return Op(opcode, fmt, rm, src0=src0, dst=dst, **extra)


def add(src0=3, src1=4, dst=5, **extra):
    return Op(OP.ADD, FMT.D64, src0=src0, src1=src1, dst=dst, **extra)


def bmul(dst=6, **extra):
    return Op(OP.MUL, FMT.B128, src0=7, src1=8, dst=dst, **extra)


def fma(dst=6, **extra):
    return Op(OP.FMA, FMT.B128, src0=7, src1=8, src2=9, dst=dst, **extra)


def dcvt(dst=6, **extra):
    return Op(OP.CVTSF, FMT.D64, dst=dst, host=12345, **extra)


def write_control(enables=0, rounding=RM.RNE):
    return Op(OP.WRCR, 0, host=control_value(enables, 0, rounding), note="WRCR")


MUL_CLASSES = {"BMUL": bmul, "FMA": fma, "DCVT": dcvt}
CONVERSIONS = {"CVDB": lambda **extra: convert(OP.CVTB64, FMT.D128, **extra),
               "CVBD": lambda **extra: convert(OP.CVTD64, FMT.B128, **extra)}


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    """Drives the issue port of rdq_iss and records, per operation, the
    cycles of its transfer, IS, result write and report. The other units are
    idle: register reads are 0, the divide engine never allows early commit,
    and the E8 flags of an operation are those given in its Op."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.pending = []
        self.offer = None
        self.live = {}
        self.accepted = []
        self.seq = 0
        self.next_tag = 0
        self.ack_at = None
        self.stall = set()
        self.e4 = {}
        self.wrong = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns", impl="gpi").start())
        for name in ("issue_valid", "issue_opcode", "issue_format", "issue_rm", "issue_src0",
                     "issue_src1", "issue_src2", "issue_dst", "issue_tag", "issue_host",
                     "trap_ack", "rf_rdata0", "rf_rdata1", "rf_rdata2", "pak_data_e8",
                     "pak_flags_e8", "div_ec_valid", "div_ec_ok", "rf_lq_full", "rf_sq_full",
                     "rf_st_accept", "ldq_wb_valid", "ldq_wb_index", "ldq_wb_data",
                     "ldq_wb_error", "rf_rpar0", "rf_rpar1", "rf_rpar2", "ldq_wb_par",
                     "rf_st_error", "eng_chk_e6", "add_chk_e8"):
            getattr(dut, name).value = 0
        dut.retire_ready.value = 1
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        cocotb.start_soon(self._loop())

    # Cycle loop
    async def _loop(self):
        while True:
            self._drive()
            await ReadOnly()
            self._sample()
            await RisingEdge(self.dut.clk)
            await Timer(1, unit="ns")
            self.cycle += 1

    def _drive(self):
        dut = self.dut
        if self.offer is None and self.pending and self.pending[0].at <= self.cycle:
            self.offer = self.pending.pop(0)
            self.offer.tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % 256
        op = self.offer
        dut.issue_valid.value = int(op is not None)
        if op is not None:
            dut.issue_opcode.value = op.opcode
            dut.issue_format.value = op.fmt
            dut.issue_rm.value = op.rm
            dut.issue_src0.value = op.src0
            dut.issue_src1.value = op.src1
            dut.issue_src2.value = op.src2
            dut.issue_dst.value = op.dst
            dut.issue_tag.value = op.tag
            dut.issue_host.value = op.host

        # Flags of the operation whose entry E8 writes in this cycle
        flags = 0
        if int(dut.iss_valid_e8.value):
            owner = self.live.get(int(dut.iss_obs_wb_tag.value))
            flags = owner.flags if owner is not None else 0
        dut.pak_flags_e8.value = flags
        dut.trap_ack.value = int(self.ack_at == self.cycle)

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        if int(dut.iss_obs_stall_struct.value):
            self.stall.add(cycle)
        if int(dut.iss_valid_e4.value):
            self.e4[cycle] = (int(dut.iss_opcode_e4.value), int(dut.iss_format_e4.value),
                              int(dut.iss_rm_e4.value))
        if int(dut.iss_obs_is_fire.value):
            op = self.live.get(int(dut.iss_obs_is_tag.value))
            if op is None or op.issued >= 0:
                self.wrong.append(f"cycle {cycle}: IS of an unknown or issued tag")
            else:
                op.issued = cycle
        if int(dut.iss_obs_wb_fire.value):
            op = self.live.get(int(dut.iss_obs_wb_tag.value))
            if op is None or op.written >= 0:
                self.wrong.append(f"cycle {cycle}: result write of an unknown or written tag")
            else:
                op.written = cycle
        if int(dut.retire_valid.value) and int(dut.retire_ready.value):
            self._report(cycle)

        # Transfer at the edge that ends this cycle
        op = self.offer
        if op is not None and int(dut.issue_ready.value):
            if op.tag in self.live:
                self.wrong.append(f"cycle {cycle}: tag {op.tag} reused while in flight")
            op.accepted = cycle
            op.seq = self.seq
            self.seq += 1
            self.live[op.tag] = op
            self.accepted.append(op)
            self.offer = None

    def _report(self, cycle):
        dut = self.dut
        tag = int(dut.retire_tag.value)
        op = self.live.pop(tag, None)
        if op is None:
            self.wrong.append(f"cycle {cycle}: report of tag {tag} that is not in flight")
            return
        trap = int(dut.retire_trap.value)
        op.report = (cycle, int(dut.retire_flags.value), trap, int(dut.retire_cause.value))
        for older in self.live.values():
            if older.seq < op.seq:
                self.wrong.append(f"cycle {cycle}: tag {tag} reported before older tag "
                                  f"{older.tag}")
        if trap:
            # Every younger operation is discarded, and issue waits for the
            # acknowledge.
            for younger in list(self.live.values()):
                younger.discarded = True
                self.live.pop(younger.tag)
            self.ack_at = cycle + 1

    # Program control
    def post(self, ops, after=0):
        for op in ops:
            op.at = max(op.at, self.cycle + after)
        self.pending += ops

    async def settle(self):
        """Wait until every posted operation is reported or discarded, and
        then until the pipeline is empty."""
        start = self.cycle
        while self.pending or self.offer is not None or self.live:
            assert self.cycle - start < WATCHDOG, \
                f"no progress by cycle {self.cycle}: {[op.note for op in self.live.values()]}"
            await RisingEdge(self.dut.clk)
        for _ in range(SETTLE):
            await RisingEdge(self.dut.clk)
        assert not self.wrong, "\n".join(self.wrong[:20])

    async def wait_issue(self, op):
        start = self.cycle
        while op.issued < 0:
            assert self.cycle - start < WATCHDOG, f"{op.note} never issued"
            await RisingEdge(self.dut.clk)

    async def run(self, ops):
        self.post(ops)
        await self.settle()


async def open_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


# ----------------------------------------------------------------------------
# Expectations
# ----------------------------------------------------------------------------
def expect_result(bench, op, latency, rounding):
    """A legal conversion writes its entry at the class latency, enters E4 at
    its offset with its own fields, and reports without a trap."""
    assert op.issued >= 0, f"{op.note}: never issued"
    assert op.written == op.issued + latency, \
        f"{op.note}: result write {op.written - op.issued} cycles after IS, wanted {latency}"
    e4 = bench.e4.get(op.issued + latency - E4_BEFORE_END)
    assert e4 == (op.opcode, op.fmt, rounding), \
        f"{op.note}: E4 at IS + {latency - E4_BEFORE_END} holds {e4}"
    assert op.report is not None and op.report[2] == 0, f"{op.note}: report {op.report}"
    assert op.report[0] >= op.written + 2, f"{op.note}: reported before its result"


def expect_illegal(op):
    assert op.issued >= 0, f"{op.note}: never issued"
    assert op.written < 0, f"{op.note}: illegal operation wrote a result"
    assert op.report is not None, f"{op.note}: no report"
    _, flags, trap, cause = op.report
    assert (flags, trap, cause) == (0, 1, CAUSE.ILL), f"{op.note}: report {op.report}"


def expect_waits(bench, op, first, last):
    """The operation waits in IS with its sources available from cycle first
    to cycle last, and issues in the cycle after."""
    assert op.issued == last + 1, f"{op.note}: IS at {op.issued}, wanted {last + 1}"
    missing = [cycle for cycle in range(first, last + 1) if cycle not in bench.stall]
    assert not missing, f"{op.note}: no structural stall in cycles {missing}"


# ----------------------------------------------------------------------------
# Decode
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_decode_formats(dut):
    """Every conversion opcode with every format code: the source formats of
    the operation table issue to the binary multiplier at the class latency,
    every other format traps as illegal with flags 0."""
    bench = await open_bench(dut)
    for opcode, legal in LEGAL_SOURCE.items():
        latency = LATENCY[conversion_class(opcode)]
        for fmt in range(8):
            op = convert(opcode, fmt, note=f"op {opcode:#04x} format {fmt}")
            await bench.run([op])
            if fmt in legal:
                expect_result(bench, op, latency, RM.RNE)
            else:
                expect_illegal(op)


@cocotb.test()
async def test_decode_rounding(dut):
    """Each rounding attribute reaches E4 with the conversion, DYN as the
    mode of the control register at issue, and attributes 5 and 6 trap as
    illegal."""
    bench = await open_bench(dut)
    mode = RM.RDN
    await bench.run([write_control(rounding=mode)])
    for opcode in LEGAL_SOURCE:
        fmt = LEGAL_SOURCE[opcode][-1]
        latency = LATENCY[conversion_class(opcode)]
        for rm in ROUNDING:
            op = convert(opcode, fmt, rm=rm, note=f"op {opcode:#04x} rm {rm}")
            await bench.run([op])
            expect_result(bench, op, latency, mode if rm == RM.DYN else rm)
        for rm in (5, 6):
            op = convert(opcode, fmt, rm=rm, note=f"op {opcode:#04x} rm {rm}")
            await bench.run([op])
            expect_illegal(op)


@cocotb.test()
async def test_registers(dut):
    """A conversion reads s0 and writes d. It waits for the producer of s0
    without a structural stall, ignores pending s1 and s2, and a reader of d
    issues at the conversion's latency."""
    bench = await open_bench(dut)
    for name, make in CONVERSIONS.items():
        latency = LATENCY[name]
        divide = Op(OP.DIV, FMT.D128, src0=3, src1=4, dst=20, note="divide writes s1, s2")
        producer = add(dst=10, note="producer of s0")
        conversion = make(src0=10, dst=11, note=f"{name} reads s0")
        conversion.src1 = conversion.src2 = 20
        reader = add(src0=11, src1=3, dst=12, note="reader of d")
        await bench.run([divide, producer, conversion, reader])
        assert conversion.issued == producer.issued + LATENCY["PIPE"], \
            f"{name}: IS {conversion.issued - producer.issued} cycles after its producer"
        early = [cycle for cycle in range(producer.issued + 1, conversion.issued)
                 if cycle in bench.stall]
        assert not early, f"{name}: structural stall while s0 was pending, cycles {early}"
        expect_result(bench, conversion, latency, RM.RNE)
        assert reader.issued == conversion.issued + latency, \
            f"{name}: reader IS {reader.issued - conversion.issued} cycles after it"

    # A source from the binary multiplier is due after the multiplier's
    # interval, so the conversion waits for the source alone.
    for name, make in CONVERSIONS.items():
        producer = bmul(dst=13, note="multiply writes s0")
        conversion = make(src0=13, dst=14, note=f"{name} behind its multiply")
        await bench.run([producer, conversion])
        assert conversion.issued == producer.issued + LATENCY["BMUL"]
        early = [cycle for cycle in range(producer.issued + 1, conversion.issued)
                 if cycle in bench.stall]
        assert not early, f"{name}: structural stall while s0 was pending, cycles {early}"


# ----------------------------------------------------------------------------
# Binary multiplier
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_after_multiplier(dut):
    """A conversion behind a BMUL, FMA or DCVT operation issues 7 cycles
    after it, with a structural stall in between."""
    bench = await open_bench(dut)
    for first_name, first_make in MUL_CLASSES.items():
        for name, make in CONVERSIONS.items():
            first = first_make(note=first_name)
            conversion = make(note=f"{name} behind {first_name}")
            await bench.run([first, conversion])
            expect_waits(bench, conversion, first.issued + 1, first.issued + MUL_INTERVAL - 1)
            expect_result(bench, conversion, LATENCY[name], RM.RNE)


@cocotb.test()
async def test_multiplier_held(dut):
    """A conversion holds the multiplier until its E4 cycle. The next BMUL,
    FMA, DCVT or conversion issues in that cycle and not before, while other
    units are free."""
    bench = await open_bench(dut)
    followers = {**MUL_CLASSES, **CONVERSIONS}
    for name, make in CONVERSIONS.items():
        for next_name, next_make in followers.items():
            conversion = make(note=name)
            follower = next_make(dst=15, note=f"{next_name} behind {name}")
            await bench.run([conversion, follower])
            expect_waits(bench, follower, conversion.issued + 1,
                         conversion.issued + offset(name) - 1)
            expect_result(bench, conversion, LATENCY[name], RM.RNE)
            assert follower.written == follower.issued + LATENCY[next_name]

        # Pipeline operations and the decimal units do not wait for it.
        conversion = make(note=name)
        others = [add(dst=16, note="add"), Op(OP.DIV, FMT.D64, src0=3, src1=4, dst=17,
                                               note="decimal divide")]
        await bench.run([conversion] + others)
        for step, other in enumerate(others, 1):
            assert other.issued == conversion.issued + step, \
                f"{other.note}: IS {other.issued - conversion.issued} cycles after {name}"


# ----------------------------------------------------------------------------
# E4 slot
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_e4_slot(dut):
    """The E4 cycle of a conversion is reserved: a pipeline operation that
    would reach E4 in it waits one cycle, and so does a conversion or a
    divide whose result would meet another engine result there."""
    bench = await open_bench(dut)
    for name, make in CONVERSIONS.items():
        k = offset(name)
        conversion = make(note=name)
        bench.post([conversion])
        await bench.wait_issue(conversion)
        adds = [add(dst=18 + step, note=f"add {step}") for step in range(4)]
        for item in adds:
            item.at = conversion.issued + k - 7
        bench.post(adds)
        await bench.settle()
        start = conversion.issued + k - 6
        wanted = [start, start + 1, start + 3, start + 4]
        assert [item.issued for item in adds] == wanted, \
            f"{name}: adds at {[item.issued - conversion.issued for item in adds]}"
        assert start + 2 in bench.stall, f"{name}: no structural stall in the reserved cycle"

    # A D128 divide (k 44) meets a conversion issued k apart in E4.
    for name, make in CONVERSIONS.items():
        k = offset(name)
        divide = Op(OP.DIV, FMT.D128, src0=3, src1=4, dst=20, note="D128 divide")
        bench.post([divide])
        await bench.wait_issue(divide)
        clash = divide.issued + offset("DDIV34") - k
        conversion = make(at=clash - 1, note=f"{name} into the divide's E4 cycle")
        bench.post([conversion])
        await bench.settle()
        expect_waits(bench, conversion, clash, clash)
        expect_result(bench, conversion, LATENCY[name], RM.RNE)

    # A D64 divide (k 24) is refused the conversion's E4 cycle.
    for name, make in CONVERSIONS.items():
        conversion = make(note=name)
        bench.post([conversion])
        await bench.wait_issue(conversion)
        clash = conversion.issued + offset(name) - offset("DDIV16")
        divide = Op(OP.DIV, FMT.D64, src0=3, src1=4, dst=21, at=clash - 1,
                    note="D64 divide into the conversion's E4 cycle")
        bench.post([divide])
        await bench.settle()
        expect_waits(bench, divide, clash, clash)
        expect_result(bench, conversion, LATENCY[name], RM.RNE)


# ----------------------------------------------------------------------------
# Completion buffer and traps
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_in_order_commit(dut):
    """A conversion keeps its entry until its result is written, so younger
    operations report after it and the buffer fills behind it."""
    bench = await open_bench(dut)
    for name, make in CONVERSIONS.items():
        latency = LATENCY[name]
        conversion = make(note=name)
        adds = [add(dst=16 + step % 8, note=f"add {step}") for step in range(16)]
        await bench.run([conversion] + adds)
        expect_result(bench, conversion, latency, RM.RNE)
        for step, item in enumerate(adds[:15], 1):
            assert item.issued == conversion.issued + step, f"{name}: {item.note} late"
            assert item.report[0] > conversion.report[0]
        last = adds[15]
        assert last.issued > conversion.written, \
            f"{name}: 16th add issued before the conversion's result, buffer not full"
        expect_waits(bench, last, conversion.issued + 16, last.issued - 1)


@cocotb.test()
async def test_traps(dut):
    """A conversion whose flags meet an enabled trap traps at the head and
    discards the younger operations. A conversion behind a trapping
    operation is discarded and writes nothing, and the multiplier is
    usable again after the acknowledge."""
    bench = await open_bench(dut)
    await bench.run([write_control(enables=NX)])
    for name, make in CONVERSIONS.items():
        conversion = make(flags=NX, note=f"{name} inexact")
        younger = add(dst=22, note="younger add")
        await bench.run([conversion, younger])
        assert conversion.written == conversion.issued + LATENCY[name]
        assert conversion.report[1:] == (NX, 1, CAUSE.NX), f"{name}: {conversion.report}"
        assert younger.discarded and younger.report is None

    for name, make in CONVERSIONS.items():
        older = add(flags=NX, dst=23, note="trapping add")
        conversion = make(note=f"{name} behind a trap")
        await bench.run([older, conversion])
        assert older.report[1:] == (NX, 1, CAUSE.NX)
        assert conversion.issued >= 0 and conversion.discarded
        assert conversion.written < 0, f"{name}: a cancelled conversion wrote its entry"
        multiply = bmul(note="multiply after the acknowledge")
        await bench.run([multiply])
        assert multiply.written == multiply.issued + LATENCY["BMUL"]
    await bench.run([write_control()])
