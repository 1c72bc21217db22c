# ============================================================================
# retire.py : retire_ready patterns and the report ledger
# ============================================================================

import random
from fractions import Fraction

from rdq_model.seeding import run_seed, seed_key, seed_origin

from .agents import read
from .bench import Bench
from .encodings import DEFS, FMT, OP, RM
from .operands import D64, D128, binary128_exact, decimal_finite
from .program import Instr, arith, move_in, read_control, store, unary

# ----------------------------------------------------------------------------
# Figures from the include file
# ----------------------------------------------------------------------------
BUFFER_DEPTH = DEFS["RDQ_CB_DEPTH"]
REPORT_DEPTH = DEFS["RDQ_RQ_DEPTH"]
QUEUE_DEPTH  = DEFS["RDQ_IQ_DEPTH"]
CAPACITY     = REPORT_DEPTH + BUFFER_DEPTH + QUEUE_DEPTH
DIVIDES      = (OP.DIV, OP.SQRT)

# ----------------------------------------------------------------------------
# Register plan
# ----------------------------------------------------------------------------
# r16 to r23 take results and the constants sit above them. Divides write
# r15, which the mixed programs never read, so nothing waits for a divide
# on a source.
QUOTIENT = 15
RESULTS  = list(range(16, 24))
ONE      = 24
TINY     = 25
HUGE     = 26
BASE     = 27
STEP     = 28
FOUR     = 29
SPARE    = 30
PAD      = 31
MEMORY   = 0x2000


def constants():
    program = []
    program += move_in(ONE, decimal_finite(D64, 0, 1, 0))
    program += move_in(TINY, decimal_finite(D64, 0, 11, -200))
    program += move_in(HUGE, decimal_finite(D64, 0, D64.max_coefficient, D64.qmax))
    program += move_in(BASE, decimal_finite(D128, 0, 987654321987654321987, 0))
    program += move_in(STEP, decimal_finite(D128, 0, 10 ** 25 + 1, 0))
    program += move_in(FOUR, binary128_exact(Fraction(4)))
    program += move_in(SPARE, decimal_finite(D128, 0, 7, 0))
    program += move_in(PAD, 0x0123456789ABCDEF_FEDCBA9876543210)
    return program


# ----------------------------------------------------------------------------
# Programs
# ----------------------------------------------------------------------------
# Each report differs from its neighbours in tag and mostly in flags or host
# data, so a repeated or swapped report cannot match by chance.
def mixed(rng, count, control_read=True):
    """Without control_read, RDCR is left out, because it cannot commit
    while an early-committed divide runs and would hold back every report
    behind it."""
    program = []
    for _ in range(count):
        choice = rng.randrange(7)
        if choice == 5 and not control_read:
            choice = 0
        dst = rng.choice(RESULTS)
        if choice == 0:
            program.append(arith(OP.ADD, FMT.D128, RM.RNE, BASE, STEP, dst, note="add"))
        elif choice == 1:
            program.append(arith(OP.SUB, FMT.D64, RM.RNE, ONE, TINY, dst, note="inexact"))
        elif choice == 2:
            program.append(Instr(OP.MVRL, src0=rng.choice(RESULTS + [BASE, PAD]), note="read"))
        elif choice == 3:
            program.append(Instr(OP.MVHH, src0=dst, dst=dst, host=rng.getrandbits(64), note="half"))
        elif choice == 4:
            program.append(arith(OP.CMPQ, FMT.D128, RM.RNE, BASE, rng.choice((STEP, SPARE, PAD)),
                                 0, note="compare"))
        elif choice == 5:
            program.append(read_control())
        else:
            program.append(Instr(OP.MVRH, src0=rng.choice(RESULTS + [STEP, PAD]), note="read"))
    return program


def divide(rng, note="divide", slow=False):
    """A divide or square root that raises no enabled trap, so it commits
    early with traps off or with only OF and NV enabled. The slow ones take
    48 or 66 cycles."""
    choice = rng.choice((0, 2)) if slow else rng.randrange(3)
    dst = QUOTIENT
    if choice == 0:
        return arith(OP.DIV, FMT.D128, RM.RNE, BASE, SPARE, dst, note=note)
    if choice == 1:
        return arith(OP.DIV, FMT.D64, RM.RNE, ONE, TINY, dst, note=note)
    return unary(OP.SQRT, FMT.B128, RM.RNE, FOUR, dst, note=note)


def held_store(rng, note="store"):
    return store(FMT.D128, rng.choice((BASE, STEP, PAD)), MEMORY + 16 * rng.randrange(8), note=note)


def overflow(dst, note="overflow"):
    return arith(OP.ADD, FMT.D64, RM.RNE, HUGE, HUGE, dst, note=note)


# ----------------------------------------------------------------------------
# retire_ready patterns
# ----------------------------------------------------------------------------
PATTERNS = (("random", 0.1), ("random", 0.5), ("random", 0.9), ("stall", None),
            ("pulse", None), ("high", None))
RELEASES = ("pulse", "stall", "random", "high")


class ReadyPattern:
    """Drives retire_ready in place of the monitor's random draw."""

    MODES = ("random", "stall", "pulse", "low", "high")

    def __init__(self, monitor, rng):
        self.monitor = monitor
        self.rng = rng
        self.mode = "high"
        self.share = 0.5
        self.level = 1
        self.left = 0
        self.stall_low = (60, 300)
        self.stall_high = (1, 12)
        self.pulse_gap = (1, 10)

    def set(self, mode, share=None):
        if mode not in self.MODES:
            raise ValueError(f"unknown retire_ready pattern {mode}")
        self.mode = mode
        self.left = 0
        if share is not None:
            self.share = share

    def _next(self):
        rng = self.rng
        if self.mode in ("low", "high"):
            return int(self.mode == "high")
        if self.mode == "random":
            return int(rng.random() < self.share)
        if self.left > 0:
            self.left -= 1
            return self.level if self.mode == "stall" else 0
        if self.mode == "stall":
            self.level ^= 1
            span = self.stall_high if self.level else self.stall_low
            self.left = rng.randint(*span) - 1
            return self.level
        self.left = rng.randint(*self.pulse_gap)
        return 1

    def __call__(self):
        ready = self._next()
        monitor = self.monitor
        if ready != monitor.driven_ready:
            monitor.ready.value = ready
            monitor.driven_ready = ready


# ----------------------------------------------------------------------------
# Bench with its own report ledger
# ----------------------------------------------------------------------------
class RetireBench(Bench):
    """Keeps, per reset epoch, the model's reports in acceptance order and
    the reports transferred at the port, sampled apart from the bench's own
    monitor, and checks the offer rules of stores and early-committed
    divides."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.pattern = ReadyPattern(self.retire, random.Random(f"{seed}/ready"))
        self.retire.drive = self.pattern
        self.handles = (dut.retire_tag, dut.retire_flags, dut.retire_trap, dut.retire_cause,
                        dut.retire_host)
        self.wanted = [[]]
        self.seen = [[]]
        self.store_accepts = [[]]
        self.divide_done = {}
        self.offer = None
        self.held = 0
        self.longest_hold = 0
        self.head_wait = {"store": 0, "divide": 0}
        self.issue_log = []
        self.lost = 0

        accept = self.scoreboard.accept
        sample = self.latency.sample
        memory = self.l1.sample

        def log_accept(instr, tag, cycle):
            op, report = accept(instr, tag, cycle)
            if report is not None:
                fields = (report.tag, report.flags, int(report.trap), report.cause, report.host)
                self.wanted[-1].append((fields, instr))
            return op, report

        def log_sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall):
            if wb_fire >> 1 & 1:
                self.divide_done[(wb_tags >> 8) & 0xFF] = cycle
            self.issue_log.append((cycle, is_fire, is_tag if is_fire else None, stall,
                                   read(self.issue.ready)))
            del self.issue_log[:-4096]
            sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall)

        def log_memory(cycle, error):
            request = memory(cycle, error)
            if request is not None and request.write:
                self.store_accepts[-1].append(cycle)
            return request

        self.scoreboard.accept = log_accept
        self.latency.sample = log_sample
        self.l1.sample = log_memory

    # ------------------------------------------------------------------------
    # Reset epochs
    # ------------------------------------------------------------------------
    def _enter_reset(self):
        if self.wanted[-1] or self.seen[-1]:
            self.lost += len(self.wanted[-1]) - len(self.seen[-1])
            self.wanted.append([])
            self.seen.append([])
            self.store_accepts.append([])
        self.divide_done.clear()
        self.offer = None
        super()._enter_reset()

    # ------------------------------------------------------------------------
    # Retire port probe
    # ------------------------------------------------------------------------
    def _sample(self):
        super()._sample()
        if not self.reset_low:
            self._probe(self.cycle)

    def _probe(self, cycle):
        valid = read(self.retire.valid)
        if valid != 1:
            if self.offer is not None:
                self.error(f"cycle {cycle}: probe, report {self.offer[0]} withdrawn before "
                           f"retire_ready")
            self.offer = None
            self._head_wait()
            return
        fields = tuple(read(handle) for handle in self.handles)
        start = cycle
        if self.offer is not None:
            if fields != self.offer[0]:
                self.error(f"cycle {cycle}: probe, offered report changed from {self.offer[0]} "
                           f"to {fields} before retire_ready")
            start = self.offer[1]
        if not self.retire.driven_ready:
            self.held += 1
            self.longest_hold = max(self.longest_hold, cycle - start + 1)
            self.offer = (fields, start)
            return
        self.offer = None
        self._transferred(cycle, fields, start)

    def _head_wait(self):
        """Count the cycles in which nothing is offered because the oldest
        report is a store or divide placeholder with younger ones waiting."""
        wanted, seen = self.wanted[-1], self.seen[-1]
        if len(wanted) < len(seen) + 2:
            return
        fields, instr = wanted[len(seen)]
        if fields[2]:
            return
        if instr.opcode == OP.ST:
            self.head_wait["store"] += 1
        elif instr.opcode in DIVIDES:
            self.head_wait["divide"] += 1

    def _transferred(self, cycle, fields, start):
        wanted, seen = self.wanted[-1], self.seen[-1]
        index = len(seen)
        seen.append((fields, start, cycle))
        tag = fields[0]
        done = self.divide_done.pop(tag, None)
        if index >= len(wanted):
            self.error(f"cycle {cycle}: probe, report {fields} with no report due")
            return
        expected, instr = wanted[index]
        if fields != expected:
            self.error(f"cycle {cycle}: probe, report {index} of the epoch is {fields}, "
                       f"model {expected} for {instr.text()}")
            return
        if fields[2]:
            return
        if instr.opcode == OP.ST:
            accepts = self.store_accepts[-1]
            if not accepts:
                self.error(f"cycle {cycle}: store report offered at {start} with no store "
                           f"request accepted")
            elif accepts.pop(0) >= start:
                self.error(f"cycle {cycle}: store report offered at {start}, not after its "
                           f"request was accepted")
        elif instr.opcode in DIVIDES:
            if done is None or done >= start:
                self.error(f"cycle {cycle}: {instr.text()} offered at {start}, its result "
                           f"was forwarded at {done}")

    # ------------------------------------------------------------------------
    # Ledger
    # ------------------------------------------------------------------------
    def ledger(self):
        """Every epoch's transfers are the model's reports in order, each
        once. Only the last epoch must be complete, because a reset loses
        the reports that were not transferred."""
        last = len(self.wanted) - 1
        for epoch, (wanted, seen) in enumerate(zip(self.wanted, self.seen)):
            if len(seen) > len(wanted):
                self.error(f"ledger: epoch {epoch} has {len(seen)} reports for "
                           f"{len(wanted)} due")
            for index, (fields, _, cycle) in enumerate(seen[:len(wanted)]):
                if fields != wanted[index][0]:
                    self.error(f"ledger: epoch {epoch} report {index} at cycle {cycle} is "
                               f"{fields}, model {wanted[index][0]}")
                    break
            if epoch == last and len(seen) != len(wanted):
                self.error(f"ledger: {len(wanted) - len(seen)} reports of the last epoch "
                           f"never arrived")
        transfers = sum(len(seen) for seen in self.seen)
        self.log.info(f"RETIRE transfers={transfers} epochs={len(self.seen)} held={self.held} "
                      f"longest_hold={self.longest_hold} head_store={self.head_wait['store']} "
                      f"head_divide={self.head_wait['divide']} lost_at_reset={self.lost}")
        return transfers

    def stalled_since(self, cycles):
        """True when no operation was accepted and obs_stall_struct was high
        with issue_ready low in each of the last cycles."""
        recent = self.issue_log[-cycles:]
        return len(recent) == cycles and all(stall and not ready for _, _, _, stall, ready in recent)


async def open_retire_bench(dut, name, gap=0.0, ack_delay=(0, 6), ack_mode="report", l1_ready=0.8):
    bench = RetireBench(dut, seed_key(f"{name}/bench"))
    bench.issue.gap = gap
    bench.trap.delay = ack_delay
    bench.trap.mode = ack_mode
    bench.l1.ready_probability = l1_ready
    bench.l1.delay = (1, 12)
    await bench.start()
    bench.log.info(f"SEED test={name} run={run_seed()} from={seed_origin()}")
    return bench


async def close(bench, minimum_held=None):
    """Finish, check the ledger and, where the test holds reports back,
    that at least minimum_held cycles did so."""
    bench.pattern.set("random", 0.7)
    await bench.finish()
    bench.ledger()
    if minimum_held is not None:
        bench.check(bench.held >= minimum_held,
                    f"only {bench.held} cycles with a report held by retire_ready low")
    assert not bench.errors, bench.summary()


# ----------------------------------------------------------------------------
# Waits
# ----------------------------------------------------------------------------
async def wait_until(bench, predicate, limit, what):
    for _ in range(limit):
        if predicate():
            return
        await bench.wait_cycles(1)
    bench.error(f"cycle {bench.cycle}: {what} not seen within {limit} cycles")
    raise AssertionError(bench.summary())


async def wait_stopped(bench, quiet=24, limit=1500):
    """Wait until no operation has been accepted for quiet cycles, and
    return how many were accepted meanwhile."""
    first = last = bench.scoreboard.accepted
    still = 0
    for _ in range(limit):
        await bench.wait_cycles(1)
        if bench.scoreboard.accepted == last:
            still += 1
            if still >= quiet:
                return last - first
        else:
            last = bench.scoreboard.accepted
            still = 0
    bench.error(f"cycle {bench.cycle}: acceptance never stopped")
    raise AssertionError(bench.summary())


def due(bench):
    return len(bench.wanted[-1]) - len(bench.seen[-1])


def head(bench):
    """The operation whose report is due next, if any."""
    wanted, seen = bench.wanted[-1], bench.seen[-1]
    return wanted[len(seen)][1] if len(wanted) > len(seen) else None


