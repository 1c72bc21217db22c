# ============================================================================
# bench.py : top-level bench, cycle loop and reset control
# ============================================================================

import logging
import os
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from rdq_model import Model
from rdq_model.seeding import run_seed, seed_key, seed_origin

from .agents import (SIZE_BYTES, IssueDriver, L1Model, RetireMonitor, TrapAckDriver, read,
                     read_bytes)
from .checkers import LatencyMonitor, Scoreboard, producer_text
from .encodings import NREG, OP
from .program import read_control, read_out

CLOCK_PERIOD_PS = 2352

# The first edge that sees rst_n high moves the first synchronizer flop, the
# next releases the internal reset, and ready rises one cycle after that.
RESET_TO_READY = 2

WATCHDOG_CYCLES = 400
TRACE = os.environ.get("RDQ_TRACE", "0") == "1"
ERROR_LIMIT = 200

# A synthesized netlist keeps no observation nets, so a netlist run leaves
# out the checks that read them: class latencies, the issue queue count and
# a trap seen by the drop of issue_ready.
NETLIST = os.environ.get("RDQ_NETLIST", "0") == "1"


def scaled(name, default):
    return int(os.environ.get(name, default))


# Operations shared by the random tests; the suite's run time scales with it.
# The seed sweep runs the random tests at the longer SWEEP_LENGTH.
RANDOM_OPS = scaled("RDQ_RANDOM_OPS", 6000)
SWEEP_LENGTH = 20000


async def open_bench(dut, name, gap=0.0, ready=1.0, ack_delay=(0, 6),
                     random_input_cycles=0, ack_mode="report", early_delay=(0, 4)):
    """Bench seeded from the test name and the run seed, out of reset and idle."""
    bench = Bench(dut, seed_key(f"{name}/bench"))
    bench.issue.gap = gap
    bench.retire.ready_probability = ready
    bench.trap.delay = ack_delay
    bench.trap.mode = ack_mode
    bench.trap.early_delay = early_delay
    await bench.start(random_input_cycles=random_input_cycles)
    bench.log.info(f"SEED test={name} run={run_seed()} from={seed_origin()}")
    return bench


# ----------------------------------------------------------------------------
# Trap record
# ----------------------------------------------------------------------------
@dataclass
class TrapRecord:
    """One predicted trap. The bench cannot see the cycle in which the block
    takes a trap, so it keeps the last cycle that issue_ready showed no trap
    outstanding and the first cycle that showed one."""
    tag:              int
    accepted:         int
    clear_until:      int = None
    outstanding_from: int = None
    acked:            int = None
    reported:         int = None
    armed_early:      bool = False

    @property
    def taken(self):
        if self.outstanding_from is None or self.clear_until != self.outstanding_from - 1:
            return None
        return self.clear_until

    @property
    def early(self):
        return self.acked is not None and (self.reported is None or self.acked < self.reported)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.log = logging.getLogger("rdq_tb")
        self.log.setLevel(logging.INFO)
        streams = random.Random(seed)
        self.rng = random.Random(streams.getrandbits(32))
        model = Model()
        model.reset()
        self.errors = []

        self.issue = IssueDriver(dut, random.Random(streams.getrandbits(32)))
        self.retire = RetireMonitor(dut, random.Random(streams.getrandbits(32)))
        self.trap = TrapAckDriver(dut, random.Random(streams.getrandbits(32)))
        self.l1 = L1Model(dut, random.Random(streams.getrandbits(32)))
        self.scoreboard = Scoreboard(model, self.error)
        self.scoreboard.load_error = lambda op: (op.host & ((1 << 64) - 1)) in self.l1.error_addresses
        self.scoreboard.memory_default = lambda address: self.l1.memory.get(address, 0)
        self.latency = LatencyMonitor(model, self.error)
        self.observe = None
        self.wb_nets = ()
        if not NETLIST:
            self.observe = (dut.obs_is_fire, dut.obs_is_tag, dut.obs_stall_struct)

            # Result writes, one fire and tag pair per source: pipeline E8,
            # divide engine, load return
            self.wb_nets = ((dut.obs_wb_fire, dut.obs_wb_tag),
                            (dut.obs_dwb_fire, dut.obs_dwb_tag),
                            (dut.obs_lwb_fire, dut.obs_lwb_tag))
        self.wb_sources = len(self.wb_nets)

        self.cycle = 0
        self.edge = RisingEdge(dut.clk)
        self.clock = None
        self.loop = None
        self.rst_n = dut.rst_n
        self.reset_plan = None
        self.reset_low = True
        self.checking_outputs = False
        self.release_edge = None
        self.release_count = 0
        self.first_ready = []
        self.first_accept = []
        self.accept_cycles = []
        self.report_cycles = []
        self.is_cycles = []
        self.trap_visible = None
        self.unexpected_trap = None
        self.trap_records = deque()
        self.trap_history = []
        self.ack_log = []
        self.ready_due = None
        self.occupancy = 0
        self.idle_cycles = 0
        self.hung = False
        self.random_inputs = False
        self.reset_ack_pulses = False

    @property
    def model(self):
        return self.scoreboard.model

    @property
    def stores_checked(self):
        return self.scoreboard.stores_checked

    # ------------------------------------------------------------------------
    # Errors
    # ------------------------------------------------------------------------
    def error(self, message):
        self.errors.append(message)
        if len(self.errors) <= 40:
            self.log.error(message)
        elif len(self.errors) == 41:
            self.log.error("further errors are counted but not printed")

    def check(self, condition, message):
        if not condition:
            self.error(message)

    # ------------------------------------------------------------------------
    # Start and reset
    # ------------------------------------------------------------------------
    async def start(self, random_input_cycles=0, reset_cycles=4):
        dut = self.dut
        if random_input_cycles:
            self.rst_n.value = 1
            self.reset_low = False
            self.random_inputs = True
        else:
            self.rst_n.value = 0
            self.reset_low = True
        self._randomize_inputs()
        if not random_input_cycles:
            for handle in (dut.issue_valid, dut.trap_ack, dut.mrsp_valid):
                handle.value = 0
        self.clock = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi")
        self.clock.start()
        self.loop = cocotb.start_soon(self._run())
        if random_input_cycles:
            await self.wait_cycles(random_input_cycles)
            self.random_inputs = False
        await self.reset(reset_cycles)

    async def reset(self, hold_cycles=4, assert_offset_ps=0, release_offset_ps=0):
        """Assert rst_n inside a cycle, hold it and release it, then wait for
        issue_ready to rise."""
        self.reset_plan = {"state": "assert", "hold": hold_cycles,
                           "assert_offset": assert_offset_ps,
                           "release_offset": release_offset_ps}
        while self.reset_plan is not None:
            await self.wait_cycles(1)
        await self.wait_cycles(RESET_TO_READY + 1)
        if len(self.first_ready) < self.release_count:
            self.error(f"issue_ready did not rise within {RESET_TO_READY + 1} cycles "
                       f"of the release edge")

    def _enter_reset(self):
        self.reset_low = True
        self.checking_outputs = True
        self.model.reset()
        self.scoreboard.clear()
        self.latency.clear()
        self.l1.reset()
        self.model.mem = dict(self.l1.memory)
        self.trap.clear()
        self.trap.pulse = False
        self.retire.clear()
        self.trap_visible = None
        self.unexpected_trap = None
        self.trap_records.clear()
        self.ready_due = None
        self.occupancy = 0
        self.idle_cycles = 0

    async def _reset_step(self):
        plan = self.reset_plan
        if plan is None:
            return
        if plan["state"] == "assert":
            if plan["assert_offset"]:
                await Timer(plan["assert_offset"], unit="ps")
            self.rst_n.value = 0
            self._enter_reset()
            plan["state"] = "hold"
        elif plan["state"] == "hold":
            plan["hold"] -= 1
            if plan["hold"] <= 0:
                if plan["release_offset"]:
                    await Timer(plan["release_offset"], unit="ps")
                self.rst_n.value = 1
                self.reset_low = False
                self.release_edge = self.cycle + 1
                self.release_count += 1
                self.reset_plan = None

    def _randomize_inputs(self):
        rng = self.rng
        dut = self.dut
        for handle, width in ((dut.issue_valid, 1), (dut.issue_opcode, 6),
                              (dut.issue_format, 3), (dut.issue_rm, 3),
                              (dut.issue_src0, 5), (dut.issue_src1, 5),
                              (dut.issue_src2, 5), (dut.issue_dst, 5),
                              (dut.issue_tag, 8), (dut.issue_host, 64),
                              (dut.retire_ready, 1), (dut.trap_ack, 1),
                              (dut.mreq_ready, 1), (dut.mrsp_valid, 1),
                              (dut.mrsp_tag, 3), (dut.mrsp_data, 128),
                              (dut.mrsp_error, 1)):
            handle.value = rng.getrandbits(width)

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------
    async def _run(self):
        edge = self.edge
        settled = ReadOnly()
        while True:
            await edge
            self.cycle += 1
            if self.random_inputs:
                self._randomize_inputs()
                continue
            self._drive()
            if self.reset_plan is not None:
                await self._reset_step()
            await settled
            self._sample()

    def _drive(self):
        self.issue.drive()
        self.retire.drive()
        self.l1.drive(self.cycle)
        starting = (self.release_edge is not None
                    and self.cycle < self.release_edge + RESET_TO_READY)
        if self.reset_low or starting:
            pulse = bool(self.rng.getrandbits(1)) if self.reset_ack_pulses else False
            if self.trap.driven is not pulse:
                self.dut.trap_ack.value = int(pulse)
                self.trap.driven = pulse
            self.trap.pulse = False
        else:
            self.trap.drive(self.cycle, self.trap_predicted)

    def _sample(self):
        cycle = self.cycle
        progress = False

        # Issue port
        ready = read(self.issue.ready)
        if ready is None:
            if self.checking_outputs:
                self.error(f"cycle {cycle}: issue_ready is X")
            ready = 0
        if self.reset_low and ready:
            self.error(f"cycle {cycle}: issue_ready high while rst_n is low")
        if self.release_edge is not None and cycle >= self.release_edge:
            if ready and len(self.first_ready) < self.release_count:
                self.first_ready.append(cycle - self.release_edge)
                if cycle - self.release_edge != RESET_TO_READY:
                    self.error(f"cycle {cycle}: issue_ready first high {cycle - self.release_edge} "
                               f"cycles after the release edge, expected {RESET_TO_READY}")
        # issue_ready follows the issue queue: high exactly when fewer than
        # two operations were left in it at the last edge. The queue is not
        # tracked while a predicted trap may flush it.
        started = (self.release_edge is not None
                   and cycle >= self.release_edge + RESET_TO_READY)
        if started and not self.reset_low and not self.trap_predicted \
                and self.observe is not None and ready != (self.occupancy < 2):
            self.error(f"cycle {cycle}: issue_ready is {ready} with {self.occupancy} "
                       f"operations in the issue queue")
        taken = None if self.reset_low else self.issue.accepted(ready)
        if taken is not None:
            instr, tag = taken
            op, report = self.scoreboard.accept(instr, tag, cycle)
            if instr.opcode in (OP.LD, OP.ST) and self.model.is_legal(op):
                self.l1.expect_requests = True
            if TRACE:
                self.log.info(f"cycle {cycle}: accept tag={tag} {instr.text()} -> {report}")
            # A trap behind an open deferred error shares its acknowledge
            if report is not None and report.trap and not self.scoreboard.grouped:
                record = TrapRecord(tag, cycle)
                self.trap_records.append(record)
                self.trap_history.append(record)
            self.latency.accepted(op, instr, report is None)
            self.accept_cycles.append(cycle)
            if self.release_edge is not None and len(self.first_accept) < self.release_count:
                self.first_accept.append(cycle - self.release_edge)
            progress = True

        # Trap window
        if self.ready_due == cycle and not ready:
            self.error(f"cycle {cycle}: issue_ready still low in the cycle after trap_ack")
        if self.unexpected_trap is not None and cycle > self.unexpected_trap and ready:
            self.error(f"cycle {cycle}: issue_ready high while a trap report waits for trap_ack")
        if not self.reset_low:
            self._track_trap(cycle, ready, started)
        if self.trap.pulse:
            self._judge_ack(cycle)

        # Retire port
        if self.reset_low:
            valid = read(self.retire.valid)
            if self.checking_outputs and valid != 0:
                self.error(f"cycle {cycle}: retire_valid is {valid} while rst_n is low")
        else:
            report, transferred = self.retire.sample(
                lambda message: self.error(f"cycle {cycle}: {message}"))
            unexpected = (report is not None and report.trap
                          and not self.scoreboard.trap_due())
            if unexpected and self.unexpected_trap is None and not self.trap.outstanding:
                self.unexpected_trap = cycle
            if transferred:
                if TRACE:
                    self.log.info(f"cycle {cycle}: report {report}")
                expected = self.scoreboard.observe(report, cycle)
                if expected is not None:
                    if self.observe is not None:
                        self.latency.reported(cycle, expected[0].tag, expected[1], expected[0])
                    if expected[0].trap:
                        self._trap_reported(cycle)
                # A trap that the model did not predict is acknowledged as
                # well, so the run goes on and reports the later mismatches.
                if unexpected and not self.trap.outstanding:
                    self.trap.arm()
                self.report_cycles.append(cycle)
                progress = True

        # Observation nets
        if self.observe is not None:
            self._observe(cycle, taken)

        # Memory port
        if self.reset_low:
            valid = read(self.l1.request_valid)
            if self.checking_outputs and valid != 0:
                self.error(f"cycle {cycle}: mreq_valid is {valid} while rst_n is low")
        else:
            request = self.l1.sample(cycle, lambda message: self.error(f"cycle {cycle}: {message}"))
            if request is not None:
                progress = True
                if request.write:
                    self._check_store(cycle, request)

        # Watchdog
        # A trap that the model predicts but the block never reports leaves
        # nothing expected, so the live trap counts as work outstanding.
        waiting = (self.issue.busy or bool(self.scoreboard.expected) or self.trap.outstanding
                   or self.live_trap is not None)
        if progress or not waiting or self.reset_low:
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles == WATCHDOG_CYCLES and not self.hung:
                self.hung = True
                live = self.live_trap
                self.error(f"cycle {cycle}: watchdog, no transfer for {WATCHDOG_CYCLES} cycles "
                           f"with {len(self.scoreboard.expected)} reports outstanding, "
                           f"issue {'waiting' if self.issue.busy else 'idle'}"
                           f"{f' and the trap of tag {live.tag} not seen' if live else ''}")

    def _observe(self, cycle, taken):
        is_fire_net, is_tag_net, stall_net = self.observe
        is_fire = read(is_fire_net)
        stall = read(stall_net)
        wb_fire = 0
        for source, (fire_net, _) in enumerate(self.wb_nets):
            fire = read(fire_net)
            if fire is None:
                wb_fire = None
                break
            wb_fire |= fire << source
        if not self.reset_low:
            if None in (is_fire, wb_fire, stall):
                self.error(f"cycle {cycle}: observation net is X "
                           f"(is_fire={is_fire} wb_fire={wb_fire} stall={stall})")
            else:
                is_tag = read(is_tag_net) if is_fire else 0
                wb_tags = 0
                for source, (_, tag_net) in enumerate(self.wb_nets):
                    if wb_fire >> source & 1:
                        tag = read(tag_net)
                        if tag is None:
                            self.error(f"cycle {cycle}: result tag of source {source} is X")
                            wb_fire &= ~(1 << source)
                        else:
                            wb_tags |= tag << (8 * source)
                if is_fire and is_tag is None:
                    self.error(f"cycle {cycle}: obs_is_tag is X")
                    is_fire = 0
                if is_fire:
                    self.is_cycles.append(cycle)
                self.occupancy += (taken is not None) - is_fire
                if self.occupancy < 0 and not self.trap_predicted:
                    self.error(f"cycle {cycle}: IS fired with no operation in the issue queue")
                self.occupancy = max(self.occupancy, 0)
                self.latency.sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall)

    def _check_store(self, cycle, request):
        """Stores leave in program order, each one a committed store of the
        model with its address, size and data."""
        problem = self.scoreboard.observe_store(request.address, SIZE_BYTES.get(request.size),
                                                request.data)
        if problem is not None:
            self.error(f"cycle {cycle}: {problem}")

    # ------------------------------------------------------------------------
    # Trap tracking
    # ------------------------------------------------------------------------
    @property
    def live_trap(self):
        """The predicted trap that has not been acknowledged, if any."""
        if self.trap_records and self.trap_records[-1].acked is None:
            return self.trap_records[-1]
        return None

    @property
    def trap_predicted(self):
        return self.live_trap is not None

    def _unreported_trap(self):
        return next((record for record in self.trap_records if record.reported is None), None)

    def _prune_traps(self):
        records = self.trap_records
        while records and records[0].acked is not None and records[0].reported is not None:
            records.popleft()

    def _track_trap(self, cycle, ready, started):
        live = self.live_trap
        if live is None:
            return

        # Issue port
        # issue_ready is low only for a full issue queue or an outstanding
        # trap, so a drop with fewer than two operations left shows the trap.
        # The count is exact until the trap flushes the queue.
        if ready:
            if live.outstanding_from is not None:
                self.error(f"cycle {cycle}: issue_ready high while the trap of tag {live.tag} "
                           f"is outstanding (seen from cycle {live.outstanding_from})")
            else:
                live.clear_until = cycle
        elif started and self.observe is not None and self.occupancy < 2 \
                and live.outstanding_from is None:
            self._trap_seen(live, cycle)

        # Retire port
        # The trap report is pushed when the trap is taken and offered at the
        # earliest in the next cycle, in which the trap is outstanding.
        offered = read(self.retire.valid) == 1 and read(self.retire.trap) == 1
        if offered and self.scoreboard.trap_due() and self._unreported_trap() is live:
            if live.outstanding_from is None:
                if live.clear_until == cycle:
                    self.error(f"cycle {cycle}: trap report of tag {live.tag} offered while "
                               f"issue_ready is high")
                self._trap_seen(live, cycle)
            if self.trap_visible is None:
                self.trap_visible = cycle

    def _trap_seen(self, live, cycle):
        live.outstanding_from = cycle
        if self.trap.taken():
            live.armed_early = True
        if TRACE:
            self.log.info(f"cycle {cycle}: trap of tag {live.tag} outstanding"
                          f"{', acknowledge armed' if live.armed_early else ''}")

    def _judge_ack(self, cycle):
        """Decide whether the pulse of this cycle acknowledges a trap. Only an
        honoured pulse reaches the model."""
        live = self.live_trap
        if live is None and self.unexpected_trap is not None:
            verdict = "unexpected"
        elif live is None:
            verdict = "ignored"
        elif live.outstanding_from is not None:
            verdict = "honoured"
        elif live.clear_until == cycle:
            verdict = "ignored"
        else:
            verdict = "unknown"
            self.error(f"cycle {cycle}: trap_ack cannot be judged, issue_ready is low with "
                       f"{self.occupancy} operations in the issue queue and trap of tag "
                       f"{live.tag} not yet seen")
        self.ack_log.append((cycle, verdict, live))
        if TRACE:
            self.log.info(f"cycle {cycle}: trap_ack {verdict}")
        if verdict == "unexpected":
            self.unexpected_trap = None
            self.ready_due = cycle + 1
            self.occupancy = 0
        if verdict != "honoured":
            return
        self.scoreboard.trap_ack()
        live.acked = cycle
        self.trap.clear()
        self.trap_visible = None
        self.ready_due = cycle + 1
        self.occupancy = 0
        self._prune_traps()

    def _trap_reported(self, cycle):
        record = self._unreported_trap()
        if record is None:
            return
        record.reported = cycle
        if record.acked is None and not self.trap.outstanding:
            self.trap.arm()
        self._prune_traps()

    # ------------------------------------------------------------------------
    # Test helpers
    # ------------------------------------------------------------------------
    async def wait_cycles(self, count):
        edge = self.edge
        for _ in range(count):
            await edge
            if self.hung or len(self.errors) > ERROR_LIMIT:
                raise AssertionError(self.summary())

    def push(self, program):
        self.issue.push(program)

    @property
    def quiet(self):
        return (not self.issue.busy and not self.scoreboard.expected
                and not self.trap.outstanding and self.live_trap is None
                and self.reset_plan is None)

    async def drain(self, settle=40):
        while not self.quiet:
            await self.wait_cycles(1)
        await self.wait_cycles(settle)

    async def run(self, program, settle=40):
        self.push(program)
        await self.drain(settle)

    async def check_registers(self):
        self.scoreboard.readback.clear()
        program = []
        for reg in range(NREG):
            program += read_out(reg)
        program.append(read_control(note="final control register"))
        await self.run(program)
        for reg in range(NREG):
            low = self.scoreboard.readback.get((reg, 0))
            high = self.scoreboard.readback.get((reg, 1))
            if low is None or high is None:
                self.error(f"r{reg} was not read back")
                continue
            seen = (high << 64) | low
            wanted = self.model.regs[reg]
            if seen != wanted:
                context = self.scoreboard.producer.get(reg)
                text = producer_text(*context) if context else "no write since reset"
                self.error(f"r{reg}: model {wanted:#034x}, read {seen:#034x}\n    "
                           f"last write {text}")

    def summary(self):
        board = self.scoreboard
        text = (f"SCOREBOARD seed={self.seed} accepted={board.accepted} reports={board.reports} "
                f"discarded={board.discarded} traps={board.traps} mismatches={board.mismatches} "
                f"errors={len(self.errors)} cycles={self.cycle}")
        if self.errors:
            text += "\nfirst error: " + self.errors[0]
        return text

    async def finish(self, registers=True):
        await self.drain()
        if registers:
            await self.check_registers()
        if self.scoreboard.expected:
            self.error(f"{len(self.scoreboard.expected)} expected reports never arrived")
        self.latency.check_spread()
        for line in self.latency.lines():
            self.log.info(line)
        self.log.info(self.summary().splitlines()[0])
        assert not self.errors, self.summary()
