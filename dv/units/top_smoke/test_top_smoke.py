# ============================================================================
# test_top_smoke.py : directed smoke test of rdq_top
# ============================================================================
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------
OP_ADD = 0x00
OP_SUB = 0x01
OP_MVHL = 0x20
OP_MVHH = 0x21
OP_MVRL = 0x22
OP_MVRH = 0x23
OP_RDCR = 0x30
OP_WRCR = 0x31
OP_UNKNOWN = 0x3F

FMT_D64 = 1
FMT_D128 = 2
FMT_B128 = 4

RM_RNE = 0
RM_DYN = 7

CAUSE_NONE = 0
CAUSE_NX = 5
CAUSE_ILL = 6

MASK64 = (1 << 64) - 1

# decimal128 with exponent 0 and a one-digit coefficient: the declet of a
# value below 10 is the value itself.
D128_ONE = 0x2208_0000_0000_0000_0000_0000_0000_0001
D128_TWO = 0x2208_0000_0000_0000_0000_0000_0000_0002
D128_THREE = 0x2208_0000_0000_0000_0000_0000_0000_0003
D128_FOUR = 0x2208_0000_0000_0000_0000_0000_0000_0004
D128_EIGHT = 0x2208_0000_0000_0000_0000_0000_0000_0008

# decimal64 1 and 2, 1 - 2 = -1
D64_ONE = 0x2238_0000_0000_0001
D64_TWO = 0x2238_0000_0000_0002
D64_MINUS_ONE = 0xA238_0000_0000_0001

# binary128 1.0, 2.0 and 3.0
B128_ONE = 0x3FFF_0000_0000_0000_0000_0000_0000_0000
B128_TWO = 0x4000_0000_0000_0000_0000_0000_0000_0000
B128_THREE = 0x4000_8000_0000_0000_0000_0000_0000_0000

PIPE_LATENCY = 8


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.reports = []
        self.issue_cycle = {}
        self.accept_cycle = {}
        self.wb_cycle = {}
        self.offer_cycle = {}
        self.stall_cycles = set()
        self.cycle = 0
        self.next_tag = 1

    def idle_inputs(self):
        dut = self.dut
        dut.issue_valid.value = 0
        dut.issue_opcode.value = 0
        dut.issue_format.value = 0
        dut.issue_rm.value = 0
        dut.issue_src0.value = 0
        dut.issue_src1.value = 0
        dut.issue_src2.value = 0
        dut.issue_dst.value = 0
        dut.issue_tag.value = 0
        dut.issue_host.value = 0
        dut.retire_ready.value = 1
        dut.trap_ack.value = 0
        dut.mreq_ready.value = 1
        dut.mrsp_valid.value = 0
        dut.mrsp_tag.value = 0
        dut.mrsp_data.value = 0
        dut.mrsp_error.value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.obs_is_fire.value):
                self.issue_cycle[int(dut.obs_is_tag.value)] = self.cycle
            if int(dut.obs_wb_fire.value):
                self.wb_cycle[int(dut.obs_wb_tag.value)] = self.cycle
            if int(dut.obs_stall_struct.value):
                self.stall_cycles.add(self.cycle)
            if int(dut.retire_valid.value):
                self.offer_cycle.setdefault(int(dut.retire_tag.value), self.cycle)
            if int(dut.retire_valid.value) and int(dut.retire_ready.value):
                self.reports.append(
                    dict(
                        tag=int(dut.retire_tag.value),
                        flags=int(dut.retire_flags.value),
                        trap=int(dut.retire_trap.value),
                        cause=int(dut.retire_cause.value),
                        host=int(dut.retire_host.value),
                    )
                )

    async def reset(self):
        dut = self.dut
        self.idle_inputs()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def issue(self, opcode, fmt=FMT_D128, rm=RM_RNE, src0=0, src1=0, src2=0,
                    dst=0, host=0):
        """Offer one operation and hold it until it is taken. Returns its tag."""
        dut = self.dut
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) & 0xFF
        dut.issue_valid.value = 1
        dut.issue_opcode.value = opcode
        dut.issue_format.value = fmt
        dut.issue_rm.value = rm
        dut.issue_src0.value = src0
        dut.issue_src1.value = src1
        dut.issue_src2.value = src2
        dut.issue_dst.value = dst
        dut.issue_tag.value = tag
        dut.issue_host.value = host
        while True:
            await RisingEdge(dut.clk)
            if int(dut.issue_ready.value):
                break
        self.accept_cycle[tag] = self.cycle + 1
        dut.issue_valid.value = 0
        return tag

    async def wait_reports(self, count, limit=400):
        for _ in range(limit):
            if len(self.reports) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{len(self.reports)} reports after {limit} cycles, expected {count}")

    async def set_reg(self, reg, value):
        await self.issue(OP_MVHL, dst=reg, host=value & MASK64)
        await self.issue(OP_MVHH, dst=reg, host=value >> 64)

    async def read_reg(self, reg):
        """Issue MVRL and MVRH of a register and return the two tags."""
        low = await self.issue(OP_MVRL, src0=reg)
        high = await self.issue(OP_MVRH, src0=reg)
        return low, high

    def report(self, tag):
        found = [r for r in self.reports if r["tag"] == tag]
        assert len(found) == 1, f"tag {tag}: {len(found)} reports"
        return found[0]

    def reported(self, tag):
        return any(r["tag"] == tag for r in self.reports)

    def check_plain(self, tag, host=0, flags=0):
        rep = self.report(tag)
        assert rep["trap"] == 0 and rep["cause"] == CAUSE_NONE, f"tag {tag}: {rep}"
        assert rep["flags"] == flags, f"tag {tag}: flags {rep['flags']:#x}, expected {flags:#x}"
        assert rep["host"] == host, f"tag {tag}: host {rep['host']:#x}, expected {host:#x}"

    def check_value(self, tags, value):
        low, high = tags
        self.check_plain(low, host=value & MASK64)
        self.check_plain(high, host=value >> 64)


async def start(dut):
    bench = Bench(dut)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    cocotb.start_soon(bench.monitor())
    await bench.reset()
    return bench


def check_order(bench):
    tags = [r["tag"] for r in bench.reports]
    assert tags == sorted(tags), f"reports out of order: {tags}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_ready(dut):
    """issue_ready is low in reset and in the first cycle after release."""
    bench = Bench(dut)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    bench.idle_inputs()
    dut.issue_valid.value = 1
    dut.issue_opcode.value = OP_MVHL
    dut.issue_tag.value = 0x55
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    assert int(dut.issue_ready.value) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    ready = []
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        ready.append(int(dut.issue_ready.value))
    # Two cycles in the synchronizer, one more with ready low
    assert ready == [0, 0, 1], f"issue_ready after release: {ready}"


@cocotb.test()
async def test_moves(dut):
    """MVHL/MVHH build a register in both orders, MVRL/MVRH read it back."""
    bench = await start(dut)
    value_a = 0x0123_4567_89AB_CDEF_FEDC_BA98_7654_3210
    value_b = 0xDEAD_BEEF_0000_1111_2222_3333_CAFE_F00D
    await bench.set_reg(3, value_a)
    tags_a = await bench.read_reg(3)
    # High half first, then low half, with a read between them
    await bench.issue(OP_MVHH, dst=7, host=value_b >> 64)
    between = await bench.read_reg(7)
    await bench.issue(OP_MVHL, dst=7, host=value_b & MASK64)
    tags_b = await bench.read_reg(7)
    await bench.wait_reports(bench.next_tag - 1)
    bench.check_value(tags_a, value_a)
    bench.check_value(between, (value_b >> 64) << 64)
    bench.check_value(tags_b, value_b)
    check_order(bench)


@cocotb.test()
async def test_control_register(dut):
    """WRCR then RDCR returns the written fields. Other bits read as 0."""
    bench = await start(dut)
    written = 0xFFFF_0000_0002_1F11
    expected = 0x0002_1F11
    write = await bench.issue(OP_WRCR, host=written)
    read = await bench.issue(OP_RDCR)
    clear = await bench.issue(OP_WRCR, host=0)
    read_clear = await bench.issue(OP_RDCR)
    await bench.wait_reports(4)
    bench.check_plain(write)
    bench.check_plain(read, host=expected)
    bench.check_plain(clear)
    bench.check_plain(read_clear, host=0)
    check_order(bench)


@cocotb.test()
async def test_illegal_trap(dut):
    """An unknown opcode traps ILL. Operations offered behind it are discarded
    up to the trap, and the one held at the port is taken after trap_ack."""
    bench = await start(dut)
    before = await bench.issue(OP_MVHL, dst=1, host=0x1234)
    bad = await bench.issue(OP_UNKNOWN, dst=2)

    stream = []

    async def offer_stream():
        for number in range(12):
            stream.append(await bench.issue(OP_MVHL, dst=2, host=0x100 + number))

    stream_task = cocotb.start_soon(offer_stream())
    await bench.wait_reports(2)
    trap_cycle = bench.cycle
    bench.check_plain(before)
    rep = bench.report(bad)
    assert rep["trap"] == 1 and rep["cause"] == CAUSE_ILL and rep["flags"] == 0, rep
    assert rep["host"] == 0, rep

    # Issue is held until the acknowledge
    for _ in range(10):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.issue_ready.value) == 0, "issue_ready high before trap_ack"
    await RisingEdge(dut.clk)
    dut.trap_ack.value = 1
    await RisingEdge(dut.clk)
    dut.trap_ack.value = 0
    ack_cycle = bench.cycle
    await stream_task

    # Only the operations taken after the acknowledge report, in order
    taken_before = [tag for tag in stream if bench.accept_cycle[tag] <= trap_cycle]
    taken_after = [tag for tag in stream if bench.accept_cycle[tag] > ack_cycle]
    assert taken_before, "no operation was taken between the illegal one and its trap"
    assert len(taken_before) + len(taken_after) == len(stream), bench.accept_cycle
    await bench.wait_reports(2 + len(taken_after))
    for tag in taken_before:
        assert not bench.reported(tag), f"discarded tag {tag} reported"
    for tag in taken_after:
        bench.check_plain(tag)

    # The register written before the trap is kept, the last move wins after
    after = await bench.read_reg(1)
    last = await bench.read_reg(2)
    illegal_rm = await bench.issue(OP_MVHL, rm=5, dst=4, host=1)
    await bench.wait_reports(2 + len(taken_after) + 5)
    bench.check_value(after, 0x1234)
    bench.check_value(last, 0x100 + len(stream) - 1)
    rep = bench.report(illegal_rm)
    assert rep["trap"] == 1 and rep["cause"] == CAUSE_ILL, rep
    check_order(bench)


@cocotb.test()
async def test_add_chain(dut):
    """Dependent adds issue exactly 8 cycles apart and give the right sums."""
    bench = await start(dut)
    await bench.set_reg(1, D128_ONE)
    await bench.set_reg(2, D128_TWO)
    add_a = await bench.issue(OP_ADD, fmt=FMT_D128, src0=1, src1=2, dst=3)
    add_b = await bench.issue(OP_ADD, fmt=FMT_D128, src0=3, src1=1, dst=4)
    add_c = await bench.issue(OP_ADD, fmt=FMT_D128, src0=4, src1=4, dst=5)
    sums = [await bench.read_reg(reg) for reg in (3, 4, 5)]

    # binary128 and decimal64 beside it
    await bench.set_reg(8, B128_ONE)
    await bench.set_reg(9, B128_TWO)
    add_bin = await bench.issue(OP_ADD, fmt=FMT_B128, src0=8, src1=9, dst=10)
    await bench.set_reg(11, D64_ONE)
    await bench.set_reg(12, D64_TWO)
    sub_dec = await bench.issue(OP_SUB, fmt=FMT_D64, src0=11, src1=12, dst=13)
    rest = [await bench.read_reg(reg) for reg in (10, 13)]

    await bench.wait_reports(bench.next_tag - 1)
    check_order(bench)
    for tag in (add_a, add_b, add_c, add_bin, sub_dec):
        bench.check_plain(tag)
    bench.check_value(sums[0], D128_THREE)
    bench.check_value(sums[1], D128_FOUR)
    bench.check_value(sums[2], D128_EIGHT)
    bench.check_value(rest[0], B128_THREE)
    bench.check_value(rest[1], D64_MINUS_ONE)

    # Latency: result written 8 cycles after issue, dependents 8 apart
    for tag in (add_a, add_b, add_c, add_bin, sub_dec):
        assert bench.wb_cycle[tag] - bench.issue_cycle[tag] == PIPE_LATENCY, tag
    assert bench.issue_cycle[add_b] - bench.issue_cycle[add_a] == PIPE_LATENCY
    assert bench.issue_cycle[add_c] - bench.issue_cycle[add_b] == PIPE_LATENCY


@cocotb.test()
async def test_dynamic_rounding(dut):
    """rm 7 takes the mode of the control register. 1 + 1E-40 in decimal64
    is inexact, rounded up under RUP and truncated under RTZ."""
    bench = await start(dut)
    # decimal64 1E-40: biased exponent 358 = 0x166, coefficient 1
    tiny = ((0x166 >> 8) << 61) | ((0x166 & 0xFF) << 50) | 1
    await bench.set_reg(1, D64_ONE)
    await bench.set_reg(2, tiny)
    await bench.issue(OP_WRCR, host=0x2 << 16)
    up = await bench.issue(OP_ADD, fmt=FMT_D64, rm=RM_DYN, src0=1, src1=2, dst=3)
    await bench.issue(OP_WRCR, host=0x1 << 16)
    down = await bench.issue(OP_ADD, fmt=FMT_D64, rm=RM_DYN, src0=1, src1=2, dst=4)
    read = await bench.issue(OP_RDCR)
    up_tags = await bench.read_reg(3)
    down_tags = await bench.read_reg(4)
    await bench.wait_reports(bench.next_tag - 1)
    check_order(bench)
    nx = 0x01
    bench.check_plain(up, flags=nx)
    bench.check_plain(down, flags=nx)
    # Sticky inexact from both adds, rounding mode RTZ
    bench.check_plain(read, host=(nx << 8) | (0x1 << 16))
    # 1.000000000000001 (RUP) and 1.000000000000000 (RTZ), exponent -15
    exp_field = 398 - 15
    head = ((exp_field >> 8) << 61) | (1 << 58) | ((exp_field & 0xFF) << 50)
    # coefficient 1000000000000001: declets 001 000 000 000 000 001 with the
    # leading digit 1 in the combination field
    up_value = head | 1
    down_value = head
    bench.check_value(up_tags, up_value)
    bench.check_value(down_tags, down_value)


@cocotb.test()
async def test_back_to_back(dut):
    """Independent adds issue one per cycle, with the retire port stalled at
    random, and every report arrives once, in order."""
    bench = await start(dut)
    await bench.set_reg(1, D128_ONE)
    await bench.set_reg(2, D128_TWO)

    async def stall_retire():
        pattern = [1, 0, 0, 1, 1, 0, 1, 0, 0, 0, 1, 1, 1]
        step = 0
        while True:
            await RisingEdge(dut.clk)
            dut.retire_ready.value = pattern[step % len(pattern)]
            step += 1

    stall = cocotb.start_soon(stall_retire())
    adds = []
    for number in range(24):
        adds.append(await bench.issue(OP_ADD, fmt=FMT_D128, src0=1, src1=2,
                                      dst=3 + number % 20))
    await bench.wait_reports(bench.next_tag - 1, limit=800)
    stall.cancel()
    dut.retire_ready.value = 1
    check_order(bench)
    for tag in adds:
        bench.check_plain(tag)
        assert bench.wb_cycle[tag] - bench.issue_cycle[tag] == PIPE_LATENCY, tag
    cycles = [bench.issue_cycle[tag] for tag in adds]
    assert cycles == list(range(cycles[0], cycles[0] + len(adds))), cycles
    last = await bench.read_reg(3 + 23 % 20)
    await bench.wait_reports(bench.next_tag - 1)
    bench.check_value(last, D128_THREE)


@cocotb.test()
async def test_flag_trap(dut):
    """An inexact add with the inexact trap enabled traps NX and writes no
    register and no sticky flag. A WRCR with rounding field 5 traps ILL."""
    bench = await start(dut)
    tiny = ((0x166 >> 8) << 61) | ((0x166 & 0xFF) << 50) | 1
    await bench.set_reg(1, D64_ONE)
    await bench.set_reg(2, tiny)
    enable_nx = await bench.issue(OP_WRCR, host=0x01)
    inexact = await bench.issue(OP_ADD, fmt=FMT_D64, src0=1, src1=2, dst=3)
    await bench.wait_reports(bench.next_tag - 1)
    rep = bench.report(inexact)
    assert rep["trap"] == 1 and rep["cause"] == CAUSE_NX and rep["flags"] == 0x01, rep
    bench.check_plain(enable_nx)

    await RisingEdge(dut.clk)
    dut.trap_ack.value = 1
    await RisingEdge(dut.clk)
    dut.trap_ack.value = 0

    read = await bench.issue(OP_RDCR)
    kept = await bench.read_reg(3)
    bad_write = await bench.issue(OP_WRCR, host=0x5 << 16)
    await bench.wait_reports(bench.next_tag - 1)
    bench.check_plain(read, host=0x01)
    bench.check_value(kept, 0)
    rep = bench.report(bad_write)
    assert rep["trap"] == 1 and rep["cause"] == CAUSE_ILL, rep

    await RisingEdge(dut.clk)
    dut.trap_ack.value = 1
    await RisingEdge(dut.clk)
    dut.trap_ack.value = 0
    read_again = await bench.issue(OP_RDCR)
    await bench.wait_reports(bench.next_tag - 1)
    bench.check_plain(read_again, host=0x01)
    check_order(bench)


@cocotb.test()
async def test_wrcr_stall_struct(dut):
    """obs_stall_struct is high while a WRCR waits for the completion buffer
    to drain, and while an operation waits behind the uncommitted WRCR."""
    bench = await start(dut)
    await bench.set_reg(1, D128_ONE)
    await bench.set_reg(2, D128_TWO)
    await bench.wait_reports(4)
    add = await bench.issue(OP_ADD, src0=1, src1=2, dst=3)
    write = await bench.issue(OP_WRCR, host=0)
    read = await bench.issue(OP_MVRL, src0=1)
    await bench.wait_reports(7)
    bench.check_plain(write)
    bench.check_plain(read, host=D128_ONE & MASK64)

    # The WRCR is in IS from the cycle after the add issues and waits for
    # the add to commit. The move is in IS from the cycle after the WRCR
    # issues and waits for the WRCR to commit.
    add_is = bench.issue_cycle[add]
    write_is = bench.issue_cycle[write]
    read_is = bench.issue_cycle[read]
    assert write_is - add_is > PIPE_LATENCY, (add_is, write_is)
    assert read_is - write_is > PIPE_LATENCY, (write_is, read_is)
    waits = list(range(add_is + 1, write_is)) + list(range(write_is + 1, read_is))
    missing = [cycle for cycle in waits if cycle not in bench.stall_cycles]
    assert not missing, f"obs_stall_struct low in waiting cycles {missing}"
    assert write_is not in bench.stall_cycles and read_is not in bench.stall_cycles


@cocotb.test()
async def test_report_timing(dut):
    """With retire_ready high, an operation that commits in the cycle after
    its pipeline write is offered two cycles after that commit, and reports
    that are complete together leave one per cycle."""
    bench = await start(dut)
    await bench.set_reg(1, D128_ONE)
    await bench.set_reg(2, D128_TWO)
    await bench.wait_reports(4)
    await ClockCycles(dut.clk, 4)
    single = await bench.issue(OP_ADD, src0=1, src1=2, dst=3)
    await bench.wait_reports(5)
    assert bench.offer_cycle[single] == bench.wb_cycle[single] + 3, \
        (bench.wb_cycle[single], bench.offer_cycle[single])

    burst = []
    for number in range(6):
        burst.append(await bench.issue(OP_ADD, src0=1, src1=2, dst=4 + number))
    await bench.wait_reports(11)
    offers = [bench.offer_cycle[tag] for tag in burst]
    writes = [bench.wb_cycle[tag] for tag in burst]
    assert offers == [cycle + 3 for cycle in writes], (writes, offers)
    assert offers == list(range(offers[0], offers[0] + len(burst))), offers
    check_order(bench)
