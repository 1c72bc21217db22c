# =============================================================================
# rf_bench.py : issue model and L1 model around the memory queues
# =============================================================================
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_PERIOD_NS = 10
SIZE_BYTES = {0: 4, 1: 8, 2: 16}
CB_DEPTH = 16
LQ_DEPTH = 8
SQ_DEPTH = 8
REPORT_LIMIT = 20


def size_mask(size):
    return (1 << (8 * SIZE_BYTES[size])) - 1


# Even parity, one bit per 32-bit word, word 0 lowest
WORDS = 4


def parity(data):
    return sum((bin((data >> (32 * word)) & 0xFFFF_FFFF).count("1") & 1) << word
               for word in range(WORDS))


def word_mask(size):
    return (1 << (SIZE_BYTES[size] // 4)) - 1


def overlaps(addr, size, other_addr, other_size):
    return addr < other_addr + SIZE_BYTES[other_size] and other_addr < addr + SIZE_BYTES[size]


# Memory that no store has written reads as a fixed function of the address
def initial_byte(addr):
    return ((addr * 0x9E3779B1) >> 11) & 0xFF


# The bit string comes from the simulator handle, which costs far less
# than building a LogicArray. int() refuses any bit that is not 0 or 1.
def read(handle):
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return None


# -----------------------------------------------------------------------------
# Operations as the issue stage sees them
# -----------------------------------------------------------------------------
@dataclass
class Op:
    kind:      str
    addr:      int = 0
    size:      int = 0
    data:      int = 0
    latency:   int = 4
    trap:      bool = False
    seq:       int = 0
    cb:        int = 0
    tag:       int = -1
    state:     str = "new"
    issued:    int = -1
    done:      int = -1
    error:     bool = False
    expected:  int = 0
    discarded: bool = False
    seen:      int = -1
    accepted:  int = -1
    dropped:   int = -1
    blockers:  list = field(default_factory=list)
    # Parity faults: bits inverted in the committed parity, a fault put into
    # the queue entry after commit, and both copies of a word lost while
    # offered, with the cycle that loss is reported in
    par_flip:  int = 0
    corrupt:   bool = False
    lost:      bool = False
    lost_at:   int = -1
    left_bad:  int = -1

    def fails_check(self):
        return self.corrupt or bool(self.par_flip & word_mask(self.size))


@dataclass
class Request:
    write:  int
    size:   int
    addr:   int
    tag:    int
    data:   int
    cycle:  int
    due:    int
    error:  bool
    op:     Op = None


class Bench:
    def __init__(self, dut, rng, log):
        self.dut = dut
        self.rng = rng
        self.log = log
        mem = dut.u_mem if hasattr(dut, "u_mem") else dut
        self.free_first = mem.u_lq.lq_free_first
        self.errors = []
        self.now = 0
        self.in_reset = True

        # Issue model knobs
        self.issue_probability = 0.8
        self.commit_probability = 0.9
        self.program = []
        self.generator = None
        self.alloc_at_flush = 0.0

        # L1 model knobs
        self.ready_probability = 0.7
        self.delay = (0, 50)
        self.error_probability = 0.0
        self.stray_probability = 0.0
        self.respond = True
        self.ready_override = None

        # Issue model reaction to a store that fails its data check: a trap
        # in the same cycle, as the issue unit takes it
        self.flush_on_store_error = True
        self.hooks = []

        # Issue model state
        self.seq = 0
        self.cb = []
        self.cb_next = 0
        self.stores = []
        self.committed_stores = []
        self.tags = {}
        self.maybe_dropped = []
        self.memory = {}
        self.flush_now = False
        self.flush_pending = False
        self.accepted_store = None
        self.lost_store = None
        self.last_flush = -1

        # L1 model state
        self.l1_memory = {}
        self.pending = []
        self.outstanding = {}
        self.stale = []
        self.held = None
        self.wb_expect = None

        # Counters for the test summary
        self.loads_done = 0
        self.stores_sent = 0
        self.flushes = 0
        self.discarded_responses = 0
        self.stray_responses = 0
        self.stores_dropped = 0
        self.stores_lost = 0
        self.error_loads = 0
        self.max_outstanding = 0
        self.lq_full_seen = 0
        self.sq_full_seen = 0

    # -------------------------------------------------------------------------
    # Start, reset and reporting
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles=3):
        self.clock = Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns", impl="gpi")
        self.clock.start()
        self._idle_inputs()
        self.dut.mreq_ready.value = 0
        self.dut.mrsp_valid.value = 0
        self.dut.mrsp_tag.value = 0
        self.dut.mrsp_data.value = 0
        self.dut.mrsp_error.value = 0
        for port in (0, 1):
            getattr(self.dut, f"rf_wen{port}").value = 0
            getattr(self.dut, f"rf_waddr{port}").value = 0
            getattr(self.dut, f"rf_wdata{port}").value = 0
            getattr(self.dut, f"rf_wpar{port}").value = 0
        for port in (0, 1, 2):
            getattr(self.dut, f"rf_raddr{port}").value = 0
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(reset_cycles):
            await self.cycle()
        await self._release()

    async def _release(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.now += 1
        self._idle_inputs()
        self.dut.mrsp_valid.value = 0

    async def reset(self, cycles, keep_stale=False):
        """Asserts rst_n at the next falling edge and holds it low for the
        given cycles after that one."""
        await FallingEdge(self.dut.clk)
        self.now += 1
        self.dut.rst_n.value = 0
        self.in_reset = True
        self._reset_models(keep_stale)
        self._idle_inputs()
        self.dut.mrsp_valid.value = 0
        for _ in range(cycles):
            await self.cycle()
        await self._release()

    def _reset_models(self, keep_stale):
        # Stores the L1 accepted before the reset are performed. Its pending
        # loads are either forgotten or kept as stale responses.
        for request in self.pending:
            if request.write:
                self._perform_store(request)
            elif keep_stale:
                self.stale.append(request)
        self.pending.clear()
        self.outstanding.clear()
        self.held = None
        self.wb_expect = None
        self.cb.clear()
        self.stores.clear()
        self.committed_stores.clear()
        self.tags.clear()
        self.maybe_dropped.clear()
        self.flush_pending = False
        self.memory = dict(self.l1_memory)

    def error(self, message):
        self.errors.append(f"cycle {self.now}: {message}")
        if len(self.errors) <= REPORT_LIMIT:
            self.log.error(f"cycle {self.now}: {message}")

    def check(self, name):
        self.log.info(
            f"{name}: loads {self.loads_done}, stores {self.stores_sent}, flushes {self.flushes}, "
            f"dropped stores {self.stores_dropped}, lost stores {self.stores_lost}, "
            f"error loads {self.error_loads}, discarded responses {self.discarded_responses}, "
            f"stray responses {self.stray_responses}, most outstanding {self.max_outstanding}, "
            f"cycles with lq full {self.lq_full_seen}, sq full {self.sq_full_seen}")
        assert not self.errors, f"{name}: {len(self.errors)} errors, first: {self.errors[0]}"

    # -------------------------------------------------------------------------
    # Reference memory
    # -------------------------------------------------------------------------
    def _ref_byte(self, addr):
        return self.memory.get(addr, initial_byte(addr))

    def _l1_byte(self, addr):
        return self.l1_memory.get(addr, initial_byte(addr))

    def _expected_load(self, op):
        # Committed stores are in the reference memory, and the uncommitted
        # older ones are laid over it in program order.
        data = 0
        for offset in range(SIZE_BYTES[op.size]):
            addr = op.addr + offset
            value = self._ref_byte(addr)
            for older in self.cb:
                if older.kind == "st" and older.state == "issued" and older.seq < op.seq and \
                        older.addr <= addr < older.addr + SIZE_BYTES[older.size]:
                    value = (older.data >> (8 * (addr - older.addr))) & 0xFF
            data |= value << (8 * offset)
        return data

    def _rebuild_reference(self):
        # The reference follows the stores that reach the L1: those it holds,
        # then the committed ones still queued, in order.
        self.memory = dict(self.l1_memory)
        for store in [request for request in self.pending if request.write] + \
                self.committed_stores:
            for offset in range(SIZE_BYTES[store.size]):
                self.memory[store.addr + offset] = (store.data >> (8 * offset)) & 0xFF

    def _perform_store(self, request):
        for offset in range(SIZE_BYTES[request.size]):
            self.l1_memory[request.addr + offset] = (request.data >> (8 * offset)) & 0xFF

    def memory_matches(self):
        for addr in set(self.memory) | set(self.l1_memory):
            if self._ref_byte(addr) != self._l1_byte(addr):
                self.error(f"L1 byte {addr:#x} is {self._l1_byte(addr):#04x}, "
                           f"expected {self._ref_byte(addr):#04x}")
                return False
        return True

    # -------------------------------------------------------------------------
    # One clock cycle
    # -------------------------------------------------------------------------
    def _idle_inputs(self):
        dut = self.dut
        dut.iss_ld_alloc.value = 0
        dut.iss_ld_index.value = 0
        dut.iss_ld_addr.value = 0
        dut.iss_ld_size.value = 0
        dut.iss_st_alloc.value = 0
        dut.iss_st_addr.value = 0
        dut.iss_st_size.value = 0
        dut.iss_st_commit.value = 0
        dut.iss_st_data.value = 0
        dut.iss_st_par.value = 0
        dut.iss_flush.value = 0

    async def cycle(self):
        await FallingEdge(self.dut.clk)
        self.now += 1
        self._idle_inputs()
        # Fault hooks run while writes are still allowed, and drop out once
        # they return True
        self.hooks = [hook for hook in self.hooks if not hook()]
        self._write_back()
        self.accepted_store = None
        self.lost_store = None
        accepted, write = self._request_port()
        response = self._response_port()
        self.flush_now = False
        dropped = None
        if not self.in_reset:
            dropped = self._store_drop(write)
            self._commit()
            self._issue()
        self._expect_write_back(response)
        await ReadOnly()
        leaving = int((accepted and write) or dropped is not None)
        failing = int(dropped is not None or self.lost_store is not None)
        seen = read(self.dut.rf_st_accept)
        if seen != leaving:
            self.error(f"rf_st_accept is {seen}, request accepted {accepted}, write {write}, "
                       f"drop {dropped is not None}")
        seen = read(self.dut.rf_st_error)
        if seen != failing:
            self.error(f"rf_st_error is {seen}, expected {failing}")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await self.cycle()
        if condition():
            return True
        self.error(f"watchdog: {what} not reached within {limit} cycles")
        return False

    def idle(self):
        return (not self.program and self.generator is None and not self.cb
                and not self.committed_stores and not self.pending and self.held is None
                and self.wb_expect is None and not self.stale
                and read(self.dut.mreq_valid) == 0)

    async def drain(self, limit=4000):
        self.generator = None
        return await self.run_until(self.idle, limit, "drain")

    # -------------------------------------------------------------------------
    # Load write-back
    # -------------------------------------------------------------------------
    def _write_back(self):
        dut = self.dut
        valid = read(dut.ldq_wb_valid)
        expect = self.wb_expect
        self.wb_expect = None
        if valid is None:
            self.error("ldq_wb_valid is X")
            return
        if self.in_reset and valid:
            self.error("ldq_wb_valid high in reset")
            return
        if not valid:
            if expect is not None:
                self.error(f"no write-back for load seq {expect[0].seq} tag {expect[0].tag}")
            return
        if expect is None:
            self.error("write-back without a response to a live load")
            return
        op, failed, data = expect
        index = read(dut.ldq_wb_index)
        par = read(dut.ldq_wb_par)
        want = parity(self._masked_response(op, data, failed))
        if par != want:
            shown = "X" if par is None else f"{par:#x}"
            self.error(f"load seq {op.seq}: ldq_wb_par {shown}, expected {want:#x}")
        error = read(dut.ldq_wb_error)
        if index != op.cb:
            self.error(f"load seq {op.seq}: ldq_wb_index {index}, expected {op.cb}")
        if error != int(failed):
            self.error(f"load seq {op.seq}: ldq_wb_error {error}, expected {int(failed)}")
        if not failed:
            seen = read(dut.ldq_wb_data)
            if seen != op.expected:
                shown = "X" if seen is None else f"{seen:#x}"
                self.error(f"load seq {op.seq} at {op.addr:#x} size {op.size}: data {shown}, "
                           f"expected {op.expected:#x} (L1 returned {data:#x})")
        op.done = self.now
        op.error = failed
        self.loads_done += 1
        self.error_loads += int(failed)

    def _masked_response(self, op, data, failed):
        # The response as driven, bytes above the access size cleared
        return (data if failed else op.expected) & size_mask(op.size)

    def _expect_write_back(self, response):
        if response is None or self.in_reset:
            return
        op = response.op
        if op is None or op.discarded or self.flush_now:
            self.discarded_responses += int(op is not None)
            return
        self.wb_expect = (op, response.error, self.response_data)

    # -------------------------------------------------------------------------
    # Request port
    # -------------------------------------------------------------------------
    def _request_port(self):
        dut = self.dut
        valid = read(dut.mreq_valid)
        if self.ready_override is not None:
            ready = self.ready_override
        else:
            ready = int(self.rng.random() < self.ready_probability)
        dut.mreq_ready.value = ready
        if valid is None:
            self.error("mreq_valid is X")
            return False, 0
        if self.in_reset:
            if valid:
                self.error("mreq_valid high in reset")
            self.held = None
            self._resolve_drops()
            return False, 0
        fields = None
        if valid:
            fields = tuple(read(handle) for handle in (dut.mreq_write, dut.mreq_size,
                                                       dut.mreq_addr, dut.mreq_tag))
            if None in fields:
                self.error(f"request fields carry X: {fields}")
                fields = tuple(value or 0 for value in fields)
            if fields[0]:
                data = read(dut.mreq_wdata)
                if data is None:
                    self.error("mreq_wdata is X for a store")
                    data = 0
                fields = fields + (data,)
        if self.held is not None:
            # Data lost in both copies of a word can change while offered
            lost = self.held[0] and self.committed_stores and self.committed_stores[0].lost
            if not valid:
                self.error("request withdrawn before it was accepted")
            elif (fields[:4] != self.held[:4]) if lost else (fields != self.held):
                self.error(f"request changed before it was accepted: {self.held} to {fields}")
        elif valid:
            self._first_sight(fields)
        self._resolve_drops()
        if not valid:
            self.held = None
            return False, 0
        if fields[0]:
            self._lost_first()
        if not ready:
            self.held = fields
            return False, fields[0]
        self.held = None
        self._accept(fields)
        return True, fields[0]

    def _first_sight(self, fields):
        write, size, addr, tag = fields[:4]
        if size not in SIZE_BYTES:
            self.error(f"request size {size} is reserved")
            return
        if addr % SIZE_BYTES[size]:
            self.error(f"request address {addr:#x} not aligned to size {size}")
        if write:
            return
        op = self.tags.get(tag)
        if op is None or op.seen >= 0:
            self.error(f"load request with tag {tag} that no waiting load holds")
            return
        if (addr, size) != (op.addr, op.size):
            self.error(f"load tag {tag}: request {addr:#x}/{size}, load seq {op.seq} is "
                       f"{op.addr:#x}/{op.size}")
        op.seen = self.now
        for store in op.blockers:
            gone = (0 <= store.accepted <= self.now - 1) or (0 <= store.dropped <= self.now - 2)
            if not gone:
                self.error(f"load seq {op.seq} at {op.addr:#x}/{op.size} sent while older "
                           f"store seq {store.seq} at {store.addr:#x}/{store.size} is queued")

    def _resolve_drops(self):
        # A load not offered by the end of the trap cycle is dropped and frees its tag
        for op in self.maybe_dropped:
            if op.seen < 0 and self.tags.get(op.tag) is op:
                del self.tags[op.tag]
        self.maybe_dropped.clear()

    def _accept(self, fields):
        write, size, addr, tag = fields[:4]
        if write:
            data = fields[4]
            if tag != 0:
                self.error(f"store request with tag {tag}")
            if not self.committed_stores:
                self.error(f"store {addr:#x}/{size} sent with no committed store waiting")
                return
            store = self.committed_stores.pop(0)
            self.accepted_store = store
            if store.fails_check():
                self.error(f"store seq {store.seq} offered although its data fails the check")
            if store.lost:
                # The L1 takes what it was given, and the reference follows it
                store.data = data
                store.left_bad = self.now
                self.stores_lost += 1
            expect = (store.addr, store.size, store.data & size_mask(store.size))
            if (addr, size, data) != expect:
                self.error(f"store seq {store.seq}: sent {addr:#x}/{size} data {data:#x}, expected "
                           f"{expect[0]:#x}/{expect[1]} data {expect[2]:#x}")
            store.accepted = self.now
            self.stores_sent += 1
            request = Request(1, size, addr, 0, data, self.now, self._due(), False)
            if store.lost:
                # The error was raised when the word was first lost, and the
                # data is known only now
                self.pending.append(request)
                self._rebuild_reference()
                if not self.flush_on_store_error:
                    self._refresh_loads()
                return
        else:
            if tag in self.outstanding:
                self.error(f"load tag {tag} accepted while a response to it is due")
            op = self.tags.get(tag)
            if op is not None and op.seen >= 0:
                op.accepted = self.now
            failed = self.rng.random() < self.error_probability
            request = Request(0, size, addr, tag, 0, self.now, self._due(), failed, op)
            self.outstanding[tag] = request
            self.max_outstanding = max(self.max_outstanding, len(self.outstanding))
        self.pending.append(request)

    # -------------------------------------------------------------------------
    # Store data check
    # -------------------------------------------------------------------------
    def _store_drop(self, store_offered):
        """The oldest committed store is dropped, when none is offered, if its
        data fails the check. It leaves like an accepted store."""
        if store_offered or not self.committed_stores:
            return None
        store = self.committed_stores[0]
        if not store.fails_check():
            return None
        self.committed_stores.pop(0)
        store.accepted = self.now
        store.left_bad = self.now
        self.stores_dropped += 1
        self._rebuild_reference()
        self._store_error()
        return store

    def _lost_first(self):
        """The offered store has a word whose two copies are both bad. The
        error is raised in the first cycle of that, whether the L1 accepts
        the store in it or later."""
        store = self.committed_stores[0] if self.committed_stores else None
        if store is None or not store.lost or store.lost_at >= 0:
            return
        store.lost_at = self.now
        self.lost_store = store
        self._store_error()

    def _store_error(self):
        if self.flush_on_store_error:
            self.flush_pending = True
            return
        self._refresh_loads()

    def _refresh_loads(self):
        # Without the trap, loads not yet offered read what the L1 will hold
        for op in self.cb:
            if op.kind == "ld" and op.seen < 0:
                op.expected = self._expected_load(op)

    def _due(self):
        return self.now + 1 + self.rng.randint(*self.delay)

    # -------------------------------------------------------------------------
    # Response port
    # -------------------------------------------------------------------------
    def _response_port(self):
        dut = self.dut
        response = None
        if self.respond:
            for request in list(self.pending):
                if request.write and request.due <= self.now and not self._blocked(request):
                    self._perform_store(request)
                    self.pending.remove(request)
            eligible = [request for request in self.pending
                        if not request.write and request.due <= self.now
                        and not self._blocked(request)]
            if eligible:
                response = self.rng.choice(eligible)
                self.pending.remove(response)
                del self.outstanding[response.tag]
        if response is not None:
            data = 0
            for offset in range(SIZE_BYTES[response.size]):
                data |= self._l1_byte(response.addr + offset) << (8 * offset)
            # Bytes above the access size carry noise, which the load must clear
            noise = self.rng.getrandbits(128) & ~size_mask(response.size)
            if response.error:
                data = self.rng.getrandbits(128)
            self.response_data = data | noise
            self._drive_response(response.tag, data | noise, response.error)
            if response.op is not None and self.tags.get(response.tag) is response.op:
                del self.tags[response.tag]
            return response
        # A stale response never carries the tag of a load the L1 holds now
        stale = [request for request in self.stale if request.tag not in self.outstanding]
        if stale and self.rng.random() < 0.5:
            stale = stale[0]
            self.stale.remove(stale)
            self._drive_response(stale.tag, self.rng.getrandbits(128), self.rng.random() < 0.3)
            self.stray_responses += 1
            return None
        if self.stray_probability and self.rng.random() < self.stray_probability:
            free = [tag for tag in range(LQ_DEPTH) if tag not in self.outstanding]
            if free:
                self._drive_response(self.rng.choice(free), self.rng.getrandbits(128),
                                     self.rng.random() < 0.5)
                self.stray_responses += 1
                return None
        dut.mrsp_valid.value = 0
        dut.mrsp_tag.value = self.rng.getrandbits(3)
        dut.mrsp_data.value = self.rng.getrandbits(128)
        dut.mrsp_error.value = self.rng.getrandbits(1)
        return None

    def _blocked(self, request):
        for older in self.pending:
            if older is request:
                return False
            if overlaps(older.addr, older.size, request.addr, request.size):
                return True
        return False

    def _drive_response(self, tag, data, error):
        self.dut.mrsp_valid.value = 1
        self.dut.mrsp_tag.value = tag
        self.dut.mrsp_data.value = data
        self.dut.mrsp_error.value = int(error)

    # -------------------------------------------------------------------------
    # Commit and trap
    # -------------------------------------------------------------------------
    def _commit(self):
        if self.flush_pending:
            self.flush_pending = False
            self.flush()
            return
        if not self.cb or self.rng.random() >= self.commit_probability:
            return
        head = self.cb[0]
        if head.kind == "ld":
            ready = 0 <= head.done < self.now
        else:
            ready = head.issued + head.latency <= self.now
        if not ready:
            return
        if (head.kind == "ld" and head.error) or (head.kind == "alu" and head.trap):
            self.flush()
            return
        self.cb.pop(0)
        head.state = "committed"
        if head.kind == "st":
            self.dut.iss_st_commit.value = 1
            self.dut.iss_st_data.value = head.data
            self.dut.iss_st_par.value = parity(head.data) ^ head.par_flip
            for offset in range(SIZE_BYTES[head.size]):
                self.memory[head.addr + offset] = (head.data >> (8 * offset)) & 0xFF
            self.committed_stores.append(head)

    def flush(self):
        """Takes a trap in this cycle: every operation in the buffer is discarded."""
        self.dut.iss_flush.value = 1
        self.flush_now = True
        self.flushes += 1
        self.last_flush = self.now
        for op in self.cb:
            op.discarded = True
            op.state = "discarded"
            if op.kind == "st":
                op.dropped = self.now
            elif op.kind == "ld" and op.seen < 0:
                self.maybe_dropped.append(op)
        self.cb.clear()

    # -------------------------------------------------------------------------
    # Issue
    # -------------------------------------------------------------------------
    def _issue(self):
        dut = self.dut
        lq_full = read(dut.rf_lq_full)
        sq_full = read(dut.rf_sq_full)
        self.lq_full_seen += int(bool(lq_full))
        self.sq_full_seen += int(bool(sq_full))
        if self.flush_now and not (self.alloc_at_flush and self.rng.random() < self.alloc_at_flush):
            return
        if self.rng.random() >= self.issue_probability or len(self.cb) >= CB_DEPTH:
            return
        if not self.program and self.generator is not None:
            self.program.append(self.generator())
        if not self.program:
            return
        op = self.program[0]
        if op.kind == "ld" and lq_full:
            return
        if op.kind == "st" and sq_full:
            return
        self.program.pop(0)
        op.seq = self.seq
        self.seq += 1
        op.cb = self.cb_next
        op.issued = self.now
        op.state = "issued"
        self.cb_next = (self.cb_next + 1) % CB_DEPTH
        if op.kind == "ld":
            dut.iss_ld_alloc.value = 1
            dut.iss_ld_index.value = op.cb
            dut.iss_ld_addr.value = op.addr
            dut.iss_ld_size.value = op.size
            choice = read(self.free_first)
            if choice is None or bin(choice).count("1") != 1:
                self.error(f"no single free load entry at allocation: {choice}")
                return
            op.tag = choice.bit_length() - 1
            if op.tag in self.tags:
                self.error(f"load seq {op.seq} got tag {op.tag}, still held by load seq "
                           f"{self.tags[op.tag].seq}")
            if self.flush_now:
                op.discarded = True
                op.state = "discarded"
                return
            self.tags[op.tag] = op
            op.expected = self._expected_load(op)
            op.blockers = [store for store in self.stores
                           if store.accepted < 0 and store.dropped < 0
                           and overlaps(store.addr, store.size, op.addr, op.size)]
        elif op.kind == "st":
            dut.iss_st_alloc.value = 1
            dut.iss_st_addr.value = op.addr
            dut.iss_st_size.value = op.size
            self.stores = [store for store in self.stores
                           if store.accepted < 0 and store.dropped < 0]
            if self.flush_now:
                op.discarded = True
                op.dropped = self.now
                return
            self.stores.append(op)
        if not self.flush_now:
            self.cb.append(op)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Stream:
    """Random loads, stores and plain operations over a small address window,
    so that byte ranges overlap often."""

    def __init__(self, rng, window=128, base=0x7F00_1234_5000, far=0.05, loads=0.45,
                 stores=0.35, trap=0.01):
        self.rng = rng
        self.window = window
        self.base = base
        self.far = far
        self.loads = loads
        self.stores = stores
        self.trap = trap

    def address(self, size):
        nbytes = SIZE_BYTES[size]
        if self.rng.random() < self.far:
            return self.rng.getrandbits(64) & ~(nbytes - 1)
        return self.base + (self.rng.randrange(self.window) & ~(nbytes - 1))

    def __call__(self):
        pick = self.rng.random()
        size = self.rng.choice((0, 1, 2))
        if pick < self.loads:
            return Op("ld", self.address(size), size)
        if pick < self.loads + self.stores:
            return Op("st", self.address(size), size, self.rng.getrandbits(128),
                      latency=self.rng.randint(1, 12))
        return Op("alu", latency=self.rng.randint(1, 12), trap=self.rng.random() < self.trap)
