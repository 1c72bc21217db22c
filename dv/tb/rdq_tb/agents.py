# ============================================================================
# agents.py : port drivers, monitors and the L1 model
# ============================================================================

from collections import deque
from dataclasses import dataclass

from .encodings import TAG_MASK

try:
    from cocotb.handle import _GPISetAction, _schedule_write
except ImportError:
    _schedule_write = None


# Reads take the bit string from the simulator handle, because building a
# LogicArray for every read cost more than the rest of the cycle's checks.
# int() refuses any bit that is not 0 or 1.
def read(handle):
    """Integer value, or None while any bit is X or Z."""
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return None


# Random idle values go to the same write queue that an assignment uses,
# without its type and range checks, which cost more than the draw. A value
# is always drawn within the width, and a plain assignment is used where
# the queue is not found.
def junk_writer(handle, width):
    if _schedule_write is None:
        def write(value):
            handle.value = value
        return write
    action = _GPISetAction.DEPOSIT
    if width > 32:
        setter = handle._handle.set_signal_val_binstr
        layout = f"0{width}b"

        def write(value):
            _schedule_write(handle, setter, action, format(value, layout))
    else:
        setter = handle._handle.set_signal_val_int

        def write(value):
            _schedule_write(handle, setter, action, value)
    return write


def read_bytes(handle, count):
    """Bytes of a vector, lowest first, None for a byte with X or Z."""
    text = handle._handle.get_signal_val_binstr()
    fields = []
    for index in range(count):
        chunk = text[len(text) - 8 * (index + 1):len(text) - 8 * index]
        fields.append(int(chunk, 2) if set(chunk) <= {"0", "1"} else None)
    return fields


# ----------------------------------------------------------------------------
# Issue port
# ----------------------------------------------------------------------------
class IssueDriver:
    def __init__(self, dut, rng):
        self.rng = rng
        self.valid = dut.issue_valid
        self.ready = dut.issue_ready
        self.fields = {
            "opcode": dut.issue_opcode, "fmt": dut.issue_format, "rm": dut.issue_rm,
            "src0": dut.issue_src0, "src1": dut.issue_src1, "src2": dut.issue_src2,
            "dst": dut.issue_dst, "tag": dut.issue_tag, "host": dut.issue_host,
        }
        self.widths = {"opcode": 6, "fmt": 3, "rm": 3, "src0": 5, "src1": 5,
                       "src2": 5, "dst": 5, "tag": 8, "host": 64}
        self.junk_writes = [(junk_writer(self.fields[name], width), width)
                            for name, width in self.widths.items()]
        self.queue = deque()
        self.current = None
        self.next_tag = 0
        self.gap = 0.0
        self.junk = True
        self.driven_valid = None

    @property
    def busy(self):
        return self.current is not None or bool(self.queue)

    def push(self, instructions):
        self.queue.extend(instructions)

    def idle_inputs(self):
        self.valid.value = 0
        for name, handle in self.fields.items():
            handle.value = self.rng.getrandbits(self.widths[name])

    def drive(self):
        if self.current is None and self.queue and self.rng.random() >= self.gap:
            instr = self.queue.popleft()
            tag = self.next_tag
            self.next_tag = (tag + 1) & TAG_MASK
            self.current = (instr, tag)
            for name, handle in self.fields.items():
                handle.value = tag if name == "tag" else getattr(instr, name)
        valid = 0 if self.current is None else 1
        if valid != self.driven_valid:
            self.valid.value = valid
            self.driven_valid = valid
        if self.current is None:
            if self.junk:
                draw = self.rng.getrandbits
                for write, width in self.junk_writes:
                    write(draw(width))

    def accepted(self, ready):
        """Return (instr, tag) when the offered operation transfers at the
        coming edge."""
        if self.current is not None and ready:
            taken = self.current
            self.current = None
            return taken
        return None


# ----------------------------------------------------------------------------
# Retire port
# ----------------------------------------------------------------------------
@dataclass
class SeenReport:
    tag:   int
    flags: int
    trap:  int
    cause: int
    host:  int


class RetireMonitor:
    def __init__(self, dut, rng):
        self.rng = rng
        self.valid = dut.retire_valid
        self.ready = dut.retire_ready
        self.tag = dut.retire_tag
        self.flags = dut.retire_flags
        self.trap = dut.retire_trap
        self.cause = dut.retire_cause
        self.host = dut.retire_host
        self.ready_probability = 1.0
        self.driven_ready = None
        self.held = None

    def drive(self):
        ready = 1 if self.rng.random() < self.ready_probability else 0
        if ready != self.driven_ready:
            self.ready.value = ready
            self.driven_ready = ready

    def clear(self):
        self.held = None

    def sample(self, error):
        """Return (visible report or None, transferred)."""
        valid = read(self.valid)
        if valid is None:
            error("retire_valid is X")
            return None, False
        if not valid:
            if self.held is not None:
                error(f"retire_valid dropped before retire_ready, report {self.held}")
            self.held = None
            return None, False
        values = [read(handle) for handle in
                  (self.tag, self.flags, self.trap, self.cause, self.host)]
        if None in values:
            error(f"retire fields carry X while retire_valid is high: {values}")
            values = [value or 0 for value in values]
        report = SeenReport(*values)
        if self.held is not None and report != self.held:
            error(f"retire fields changed before retire_ready: {self.held} -> {report}")
        taken = bool(self.driven_ready)
        self.held = None if taken else report
        return report, taken


# ----------------------------------------------------------------------------
# Trap acknowledge
# ----------------------------------------------------------------------------
class TrapAckDriver:
    MODES = ("report", "early", "mix")

    def __init__(self, dut, rng):
        self.rng = rng
        self.ack = dut.trap_ack
        self.mode = "report"
        self.delay = (0, 6)
        self.early_delay = (0, 4)
        self.early_share = 0.5
        self.countdown = None
        self.stray = []
        self.scheduled = set()
        self.driven = None
        self.pulse = False

    @property
    def outstanding(self):
        return self.countdown is not None

    def arm(self):
        self.countdown = self.rng.randint(*self.delay)

    def taken(self):
        """The bench has seen the live trap taken. Return True when the
        acknowledge is armed now, ahead of the trap report."""
        if self.mode not in self.MODES:
            raise ValueError(f"unknown acknowledge mode {self.mode}")
        if self.countdown is not None or self.mode == "report":
            return False
        if self.mode == "mix" and self.rng.random() >= self.early_share:
            return False
        self.countdown = self.rng.randint(*self.early_delay)
        return True

    def clear(self):
        self.countdown = None

    def drive(self, cycle, trap_predicted):
        """Pulse trap_ack when the armed delay runs out or at a scheduled
        cycle. A stray pulse is sent only while the model predicts no trap,
        because an early acknowledge of a trap that is already taken would
        be honoured."""
        pulse = False
        if self.countdown is not None:
            if self.countdown == 0:
                pulse = True
                self.countdown = None
            else:
                self.countdown -= 1
        elif self.stray and self.stray[0] <= cycle and not trap_predicted:
            self.stray.pop(0)
            pulse = True
        if cycle in self.scheduled:
            self.scheduled.discard(cycle)
            pulse = True
        if pulse != self.driven:
            self.ack.value = int(pulse)
            self.driven = pulse
        self.pulse = pulse
        return pulse


# ----------------------------------------------------------------------------
# L1 data cache
# ----------------------------------------------------------------------------
SIZE_BYTES = {0: 4, 1: 8, 2: 16}


@dataclass
class MemoryRequest:
    sequence: int
    write:    int
    size:     int
    address:  int
    tag:      int
    data:     int
    due:      int

    @property
    def span(self):
        return self.address, self.address + SIZE_BYTES.get(self.size, 16)

    def overlaps(self, other):
        low, high = self.span
        other_low, other_high = other.span
        return low < other_high and other_low < high


MAX_LOADS = 8


class L1Model:
    """Accepts requests with random ready, performs them after random delays,
    reorders only requests whose byte ranges do not overlap, and at reset
    performs the stores it has accepted and forgets its loads."""

    def __init__(self, dut, rng):
        self.rng = rng
        self.request_valid = dut.mreq_valid
        self.request_ready = dut.mreq_ready
        self.request_write = dut.mreq_write
        self.request_size = dut.mreq_size
        self.request_address = dut.mreq_addr
        self.request_tag = dut.mreq_tag
        self.request_data = dut.mreq_wdata
        self.response_valid = dut.mrsp_valid
        self.response_tag = dut.mrsp_tag
        self.response_data = dut.mrsp_data
        self.response_error = dut.mrsp_error
        self.expect_requests = False
        self.ready_probability = 0.7
        self.ready_forced = None
        # A test that damages both held copies of one store data word sets
        # this, because the offered data may then change while it waits.
        self.data_may_change = False
        self.delay = (1, 20)
        self.stray_probability = 0.0
        self.replay_late = False
        self.error_addresses = set()
        self.memory = {}
        self.pending = []
        self.late = []
        self.performed_stores = []
        self.accepted_log = []
        self.response_log = []
        self.offered = None
        self.requests = 0
        self.sequence = 0
        self.driven_ready = None
        self.driven_response = None

    def preload(self, address, data, size):
        for offset in range(size):
            self.memory[address + offset] = (data >> (8 * offset)) & 0xFF

    def outstanding_tags(self):
        return {request.tag for request in self.pending if not request.write}

    def reset(self):
        """The L1 shares the block's reset. A store it accepted was already
        reported, so it is performed; a load it accepted is never answered,
        unless late responses are replayed on purpose."""
        for request in self.pending:
            if request.write:
                self._perform(request)
            elif self.replay_late:
                self.late.append(request)
        self.pending.clear()
        self.offered = None

    def drive(self, cycle):
        ready = 1 if self.rng.random() < self.ready_probability else 0
        if self.ready_forced is not None:
            ready = self.ready_forced
        if ready != self.driven_ready:
            self.request_ready.value = ready
            self.driven_ready = ready

        response = None
        eligible = [request for index, request in enumerate(self.pending)
                    if request.due <= cycle
                    and not any(older.overlaps(request) for older in self.pending[:index])]
        if eligible:
            stores = [request for request in eligible if request.write]
            for request in stores:
                self.pending.remove(request)
                self._perform(request)
            eligible = [request for request in eligible if not request.write]
        if eligible:
            request = self.rng.choice(eligible)
            self.pending.remove(request)
            response = self._perform(request)
            self.response_log.append((cycle, request))

        # A late response from before a reset, or a stray one, must never
        # carry the tag of an outstanding load.
        busy = self.outstanding_tags() if self.pending else set()
        if response is None and self.late:
            request = self.late[0]
            if request.tag not in busy:
                self.late.pop(0)
                response = (request.tag, self.rng.getrandbits(128), self.rng.random() < 0.3)
        if response is None and self.rng.random() < self.stray_probability:
            free = [tag for tag in range(MAX_LOADS) if tag not in busy]
            if free:
                response = (self.rng.choice(free), self.rng.getrandbits(128),
                            self.rng.random() < 0.5)
        if response is None:
            if self.driven_response is not False:
                self.response_valid.value = 0
                self.response_tag.value = self.rng.getrandbits(3)
                self.response_data.value = self.rng.getrandbits(128)
                self.response_error.value = self.rng.getrandbits(1)
                self.driven_response = False
        else:
            tag, data, failed = response
            self.response_valid.value = 1
            self.response_tag.value = tag
            self.response_data.value = data
            self.response_error.value = int(failed)
            self.driven_response = True

    def _perform(self, request):
        low, high = request.span
        if request.write:
            for offset in range(high - low):
                self.memory[low + offset] = (request.data >> (8 * offset)) & 0xFF
            self.performed_stores.append(request)
            return None
        data = 0
        for offset in range(high - low):
            data |= self.memory.get(low + offset, 0) << (8 * offset)
        # Bytes above the access size are ignored by the block
        data |= self.rng.getrandbits(128) >> (8 * (high - low)) << (8 * (high - low))
        return request.tag, data, low in self.error_addresses

    def sample(self, cycle, error):
        valid = read(self.request_valid)
        if valid is None:
            error("mreq_valid is X")
            return None
        if not valid:
            if self.offered is not None:
                error(f"memory request withdrawn before mreq_ready: {self.offered}")
            self.offered = None
            return None
        if not self.expect_requests:
            error("memory request seen while no load or store was issued")
        fields = [read(handle) for handle in (self.request_write, self.request_size,
                                              self.request_address, self.request_tag,
                                              self.request_data)]
        if None in fields:
            error(f"memory request fields carry X: {fields}")
            fields = [value or 0 for value in fields]
        held = slice(0, 4) if self.data_may_change else slice(0, 5)
        if self.offered is not None and tuple(fields)[held] != self.offered[held]:
            error(f"memory request changed before mreq_ready: {self.offered} -> {tuple(fields)}")
        if not self.driven_ready:
            self.offered = tuple(fields)
            return None
        self.offered = None
        write, size, address, tag, data = fields
        if size not in SIZE_BYTES:
            error(f"memory request size {size} is not defined")
        elif address % SIZE_BYTES[size]:
            error(f"memory request address {address:#x} is not aligned to {SIZE_BYTES[size]}")
        elif write and data >> (8 * SIZE_BYTES[size]):
            error(f"store data {data:#x} has bytes above size {SIZE_BYTES[size]} set")
        if write and tag:
            error(f"store request carries tag {tag}")
        if not write:
            busy = self.outstanding_tags()
            if tag in busy:
                error(f"load tag {tag} reused while outstanding")
            if len(busy) >= MAX_LOADS:
                error(f"ninth load accepted with {len(busy)} outstanding")
        request = MemoryRequest(self.sequence, write, size, address, tag, data,
                                cycle + self.rng.randint(*self.delay))
        self.sequence += 1
        self.requests += 1
        self.pending.append(request)
        self.accepted_log.append((cycle, request))
        return request
