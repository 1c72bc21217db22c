# ============================================================================
# checkers.py : scoreboard and latency monitor
# ============================================================================

from collections import deque
from dataclasses import dataclass, field

from rdq_model import Model, Op

from .encodings import (CAUSE, CAUSE_NAMES, CLASS_LATENCY, OP, WRITES_REGISTER, flag_text,
                        latency_class)

LOAD = OP.LD
ACCESS_BYTES = {0: 4, 1: 8, 2: 16, 3: 8, 4: 16}


def report_text(tag, flags, trap, cause, host):
    return (f"tag={tag} flags={flag_text(flags)} trap={int(trap)} "
            f"cause={CAUSE_NAMES.get(cause, cause)} host={host:#x}")


def producer_text(instr, sources, written):
    return (f"operation {instr.text()}\n    a={sources[0]:#034x} b={sources[1]:#034x} "
            f"model r{instr.dst}={written:#034x}")


# ----------------------------------------------------------------------------
# Scoreboard
# ----------------------------------------------------------------------------
ERROR_CAUSES = (CAUSE.CHK, CAUSE.PAR)


@dataclass
class Line:
    """One possible history: a model and the reports it still expects."""
    model:    Model
    expected: deque = field(default_factory=deque)


def report_fields(report):
    return (report.tag, report.flags, int(report.trap), report.cause, report.host)


class Scoreboard:
    """Runs every accepted operation through the model in acceptance order
    and compares the retire reports with its predictions.

    A deferred error leaves open how many younger operations commit behind
    it before it is taken. The scoreboard then keeps one line per count, in
    ascending order, and drops every line that a report or a store request
    contradicts."""

    def __init__(self, model, error):
        self.lines = [Line(model)]
        self.error = error
        self.producer = {}
        self.readback = {}
        self.accepted = 0
        self.discarded = 0
        self.reports = 0
        self.traps = 0
        self.mismatches = 0
        self.last_cause = None
        self.load_error = lambda op: False
        self.memory_default = lambda address: 0
        self.observed = []
        self.faults = 0
        self.stores_checked = 0
        self.grouped = False
        self.tags = {}
        self.accept_cycles = {}
        self.by_tag = {}

    @property
    def model(self):
        return self.lines[0].model

    @property
    def expected(self):
        """The reports due in the line that expects the fewest."""
        return self.lines[0].expected

    def trap_due(self):
        return any(line.expected and line.expected[0][0].trap for line in self.lines)

    def clear(self):
        del self.lines[1:]
        self.expected.clear()
        self.producer.clear()
        self.faults = 0
        self.stores_checked = 0
        self.grouped = False

    # ------------------------------------------------------------------------
    # Faults and acknowledge
    # ------------------------------------------------------------------------
    def flip_data(self, reg, bit):
        self.faults += 1
        for line in self.lines:
            line.model.flip_data(reg, bit)

    def flip_parity(self, reg, word):
        self.faults += 1
        for line in self.lines:
            line.model.flip_parity(reg, word)

    def trap_ack(self):
        for line in self.lines:
            line.model.trap_ack()
        self.grouped = False

    # ------------------------------------------------------------------------
    # Accept
    # ------------------------------------------------------------------------
    def _issue(self, model, op, instr):
        load_error = False
        if instr.opcode == LOAD and model.is_legal(op) and not model.trap_pending:
            # Bytes no store has written read as the L1's initial contents
            address, size = op.host, ACCESS_BYTES[op.fmt]
            for byte in range(address, address + size):
                if byte not in model.mem:
                    model.mem[byte] = self.memory_default(byte)
            load_error = self.load_error(op)
        return model.issue(op, load_error, instr.error)

    def _branch(self, op):
        """Before a younger operation that can commit is run, the line whose
        deferred error is still open gets a copy in which the error is taken
        now."""
        for index, line in enumerate(self.lines):
            model = line.model
            if model.window is not None and not model.trap_pending and model.commits_behind(op):
                taken = model.fork()
                taken.take_deferred()
                self.lines.insert(index, Line(taken, deque(line.expected)))
                return

    def accept(self, instr, tag, cycle):
        op = Op(opcode=instr.opcode, fmt=instr.fmt, rm=instr.rm, src0=instr.src0,
                src1=instr.src1, src2=instr.src2, dst=instr.dst, tag=tag,
                host=instr.host)
        if instr.error is not None:
            self.faults += 1
        self.tags[id(instr)] = tag
        self.accept_cycles[id(instr)] = cycle
        self.by_tag[tag] = instr
        self.grouped = any(line.model.window is not None for line in self.lines)
        self._branch(op)
        last = self.lines[-1].model
        sources = (last.regs[instr.src0], last.regs[instr.src1])
        outcomes = [self._issue(line.model, op, instr) for line in self.lines]
        report = outcomes[-1]
        self.accepted += 1
        if report is None:
            self.discarded += 1
        else:
            written = last.regs[instr.dst]
            if instr.opcode in WRITES_REGISTER and not report.trap:
                self.producer[instr.dst] = (instr, sources, written)
        if instr.readback is not None:
            context = self.producer.get(instr.readback[0])
        else:
            context = (instr, sources, last.regs[instr.dst])
        for line, outcome in zip(self.lines, outcomes):
            if outcome is not None:
                line.expected.append((outcome, instr, cycle, context))
        return op, report

    # ------------------------------------------------------------------------
    # Reports
    # ------------------------------------------------------------------------
    def _alarm(self, seen, wanted):
        """Name a CHK or PAR report that no declared fault explains."""
        if not seen.trap or seen.cause not in ERROR_CAUSES:
            return ""
        if wanted is not None and wanted[2] and wanted[3] == seen.cause:
            return ""
        name = CAUSE_NAMES[seen.cause]
        if self.faults == 0:
            return f"false alarm, {name} trap with mask {seen.host:#x} while no fault was injected: "
        return f"unexpected {name} trap with mask {seen.host:#x}: "

    def observe(self, seen, cycle):
        self.reports += 1
        got = (seen.tag, seen.flags, seen.trap, seen.cause, seen.host)
        matching = [line for line in self.lines
                    if line.expected and report_fields(line.expected[0][0]) == got]
        if matching:
            self.lines = matching
        elif not any(line.expected for line in self.lines):
            self.error(f"cycle {cycle}: {self._alarm(seen, None)}extra report "
                       f"{report_text(*got)}")
            return None
        else:
            # No line explains the report: judge it by the first line that
            # expects one, so that the run goes on and reports the later
            # mismatches.
            self.lines = [next(line for line in self.lines if line.expected)]
        entry = self.expected[0]
        for line in self.lines:
            line.expected.popleft()
        report, instr, issued, context = entry
        self.observed.append((cycle, report.tag, instr))
        wanted = report_fields(report)
        if report.trap:
            self.traps += 1
            self.last_cause = report.cause
        if instr.readback is not None:
            self.readback[instr.readback] = seen.host
        if wanted != got:
            self.mismatches += 1
            message = (f"cycle {cycle}: {self._alarm(seen, wanted)}report mismatch for "
                       f"{instr.text()} (accepted cycle {issued})\n"
                       f"    expected {report_text(*wanted)}\n"
                       f"    seen     {report_text(*got)}")
            if context:
                message += "\n    " + producer_text(*context)
            self.error(message)
        return report, instr

    # ------------------------------------------------------------------------
    # Stores
    # ------------------------------------------------------------------------
    def observe_store(self, address, size, data):
        """Match one accepted store request, in order, with the committed
        stores. Returns the text of a mismatch or None."""
        index = self.stores_checked
        self.stores_checked += 1
        matching = []
        for line in self.lines:
            stores = line.model.stores
            if index < len(stores):
                unknown = line.model.unknown_store_bits.get(index, 0)
                want_address, want_size, want_data = stores[index]
                if (want_address, want_size) == (address, size) and \
                        (want_data ^ data) & ~unknown == 0:
                    matching.append(line)
        if matching:
            self.lines = matching
            return None
        stores = self.model.stores
        if index >= len(stores):
            return f"store request {address:#x} with no committed store left in the model"
        want_address, want_size, want_data = stores[index]
        return (f"store request address={address:#x} bytes={size} data={data:#x}, "
                f"model address={want_address:#x} bytes={want_size} data={want_data:#x}")


# ----------------------------------------------------------------------------
# Latency
# ----------------------------------------------------------------------------
class LatencyMonitor:
    """Counts IS to result-write cycles for every operation at the
    observation nets and checks them against the model's class latency."""

    def __init__(self, model, error):
        self.model = model
        self.error = error
        self.waiting = {}
        self.started = {}
        self.written = {}
        self.figures = {}
        self.stall_cycles = 0
        self.issued = 0
        self.writes = 0
        self.illegal_writes = []

    def clear(self):
        self.waiting.clear()
        self.started.clear()
        self.written.clear()

    def accepted(self, op, instr, discarded):
        legal = self.model.is_legal(op)
        if not legal:
            label, expected = "illegal", None
        elif discarded:
            label, expected = "discarded", None
        else:
            label = latency_class(instr.opcode, instr.fmt)
            expected = self.model.latency(op)
            if label in CLASS_LATENCY and expected != CLASS_LATENCY[label]:
                self.error(f"model latency {expected} for {instr.text()} differs from "
                           f"class {label} of the include file ({CLASS_LATENCY[label]})")
        self.waiting[op.tag] = (instr, expected, label)

    def sample(self, cycle, is_fire, is_tag, wb_fire, wb_tags, stall):
        if stall:
            self.stall_cycles += 1
        for source in range(wb_fire.bit_length()):
            if wb_fire >> source & 1:
                self._write(cycle, source, (wb_tags >> (8 * source)) & 0xFF)
        if is_fire:
            if is_tag not in self.waiting:
                self.error(f"cycle {cycle}: IS fired tag {is_tag} that was not accepted")
            else:
                instr, expected, label = self.waiting.pop(is_tag)
                self.started[is_tag] = (cycle, instr, expected, label)
                self.issued += 1

    def _write(self, cycle, source, tag):
        if tag not in self.started:
            self.error(f"cycle {cycle}: result source {source} wrote tag {tag} "
                       f"that is not in flight after IS")
            return
        start, instr, expected, label = self.started.pop(tag)
        latency = cycle - start
        self.writes += 1
        self.written[tag] = label
        if label == "illegal":
            self.illegal_writes.append(f"cycle {cycle}: {instr.text()}")
            return
        low, high, count = self.figures.get(label, (latency, latency, 0))
        self.figures[label] = (min(low, latency), max(high, latency), count + 1)
        if expected is not None and latency != expected:
            self.error(f"cycle {cycle}: latency {latency} for {instr.text()}, "
                       f"class {label} expects {expected}")

    def reported(self, cycle, tag, instr, report=None):
        """A report left the block: its operation must have been through IS,
        and through its result write unless it is illegal. An operation with
        a detected error traps at the head as an illegal one does, so its
        report may leave before its result write."""
        if tag in self.written:
            del self.written[tag]
            return
        if report is not None and report.trap and report.cause in ERROR_CAUSES:
            return
        if tag in self.started:
            label = self.started[tag][3]
            if label == "illegal":
                del self.started[tag]
                return
            self.error(f"cycle {cycle}: {instr.text()} reported before its result write")
            return
        self.error(f"cycle {cycle}: {instr.text()} reported but never left IS")

    def lines(self):
        lines = [f"LATENCY class={label} min={low} max={high} n={count}"
                 for label, (low, high, count) in sorted(self.figures.items())
                 if label != "discarded"]
        lines.append(f"STALL struct cycles={self.stall_cycles}")
        lines.append(f"ILLEGAL result_writes={len(self.illegal_writes)}")
        return lines

    def check_spread(self):
        # A load waits for the L1, so the specification gives it no fixed
        # latency and its spread is only reported.
        for label, (low, high, _) in self.figures.items():
            if label not in ("discarded", "load") and low != high:
                self.error(f"latency spread in class {label}: min {low} max {high}")
