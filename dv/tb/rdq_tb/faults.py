# ============================================================================
# faults.py : flop upsets and held nets for fault injection
# ============================================================================

import cocotb
from cocotb.handle import Deposit, Force, Release
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from .agents import read
from .encodings import DEFS, OP

# ----------------------------------------------------------------------------
# Flop and net names below rdq_top
# ----------------------------------------------------------------------------
REGISTER_DATA   = "u_rf.gen_reg[{index}].value_q"
REGISTER_PARITY = "u_rf.gen_reg[{index}].par_q"
ENTRY_DATA      = "u_iss.u_cb.gen_entry[{index}].data_q"
ENTRY_PARITY    = "u_iss.u_cb.gen_entry[{index}].par_q"
OPERAND_DATA    = ("u_iss.u_is.iss_src0_e1", "u_iss.u_is.iss_src1_e1", "u_iss.u_is.iss_src2_e1")
OPERAND_PARITY  = ("u_iss.u_is.iss_par0_e1", "u_iss.u_is.iss_par1_e1", "u_iss.u_is.iss_par2_e1")
STORE_DATA      = "u_rf.u_mem.u_sq.gen_entry[{index}].data_q"
STORE_PARITY    = "u_rf.u_mem.u_sq.gen_entry[{index}].par_q"
OFFER_DATA      = "u_rf.u_mem.mreq_wdata"
OFFER_PARITY    = "u_rf.u_mem.mreq_wpar"
LOAD_DATA       = "u_rf.u_mem.u_lq.ldq_wb_data"
LOAD_PARITY     = "u_rf.u_mem.u_lq.ldq_wb_par"
CHECK_NETS      = {"bmul": "bmul_chk_e6", "dmul": "dmul_chk_e6", "div": "div_chk_e6",
                   "add": "add_chk_e8"}

BUFFER_DEPTH = DEFS["RDQ_CB_DEPTH"]
STORE_DEPTH  = DEFS["RDQ_SQ_DEPTH"]

# A change made right at the edge could land before the flops take their
# new value, so every change is made this far into the cycle.
OFFSET_PS = 300


class FaultError(AssertionError):
    pass


def resolve(dut, path):
    """Handle of a flop or net named by a dotted path below rdq_top, with
    generate indices in brackets."""
    handle = dut
    for part in path.split("."):
        name, _, index = part.partition("[")
        try:
            handle = getattr(handle, name)
            if index:
                handle = handle[int(index.rstrip("]"))]
        except (AttributeError, IndexError, KeyError) as error:
            raise FaultError(f"fault target {path} not found in the design ({error})") from None
    return handle


# ----------------------------------------------------------------------------
# Injector
# ----------------------------------------------------------------------------
class FaultInjector:
    """Changes flops and nets of the running design at given bench cycles
    and keeps a log of what it did. It also records, per tag, the cycle of
    every IS and result write at the observation nets since the last reset."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.log = []
        self.issued = {}
        self.written = {}
        self.issue_count = 0
        self.issue_order = {}
        self.store_count = 0
        self.store_order = {}
        self.watcher = cocotb.start_soon(self._watch())

    # ------------------------------------------------------------------------
    # Observation
    # ------------------------------------------------------------------------
    async def _watch(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        writes = ((dut.obs_wb_fire, dut.obs_wb_tag), (dut.obs_dwb_fire, dut.obs_dwb_tag),
                  (dut.obs_lwb_fire, dut.obs_lwb_tag))
        while True:
            await edge
            await ReadOnly()
            cycle = self.bench.cycle
            if self.bench.reset_low:
                self.issued.clear()
                self.written.clear()
                self.issue_count = 0
                self.store_count = 0
                continue
            if read(dut.obs_is_fire) == 1:
                tag = read(dut.obs_is_tag)
                self.issued[tag] = cycle
                self.issue_order[tag] = self.issue_count
                self.issue_count += 1
                instr = self.bench.scoreboard.by_tag.get(tag)
                if instr is not None and instr.opcode == OP.ST:
                    self.store_order[tag] = self.store_count
                    self.store_count += 1
            for fire, tag_net in writes:
                if read(fire) == 1:
                    self.written[read(tag_net)] = cycle

    def tag_of(self, instr):
        return self.bench.scoreboard.tags.get(id(instr))

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await self.bench.wait_cycles(1)
        raise FaultError(f"cycle {self.bench.cycle}: {what} not seen within {limit} cycles")

    async def issue_cycle(self, instr, limit=400):
        """Cycle in which instr was in IS."""
        def seen():
            tag = self.tag_of(instr)
            accepted = self.bench.scoreboard.accept_cycles.get(id(instr))
            return tag is not None and self.issued.get(tag, -1) >= accepted
        await self.until(seen, limit, f"IS of {instr.text()}")
        return self.issued[self.tag_of(instr)]

    async def write_cycle(self, instr, limit=400):
        """Cycle in which instr's result was written to its entry."""
        start = await self.issue_cycle(instr, limit)
        await self.until(lambda: self.written.get(self.tag_of(instr), -1) > start, limit,
                         f"result write of {instr.text()}")
        return self.written[self.tag_of(instr)]

    async def entry_of(self, instr, expected=None, mask=(1 << 128) - 1):
        """Completion buffer entry of an issued instr, from the in-order
        allocation since reset. With expected, the entry's data must match
        it under mask, and a single other matching entry is taken instead
        when the allocation guess does not. The entries are read inside the
        cycle, after the last edge has written them."""
        await self._enter(None)
        guess = self.issue_order[self.tag_of(instr)] % BUFFER_DEPTH
        return self._pick(ENTRY_DATA, BUFFER_DEPTH, guess, expected, mask, instr)

    async def store_entry_of(self, instr, expected=None, mask=(1 << 128) - 1):
        """Store queue entry of an issued store, in the same way."""
        await self._enter(None)
        guess = self.store_order[self.tag_of(instr)] % STORE_DEPTH
        return self._pick(STORE_DATA, STORE_DEPTH, guess, expected, mask, instr)

    def _pick(self, template, depth, guess, expected, mask, instr):
        if expected is None:
            return guess
        values = [self.value(template.format(index=index)) for index in range(depth)]
        if values[guess] is not None and (values[guess] ^ expected) & mask == 0:
            return guess
        matches = [index for index, value in enumerate(values)
                   if value is not None and (value ^ expected) & mask == 0]
        if len(matches) != 1:
            raise FaultError(f"{instr.text()}: entry {guess} holds {values[guess]}, not "
                             f"{expected:#x}, and {len(matches)} other entries match")
        self.bench.log.warning(f"{instr.text()}: found in entry {matches[0]}, allocation "
                               f"order gave {guess}")
        return matches[0]

    # ------------------------------------------------------------------------
    # Access
    # ------------------------------------------------------------------------
    def handle(self, path):
        return resolve(self.dut, path)

    def value(self, path):
        """Integer value of a flop or net, None while it holds X or Z."""
        return read(self.handle(path))

    async def enter(self, cycle=None):
        """Move into a bench cycle, after its edge has loaded the flops, to
        read them before a change in the same cycle."""
        return await self._enter(cycle)

    async def _enter(self, cycle):
        """Move to OFFSET_PS into the given bench cycle, or into the cycle
        under way when cycle is None."""
        bench = self.bench
        await Timer(OFFSET_PS, unit="ps")
        if cycle is None:
            return bench.cycle
        while bench.cycle < cycle:
            await RisingEdge(self.dut.clk)
            await Timer(OFFSET_PS, unit="ps")
        if bench.cycle > cycle:
            raise FaultError(f"cycle {cycle} asked for a fault, but cycle {bench.cycle} "
                             f"is under way")
        return bench.cycle

    def _bits(self, path, bit):
        handle = self.handle(path)
        width = len(handle)
        if not 0 <= bit < width:
            raise FaultError(f"bit {bit} is outside {path} ({width} bits)")
        value = read(handle)
        if value is None:
            raise FaultError(f"{path} holds X or Z, so bit {bit} cannot be inverted")
        return handle, value

    # ------------------------------------------------------------------------
    # Faults
    # ------------------------------------------------------------------------
    async def flip(self, path, bit, cycle=None):
        """Deposit the inverted bit into a flop. The flop keeps it until the
        design writes the flop again."""
        cycle = await self._enter(cycle)
        handle, before = self._bits(path, bit)
        after = before ^ (1 << bit)
        handle.value = Deposit(after)
        self.log.append((cycle, "flip", path, bit, before, after))
        return cycle

    async def force(self, path, value, cycles=1, cycle=None):
        """Hold a flop or net at value across the next cycles edges, then
        release it. A released net follows its driver again at once, and a
        released flop keeps the value until its next write."""
        cycle = await self._enter(cycle)
        handle = self.handle(path)
        before = read(handle)
        handle.value = Force(value)
        self.log.append((cycle, "force", path, None, before, value))
        await self._enter(cycle + cycles)
        handle.value = Release()
        self.log.append((cycle + cycles, "release", path, None, value, None))
        return cycle

    async def force_bit(self, path, bit, level=1, cycles=1, cycle=None):
        """Force one bit of a vector, holding the other bits at the values
        they have when the force starts."""
        cycle = await self._enter(cycle)
        handle, before = self._bits(path, bit)
        value = (before | (1 << bit)) if level else (before & ~(1 << bit))
        await self.force(path, value, cycles, cycle)
        return cycle

    def start(self, coroutine):
        """Run a fault coroutine beside the test."""
        return cocotb.start_soon(coroutine)

    # ------------------------------------------------------------------------
    # Register file faults, declared to the scoreboard as well
    # ------------------------------------------------------------------------
    async def upset_register(self, reg, bit=None, word=None, cycle=None):
        """Invert data bit bit or parity bit word of register reg. The block
        must hold no operation that writes reg, because the model takes the
        fault after every operation accepted so far."""
        if (bit is None) == (word is None):
            raise FaultError("give either a data bit or a parity word")
        if bit is not None:
            done = await self.flip(REGISTER_DATA.format(index=reg), bit, cycle)
            self.bench.scoreboard.flip_data(reg, bit)
        else:
            done = await self.flip(REGISTER_PARITY.format(index=reg), word, cycle)
            self.bench.scoreboard.flip_parity(reg, word)
        return done
