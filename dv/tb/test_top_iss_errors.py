# ============================================================================
# test_top_iss_errors.py : injected parity and residue errors in issue
# ============================================================================

from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from rdq_tb.encodings import CAUSE, DEFS, FMT, NX, OP, RM, control_value
from rdq_tb.operands import D64, D128, decimal_finite

PSRC_S0 = 1 << DEFS["RDQ_PSRC_S0"]
PSRC_S1 = 1 << DEFS["RDQ_PSRC_S1"]
PSRC_S2 = 1 << DEFS["RDQ_PSRC_S2"]
PSRC_ENTRY = 1 << DEFS["RDQ_PSRC_ENTRY"]
CHK_ADD = 1 << DEFS["RDQ_CHK_ADD"]
CHK_DMUL = 1 << DEFS["RDQ_CHK_DMUL"]
CHK_DDIV = 1 << DEFS["RDQ_CHK_DDIV"]
CHK_STORE = 1 << DEFS["RDQ_CHK_STORE"]
WORD_W = DEFS["RDQ_WORD_W"]
PAR_W = DEFS["RDQ_PAR_W"]
CR_FLAG_SHIFT = DEFS["RDQ_CR_FL_LO"]
HALF = (1 << 64) - 1


def parity(value):
    return sum(((value >> (WORD_W * word)) & ((1 << WORD_W) - 1)).bit_count() % 2 << word
               for word in range(PAR_W))


@dataclass
class Op:
    opcode: int
    fmt: int = FMT.D64
    src0: int = 0
    src1: int = 0
    src2: int = 0
    dst: int = 0
    host: int = 0
    rm: int = RM.RNE
    tag: int = -1


@dataclass
class Report:
    tag: int
    flags: int
    trap: int
    cause: int
    host: int


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    """Drives rdq_top directly, takes every report, accepts every memory
    request at once, answers a load two cycles later from its own memory
    and acknowledges a trap only when told to. Injection hooks run right
    after a rising edge, in the cycle named by the hook."""

    def __init__(self, dut):
        self.dut = dut
        self.iss = dut.u_iss
        self.cycle = 0
        self.queue = []
        self.reports = []
        self.issued = {}
        self.hooks = []
        self.next_tag = 0
        self.ack = False
        self.port1 = []
        self.port0 = []
        self.memory = {}
        self.loads = []
        self.deferred = []
        self.flushes = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("issue_valid", "issue_opcode", "issue_format", "issue_rm", "issue_src0",
                     "issue_src1", "issue_src2", "issue_dst", "issue_tag", "issue_host",
                     "trap_ack", "mrsp_valid", "mrsp_tag", "mrsp_data", "mrsp_error"):
            getattr(dut, name).value = 0
        dut.retire_ready.value = 1
        dut.mreq_ready.value = 1
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        cocotb.start_soon(self._loop())

    async def _loop(self):
        dut = self.dut
        while True:
            await Timer(1, unit="ns")
            for hook in list(self.hooks):
                if hook(self):
                    self.hooks.remove(hook)
            op = self.queue[0] if self.queue else None
            dut.issue_valid.value = int(op is not None)
            if op is not None:
                dut.issue_opcode.value = op.opcode
                dut.issue_format.value = op.fmt
                dut.issue_rm.value = op.rm
                dut.issue_src0.value = op.src0
                dut.issue_src1.value = op.src1
                dut.issue_src2.value = op.src2
                dut.issue_dst.value = op.dst
                dut.issue_host.value = op.host
                dut.issue_tag.value = op.tag
            dut.trap_ack.value = int(self.ack)
            self.ack = False
            answer = self.loads[0] if self.loads and self.loads[0][0] <= self.cycle else None
            dut.mrsp_valid.value = int(answer is not None)
            if answer is not None:
                self.loads.pop(0)
                dut.mrsp_tag.value = answer[1]
                dut.mrsp_data.value = answer[2]
                dut.mrsp_error.value = 0
            await ReadOnly()
            if op is not None and int(dut.issue_ready.value):
                self.queue.pop(0)
            if int(self.iss.iss_obs_is_fire.value):
                tag = int(self.iss.iss_obs_is_tag.value)
                self.issued[tag] = (self.cycle, int(self.iss.u_cb.cb_tail_q.value))
            if int(dut.retire_valid.value):
                self.reports.append(Report(int(dut.retire_tag.value), int(dut.retire_flags.value),
                                           int(dut.retire_trap.value), int(dut.retire_cause.value),
                                           int(dut.retire_host.value)))
            if int(self.iss.rf_wen1.value):
                self.port1.append((int(self.iss.rf_wdata1.value), int(self.iss.rf_wpar1.value)))
            if int(self.iss.rf_wen0.value):
                self.port0.append((self.cycle, int(self.iss.rf_waddr0.value),
                                   int(self.iss.rf_wdata0.value), int(self.iss.rf_wpar0.value)))
            if int(self.iss.iss_obs_dwb_fire.value):
                self.deferred.append(self.cycle)
            if int(self.iss.iss_flush.value):
                self.flushes.append(self.cycle)
            if (int(dut.mreq_valid.value) and int(dut.mreq_ready.value)
                    and not int(dut.mreq_write.value)):
                address = int(dut.mreq_addr.value)
                self.loads.append((self.cycle + 2, int(dut.mreq_tag.value),
                                   self.memory.get(address, 0)))
            await RisingEdge(dut.clk)
            self.cycle += 1

    def post(self, *ops):
        for op in ops:
            op.tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % 256
            self.queue.append(op)
        return ops[-1].tag

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def report_of(self, tag, limit=400):
        for _ in range(limit):
            for report in self.reports:
                if report.tag == tag:
                    return report
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"no report for tag {tag}")

    async def acknowledge(self):
        self.ack = True
        await self.wait(3)

    async def move_in(self, reg, value):
        self.post(Op(OP.MVHL, src0=reg, dst=reg, host=value & HALF),
                  Op(OP.MVHH, src0=reg, dst=reg, host=value >> 64))
        report = await self.report_of(self.next_tag - 1)
        assert not report.trap, f"setup move of r{reg} trapped: {report}"

    async def read_reg(self, reg):
        low = self.post(Op(OP.MVRL, src0=reg, dst=0))
        high = self.post(Op(OP.MVRH, src0=reg, dst=0))
        first = await self.report_of(low)
        second = await self.report_of(high)
        assert not first.trap and not second.trap, f"read of r{reg} trapped"
        return first.host | second.host << 64

    def at_stage(self, tag, offset, action):
        """Run action in the cycle offset cycles after the IS cycle of tag."""
        def hook(bench):
            if tag not in bench.issued:
                return False
            if bench.cycle == bench.issued[tag][0] + offset:
                action(bench, bench.issued[tag][1])
                return True
            return False
        self.hooks.append(hook)

    def when(self, condition, action):
        def hook(bench):
            if condition(bench):
                action(bench)
                return True
            return False
        self.hooks.append(hook)


async def open_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def flip_e1(source, word):
    """Flip one parity bit of an E1 operand flop in the E1 cycle."""
    def action(bench, _entry):
        flop = getattr(bench.iss.u_is, f"iss_par{source}_e1")
        flop.value = int(flop.value) ^ (1 << word)
    return action


def expect_error(report, cause, mask):
    assert report.trap == 1, f"no trap: {report}"
    assert report.cause == cause, f"cause {report.cause}, expected {cause}: {report}"
    assert report.host == mask, f"mask {report.host:#x}, expected {mask:#x}"
    assert report.flags == 0, f"flags {report.flags:#x} in an error report"


ONE = decimal_finite(D64, 0, 1, 0)
TWO = decimal_finite(D64, 0, 2, 0)
THREE = decimal_finite(D64, 0, 3, 0)
WIDE_ONE = decimal_finite(D128, 0, 1, 0)
WIDE_THREE = decimal_finite(D128, 0, 3, 0)
OLD = 0x1111_2222_3333_4444_5555_6666_7777_8888


async def setup(bench):
    await bench.move_in(1, ONE)
    await bench.move_in(2, TWO)
    await bench.move_in(3, THREE)
    await bench.move_in(4, WIDE_ONE)
    await bench.move_in(5, WIDE_THREE)
    await bench.move_in(9, OLD)
    await bench.move_in(10, OLD)


async def younger_discarded(bench, trap_tag, count=3):
    """Offer work behind a trap, then check that nothing behind the trap
    reports before the acknowledge and that work runs after it."""
    tags = [r.tag for r in bench.reports]
    place = len(tags) - 1 - tags[::-1].index(trap_tag)
    younger = bench.post(*[Op(OP.ADD, FMT.D64, src0=1, src1=1, dst=12) for _ in range(count)])
    await bench.wait(40)
    late = bench.reports[place + 1:]
    assert not late, f"reports behind the trap before the acknowledge: {late}"
    assert not int(bench.dut.issue_ready.value), "issue_ready high while a trap is outstanding"
    bench.queue.clear()
    await bench.acknowledge()
    after = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=13))
    report = await bench.report_of(after)
    assert not report.trap, f"work after the acknowledge trapped: {report}"
    return younger


# ----------------------------------------------------------------------------
# Operand parity in E1
# ----------------------------------------------------------------------------
# Source, words read and words not read, as the word table gives them
E1_CASES = [
    ("ADD D64", Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9), 0, (0, 1), (2, 3)),
    ("ADD D64", Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9), 1, (0, 1), (2, 3)),
    ("ADD D128", Op(OP.ADD, FMT.D128, src0=4, src1=5, dst=9), 1, (0, 1, 2, 3), ()),
    ("FMA D64", Op(OP.FMA, FMT.D64, src0=1, src1=2, src2=3, dst=9), 2, (0, 1), (2, 3)),
    ("MVHL", Op(OP.MVHL, src0=9, dst=9, host=5), 0, (2, 3), (0, 1)),
    ("MVHH", Op(OP.MVHH, src0=9, dst=9, host=5), 0, (0, 1), (2, 3)),
    ("MVRL", Op(OP.MVRL, src0=9, dst=0), 0, (0, 1), (2, 3)),
    ("MVRH", Op(OP.MVRH, src0=9, dst=0), 0, (2, 3), (0, 1)),
    ("CVTW D64", Op(OP.CVTW, FMT.D64, src0=1, dst=9), 0, (0, 1), (2, 3)),
    ("SCALEB D64", Op(OP.SCALEB, FMT.D64, src0=1, src1=7, dst=9, host=2), 1, (), (0, 1, 2, 3)),
]


@cocotb.test()
async def test_e1_operand_words(dut):
    """A flipped parity bit of a word the operation reads traps with PAR and
    the source's mask bit, and the destination keeps its old value. A flip
    in a word it does not read changes nothing."""
    bench = await open_bench(dut)
    await setup(bench)
    for name, template, source, read, unread in E1_CASES:
        for word in read:
            op = Op(**{**template.__dict__, "tag": -1})
            tag = bench.post(op)
            bench.at_stage(tag, 1, flip_e1(source, word))
            report = await bench.report_of(tag)
            expect_error(report, CAUSE.PAR, 1 << source)
            await younger_discarded(bench, tag)
            if op.dst == 9 and op.opcode != OP.MVRL:
                value = await bench.read_reg(9)
                assert value == OLD, f"{name}: r9 written by a trapped operation"
        for word in unread:
            op = Op(**{**template.__dict__, "tag": -1})
            tag = bench.post(op)
            bench.at_stage(tag, 1, flip_e1(source, word))
            report = await bench.report_of(tag)
            assert not report.trap, f"{name}: unread word {word} of source {source} trapped"
            await bench.move_in(9, OLD)


@cocotb.test()
async def test_e1_divide_before_early_commit(dut):
    """With the buffer empty and no trap enabled, a DIV D128 that finds a
    parity error in E1 traps with PAR and never writes port 1."""
    bench = await open_bench(dut)
    await setup(bench)
    await bench.wait(10)
    tag = bench.post(Op(OP.DIV, FMT.D128, src0=4, src1=5, dst=10))
    bench.at_stage(tag, 1, flip_e1(0, 3))
    report = await bench.report_of(tag)
    expect_error(report, CAUSE.PAR, PSRC_S0)
    await younger_discarded(bench, tag)
    await bench.wait(80)
    assert not bench.port1, f"the trapped divide wrote port 1: {bench.port1}"
    assert await bench.read_reg(10) == OLD, "r10 written by the trapped divide"

    # Without the fault the same divide commits early and writes port 1
    tag = bench.post(Op(OP.DIV, FMT.D128, src0=4, src1=5, dst=10))
    report = await bench.report_of(tag)
    assert not report.trap, f"fault-free divide trapped: {report}"
    assert bench.port1, "the fault-free divide did not commit early"
    for data, par in bench.port1:
        assert par == parity(data), "port 1 parity of a good divide is not the data's"


# ----------------------------------------------------------------------------
# Entry parity and masks
# ----------------------------------------------------------------------------
def force_entry(field, value):
    def action(bench, entry):
        getattr(bench.iss.u_cb.gen_entry[entry], field).value = Force(value)
        bench.forced = (entry, field)
    return action


def release(bench):
    entry, field = bench.forced
    getattr(bench.iss.u_cb.gen_entry[entry], field).value = Release()


@cocotb.test()
async def test_entry_parity(dut):
    """The words of retire_host are checked while the entry waits: a bad
    word 0 traps with PAR and mask ENTRY, a bad word 2 is not checked. The
    check is registered, so each compare waits behind an older decimal128
    multiply and its parity is damaged once its result is written."""
    bench = await open_bench(dut)
    await setup(bench)
    # Equal operands compare EQ, code 0, whose words all have parity 0
    bench.post(Op(OP.MUL, FMT.D128, src0=4, src1=5, dst=20))
    tag = bench.post(Op(OP.CMPQ, FMT.D64, src0=1, src1=1))
    bench.at_stage(tag, 10, force_entry("par_q", 0b0001))
    report = await bench.report_of(tag)
    release(bench)
    expect_error(report, CAUSE.PAR, PSRC_ENTRY)
    await younger_discarded(bench, tag)

    bench.post(Op(OP.MUL, FMT.D128, src0=4, src1=5, dst=20))
    tag = bench.post(Op(OP.CMPQ, FMT.D64, src0=1, src1=1))
    bench.at_stage(tag, 10, force_entry("par_q", 0b0100))
    report = await bench.report_of(tag)
    release(bench)
    assert not report.trap and report.host == 0, f"unchecked word 2 changed the report: {report}"


@cocotb.test()
async def test_entry_masks(dut):
    """A PAR mask traps at the head even before the result, a CHK mask with
    the result, PAR wins over CHK, and both win over an enabled flag."""
    bench = await open_bench(dut)
    await setup(bench)
    cases = [
        ("par_mask_q", PSRC_S1, Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9), CAUSE.PAR, PSRC_S1),
        ("par_mask_q", PSRC_S2 | PSRC_S0, Op(OP.MUL, FMT.D128, src0=4, src1=5, dst=9), CAUSE.PAR,
         PSRC_S2 | PSRC_S0),
        ("chk_mask_q", CHK_DMUL, Op(OP.MUL, FMT.D64, src0=1, src1=3, dst=9), CAUSE.CHK, CHK_DMUL),
        ("chk_mask_q", CHK_ADD, Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9), CAUSE.CHK, CHK_ADD),
    ]
    for field, value, template, cause, mask in cases:
        tag = bench.post(Op(**{**template.__dict__, "tag": -1}))
        bench.at_stage(tag, 1, force_entry(field, value))
        report = await bench.report_of(tag)
        release(bench)
        expect_error(report, cause, mask)
        await younger_discarded(bench, tag)
        assert await bench.read_reg(9) == OLD, f"r9 written by an entry with {field} {value:#x}"

    # Both masks, with the inexact trap enabled: PAR only
    bench.post(Op(OP.WRCR, host=control_value(NX, 0, RM.RNE)))
    tag = bench.post(Op(OP.DIV, FMT.D64, src0=1, src1=3, dst=9))
    bench.at_stage(tag, 1, force_entry("chk_mask_q", CHK_DDIV))
    bench.at_stage(tag, 2, lambda b, entry: setattr(
        b.iss.u_cb.gen_entry[entry].par_mask_q, "value", Force(PSRC_S1)))
    report = await bench.report_of(tag)
    bench.iss.u_cb.gen_entry[bench.forced[0]].par_mask_q.value = Release()
    release(bench)
    expect_error(report, CAUSE.PAR, PSRC_S1)
    await younger_discarded(bench, tag)
    bench.post(Op(OP.WRCR, host=control_value(0, 0, RM.RNE)))


# ----------------------------------------------------------------------------
# Residue check results
# ----------------------------------------------------------------------------
def pulse(net, value):
    """Force a check input for one cycle."""
    def action(bench, _entry):
        net.value = Force(value)
        bench.when(lambda b: True, lambda b: setattr(net, "value", Release()))
    return action


@cocotb.test()
async def test_residue_results(dut):
    """An engine check bit in E6 and the adder check in E8 trap with CHK and
    their mask. A bit raised in a cycle with no operation in E6 is ignored."""
    bench = await open_bench(dut)
    await setup(bench)
    # MUL D64 reaches E4 k cycles after IS, and E6 two cycles later
    k_dmul16 = DEFS["RDQ_K_DMUL16"]
    tag = bench.post(Op(OP.MUL, FMT.D64, src0=2, src1=3, dst=9))
    bench.at_stage(tag, k_dmul16 + 2, pulse(dut.eng_chk_e6, CHK_DMUL))
    report = await bench.report_of(tag)
    expect_error(report, CAUSE.CHK, CHK_DMUL)
    await younger_discarded(bench, tag)
    assert await bench.read_reg(9) == OLD, "r9 written by a failed multiply"

    # ADD: E8 is 8 cycles after IS
    tag = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9))
    bench.at_stage(tag, 8, pulse(dut.add_chk_e8, 1))
    report = await bench.report_of(tag)
    expect_error(report, CAUSE.CHK, CHK_ADD)
    await younger_discarded(bench, tag)

    # A check bit with nothing in E6 is not taken
    tag = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9))
    bench.at_stage(tag, 10, pulse(dut.eng_chk_e6, CHK_DMUL))
    report = await bench.report_of(tag)
    assert not report.trap, f"a check bit outside E6 trapped: {report}"
    await bench.wait(10)
    tag = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9))
    report = await bench.report_of(tag)
    assert not report.trap, f"a stale check bit trapped a later operation: {report}"


# ----------------------------------------------------------------------------
# Deferred errors
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_deferred_divide(dut):
    """An early-committed divide whose check fails at E8 completes its report
    as CHK with mask DDIV, writes its register with every parity bit
    inverted, adds no sticky flag, and the reports of operations committed
    behind it follow it."""
    bench = await open_bench(dut)
    await setup(bench)
    k_ddiv16 = DEFS["RDQ_K_DDIV16"]
    tag = bench.post(Op(OP.DIV, FMT.D64, src0=1, src1=3, dst=10))
    behind = [bench.post(Op(OP.MVHL, src0=11, dst=11, host=index)) for index in range(3)]
    bench.at_stage(tag, k_ddiv16 + 2, pulse(dut.eng_chk_e6, CHK_DDIV))
    report = await bench.report_of(tag)
    expect_error(report, CAUSE.CHK, CHK_DDIV)
    assert bench.port1, "the divide did not commit early, so the deferred rule is not reached"
    data, par = bench.port1[-1]
    assert par == parity(data) ^ 0xF, "port 1 parity of the failed divide is not inverted"
    # The moves finish long before the divide leaves E8, so they committed
    # behind it and report after it.
    await bench.report_of(behind[-1])
    later = [r for r in bench.reports if r.tag in behind]
    assert len(later) == len(behind), f"moves committed behind the divide are missing: {later}"
    assert all(not r.trap for r in later), f"operations committed behind it changed: {later}"
    order = [r.tag for r in bench.reports]
    assert all(order.index(t) > order.index(tag) for t in [r.tag for r in later])
    await younger_discarded(bench, behind[-1])
    control = bench.post(Op(OP.RDCR))
    sticky = (await bench.report_of(control)).host >> CR_FLAG_SHIFT & 0x1F
    assert not sticky & NX, "the failed divide set the sticky inexact flag"


@cocotb.test()
async def test_deferred_store(dut):
    """A store whose completion buffer entry holds bad parity in word 0
    commits with it, the register file drops it with rf_st_error, and its
    report completes as CHK with mask STORE. An operation not yet committed
    is discarded."""
    bench = await open_bench(dut)
    await setup(bench)
    store = bench.post(Op(OP.ST, FMT.D64, src0=1, host=0x100))
    younger = bench.post(Op(OP.MUL, FMT.D128, src0=4, src1=5, dst=10))

    # The error input is shared with the register file checker, so the
    # error is made by the register file itself and not forced.
    bench.at_stage(store, 1, force_entry("par_q", parity(ONE) ^ 0b0001))
    report = await bench.report_of(store)
    release(bench)
    expect_error(report, CAUSE.CHK, CHK_STORE)
    await bench.wait(60)
    assert not [r for r in bench.reports if r.tag == younger], "the younger multiply reported"
    bench.queue.clear()
    await bench.acknowledge()
    assert await bench.read_reg(10) == OLD, "r10 written by a discarded multiply"


# ----------------------------------------------------------------------------
# Load parity
# ----------------------------------------------------------------------------
LOADED = 0x0123_4567_89AB_CDEF_FEDC_BA98_7654_3210


def flip_load_parity(word):
    """Flip one bit of ldq_wb_par in the cycle of the registered load
    response. The register file side forms this parity in rdq_top in this
    branch, so the net is forced there."""
    def condition(bench):
        if not int(bench.dut.ldq_wb_valid.value):
            return False
        good = int(bench.dut.ldq_wb_par.value)
        bench.dut.ldq_wb_par.value = Force(good ^ (1 << word))
        bench.when(lambda b: True, lambda b: setattr(b.dut.ldq_wb_par, "value", Release()))
        return True
    return condition


@cocotb.test()
async def test_load_parity(dut):
    """A load response with a bad parity bit in word 0 is written with that
    parity through port 0, and a reader of word 0 traps with PAR and mask
    S0. The same load without the fault reads back unchanged."""
    bench = await open_bench(dut)
    await setup(bench)
    bench.memory[0x200] = LOADED
    load = bench.post(Op(OP.LD, FMT.D128, dst=14, host=0x200))
    reader = bench.post(Op(OP.MVRL, src0=14, dst=0))
    bench.hooks.append(flip_load_parity(0))
    report = await bench.report_of(load)
    assert not report.trap, f"the load itself trapped: {report}"
    writes = [w for w in bench.port0 if w[1] == 14]
    assert writes, "the load did not write r14 through port 0"
    _, _, data, par = writes[-1]
    assert data == LOADED, f"r14 written with {data:#x}"
    assert par == parity(LOADED) ^ 1, f"port 0 parity {par:#x} of the load, wanted word 0 bad"
    report = await bench.report_of(reader)
    expect_error(report, CAUSE.PAR, PSRC_S0)
    await younger_discarded(bench, reader)

    # Without the fault the same load and read report the loaded low half
    load = bench.post(Op(OP.LD, FMT.D128, dst=14, host=0x200))
    assert not (await bench.report_of(load)).trap
    assert await bench.read_reg(14) == LOADED


# ----------------------------------------------------------------------------
# Deferred errors against other traps and commits
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_deferred_during_trap(dut):
    """A divide that fails its check while the trap of a younger operation
    is outstanding completes its report as CHK with mask DDIV ahead of that
    trap's report, and one trap_ack releases issue."""
    bench = await open_bench(dut)
    await setup(bench)
    k_ddiv16 = DEFS["RDQ_K_DDIV16"]
    divide = bench.post(Op(OP.DIV, FMT.D64, src0=1, src1=3, dst=10))
    younger = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=9))
    bench.at_stage(younger, 1, flip_e1(1, 0))
    bench.at_stage(divide, k_ddiv16 + 2, pulse(dut.eng_chk_e6, CHK_DDIV))
    trap = await bench.report_of(younger)
    expect_error(trap, CAUSE.PAR, PSRC_S1)
    report = await bench.report_of(divide)
    expect_error(report, CAUSE.CHK, CHK_DDIV)
    assert len(bench.deferred) == 1, f"divide results left E8 in cycles {bench.deferred}"
    assert bench.flushes and bench.flushes[0] < bench.deferred[0], (
        f"flushes {bench.flushes}: the younger trap was not taken before the divide's error")
    order = [r.tag for r in bench.reports]
    assert order.index(divide) < order.index(younger), f"report order {order[-4:]}"
    assert bench.port1, "the divide did not commit early"
    data, par = bench.port1[-1]
    assert par == parity(data) ^ 0xF, "port 1 parity of the failed divide is not inverted"

    # Both traps are outstanding until one acknowledge
    blocked = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=1, dst=12))
    await bench.wait(30)
    assert not int(dut.issue_ready.value), "issue_ready high before the acknowledge"
    assert not [r for r in bench.reports if r.tag == blocked], "an operation issued before the ack"
    bench.queue.clear()
    await bench.acknowledge()
    after = bench.post(Op(OP.ADD, FMT.D64, src0=1, src1=2, dst=13))
    report = await bench.report_of(after, limit=60)
    assert not report.trap, f"work after the single acknowledge trapped: {report}"
    assert await bench.read_reg(9) == OLD, "r9 written by the trapped add"


@cocotb.test()
async def test_deferred_with_commit(dut):
    """A divide fails its check in a cycle in which a done move waits at the
    head. The move does not commit and never reports, every register keeps
    the value of the last move that reported, and only the moves that
    reported before the error changed a register."""
    bench = await open_bench(dut)
    await setup(bench)
    for reg in range(16, 32):
        await bench.move_in(reg, OLD)
    k_ddiv16 = DEFS["RDQ_K_DDIV16"]
    bench.port0.clear()
    divide = bench.post(Op(OP.DIV, FMT.D64, src0=1, src1=3, dst=10))
    moves = [bench.post(Op(OP.MVHL, src0=16 + index % 16, dst=16 + index % 16, host=index + 1))
             for index in range(k_ddiv16 + 12)]
    bench.at_stage(divide, k_ddiv16 + 2, pulse(dut.eng_chk_e6, CHK_DDIV))
    report = await bench.report_of(divide)
    expect_error(report, CAUSE.CHK, CHK_DDIV)
    await bench.wait(40)
    bench.queue.clear()
    assert len(bench.deferred) == 1, f"divide results left E8 in cycles {bench.deferred}"
    error_cycle = bench.deferred[0]

    # The oldest move without a report was done before the error cycle, so
    # it would have committed in that cycle.
    reported = {r.tag for r in bench.reports}
    committed = [tag for tag in moves if tag in reported]
    assert committed and len(committed) < len(moves), "no move on each side of the error"
    assert moves[:len(committed)] == committed, "moves reported out of order"
    head = moves[len(committed)]
    assert head in bench.issued, "the move at the head never issued"
    assert bench.issued[head][0] + 9 <= error_cycle, (
        f"move issued in cycle {bench.issued[head][0]} was not done by cycle {error_cycle}")
    assert not [w for w in bench.port0 if w[0] == error_cycle], "a register written in the error cycle"
    await bench.acknowledge()

    # Registers follow the moves that reported, in program order
    expected = {reg: OLD for reg in range(16, 32)}
    for index, tag in enumerate(moves):
        if tag in reported:
            reg = 16 + index % 16
            expected[reg] = (OLD & ~HALF) | (index + 1)
    for reg, value in expected.items():
        got = await bench.read_reg(reg)
        assert got == value, f"r{reg} holds {got:#x}, wanted {value:#x}"
