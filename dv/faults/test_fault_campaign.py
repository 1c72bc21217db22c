# ============================================================================
# test_fault_campaign.py : single-bit upsets under random streams
# ============================================================================

import json
import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

from rdq_tb.agents import SIZE_BYTES
from rdq_tb.bench import open_bench
from rdq_tb.checkers import producer_text
from rdq_tb.encodings import CAUSE, FMT, NREG, OP
from rdq_tb.faults import (OFFSET_PS, REGISTER_DATA, REGISTER_PARITY, FaultError,
                           FaultInjector)
from rdq_tb.operands import BINARY, DECIMAL, binary_word, decimal_finite, random_operand
from rdq_tb.program import CONVERT_SHARE, RandomStream, StreamMix, move_in

STREAM_OPS = int(os.environ.get("RDQ_FAULT_OPS", "40"))
RUN_LIMIT = 4000
ERROR_CAUSES = (CAUSE.CHK, CAUSE.PAR)
WORD_BITS = 32

# Streams that keep the target's unit busy, so that a flip lands while it
# holds an operation more often than under the general mix. The window is
# the span of cycles after the start of the stream in which the flip is
# made. The divider streams are short because every divide holds the unit.
# The load and store streams are long, so that each of the eight store
# queue entries takes a store more than once in the window, and stay in
# 128 bytes, so that most loads read bytes an earlier store wrote.
GENERAL = dict(dependent=0.4, reload=0.1, readback=0.05, convert=CONVERT_SHARE)
MEMORY = dict(opcodes=(OP.LD, OP.ST, OP.ADD), memory_span=128, misaligned=0.0, convert=0.0)
MIXES = {
    "dmul": (dict(opcodes=(OP.MUL, OP.FMA, OP.ADD), formats=(FMT.D64, FMT.D128)), 300, 24),
    "ddiv": (dict(opcodes=(OP.DIV, OP.SQRT, OP.ADD), formats=(FMT.D64, FMT.D128)), 300, 12),
    "bdiv": (dict(opcodes=(OP.DIV, OP.SQRT, OP.ADD), formats=(FMT.B128,)), 400, 12),
    "div":  (dict(opcodes=(OP.DIV, OP.SQRT, OP.ADD)), 400, 12),
    "lq":   (MEMORY, 160, 80),
    "sq":   (MEMORY, 160, 80),
}
GENERAL_WINDOW = 160

# Busy flops of the dividers (doc/architecture.rst section 10.6), logged
# with each flip so that a run shows how many flips met an operation
BUSY = {"ddiv": "u_div.u_ddiv.ddiv_busy", "bdiv": "u_div.u_bdiv.bdiv_busy"}

# Load and store data flops hold a value for a few cycles at most, so a
# flip into them waits from its drawn cycle until the flop holds data, at
# most HOLD_LIMIT cycles. A store in the request register is held only in
# a cycle the L1 does not accept it, because the bench takes an accepted
# request at the start of the cycle, before the flip.
STORE_ENTRY = re.compile(r"u_rf\.u_mem\.u_sq\.gen_entry\[(\d+)\]\.(data_q|par_q)")
HOLD_LIMIT = 300


def holder(flop):
    """Test for the cycles in which flop holds load or store data, or None."""
    entry = STORE_ENTRY.fullmatch(flop)
    if entry:
        base = f"u_rf.u_mem.u_sq.gen_entry[{entry.group(1)}]"
        return lambda faults, bench: (faults.value(f"{base}.valid_q") == 1
                                      and faults.value(f"{base}.done_q") == 1)
    if flop in ("u_rf.u_mem.mreq_wdata", "u_rf.u_mem.mreq_wpar"):
        return lambda faults, bench: (faults.value("u_rf.u_mem.mreq_valid") == 1
                                      and faults.value("u_rf.u_mem.mreq_write") == 1
                                      and not bench.l1.driven_ready)
    if flop in ("u_rf.u_mem.u_lq.ldq_wb_data", "u_rf.u_mem.u_lq.ldq_wb_par"):
        return lambda faults, bench: faults.value("u_rf.u_mem.u_lq.ldq_wb_valid") == 1
    return None


# Share of registers set to a finite value of moderate exponent. The
# testbench's own operand mix holds many zeros, specials and extreme
# exponents, whose results hide most datapath flips.
FINITE_SHARE = 0.8


def finite_operand(rng, fmt):
    if fmt in DECIMAL:
        form = DECIMAL[fmt]
        return decimal_finite(form, rng.getrandbits(1), rng.randint(1, form.max_coefficient),
                              rng.randint(-2 * form.digits, 2 * form.digits))
    form = BINARY[fmt]
    bias = (1 << (form.exponent - 1)) - 1
    return binary_word(form, rng.getrandbits(1), bias + rng.randint(-60, 60),
                       rng.getrandbits(form.fraction))


def parity(value):
    return sum((bin(value >> (WORD_BITS * word) & 0xFFFFFFFF).count("1") & 1) << word
               for word in range(4))


# ----------------------------------------------------------------------------
# Recorder
# ----------------------------------------------------------------------------
# Bench messages by what they say of the run. A value message means a wrong
# value left the block, a timing message only that a port moved in another
# cycle or order than the model predicts. A message in neither list ends
# the run as other.
VALUE_MESSAGES = ("report mismatch", "extra report", "never arrived",
                  "memory request changed", "is not aligned", "is not defined",
                  "has bytes above size", "carry X")
TIMING_MESSAGES = ("issue_ready", "trap report of tag", "trap_ack cannot be judged",
                   "latency ", "reported before its result write", "reported but never left IS",
                   "IS fired", "result source", "result tag of source", "observation net is X",
                   "obs_is_tag is X", "retire_valid", "retire fields changed",
                   "memory request withdrawn", "memory request seen while",
                   "store request carries tag", "load tag", "ninth load", "mreq_valid")


class Recorder:
    """Keeps the first deviation of a run from the model. A CHK or PAR trap
    report is a detection, a value message a corruption and the watchdog a
    hang, and each of them ends the run. A timing message is kept as a note
    and the run goes on, so that a wrong value behind it is still seen.
    Stores are compared here in program order, and a store left out
    (dropped for bad data) is only judged at the end of the run."""

    def __init__(self, bench):
        self.bench = bench
        self.first = None
        self.note = None
        self.notes = 0
        self.skipped = 0
        self.stores = 0
        for owner in (bench, bench.scoreboard, bench.latency):
            original = owner.error
            owner.error = self._wrap(original)
        observe = bench.scoreboard.observe
        bench.scoreboard.observe = lambda seen, cycle: self._observe(observe, seen, cycle)
        bench._check_store = self._check_store

    def clear(self):
        self.first = None
        self.note = None
        self.notes = 0
        self.skipped = 0
        self.stores = 0

    def _wrap(self, original):
        def error(message):
            kind = self._kind(message)
            if kind == "timing":
                # Kept out of the bench's error list, whose limit would end
                # the run when a timing deviation repeats every cycle
                self.notes += 1
                if self.note is None:
                    self.note = (self.bench.cycle, message.splitlines()[0])
                return
            self._note(kind, message)
            original(message)
        return error

    @staticmethod
    def _kind(message):
        if "watchdog" in message:
            return "hang"
        # An offered request must hold its fields, so a change of the store
        # data while offered has reached the memory port.
        if any(text in message for text in VALUE_MESSAGES):
            return "silent"
        if any(text in message for text in TIMING_MESSAGES):
            return "timing"
        return "other"

    def _note(self, kind, message):
        if self.first is None:
            lines = message.splitlines()
            self.first = (kind, self.bench.cycle, lines[0],
                          " | ".join(line.strip() for line in lines[1:]))

    def _observe(self, observe, seen, cycle):
        if seen.trap and seen.cause in ERROR_CAUSES:
            self._note("detected", f"cycle {cycle}: cause {seen.cause} mask {seen.host:#x}")
        return observe(seen, cycle)

    def _check_store(self, cycle, request):
        stores = self.bench.model.stores
        seen = (request.address, SIZE_BYTES.get(request.size), request.data)
        for index in range(self.stores, len(stores)):
            if tuple(stores[index]) == seen:
                self.skipped += index - self.stores
                self.stores = index + 1
                return
        wanted = "none left"
        if self.stores < len(stores):
            address, size, data = stores[self.stores]
            wanted = f"address={address:#x} bytes={size} data={data:#x}"
        self._note("silent", f"cycle {cycle}: store address={seen[0]:#x} bytes={seen[1]} "
                             f"data={seen[2]:#x} is no committed store of the model\n"
                             f"next committed store of the model {wanted}")


# ----------------------------------------------------------------------------
# One flip
# ----------------------------------------------------------------------------
def stream_for(flip, rng):
    """Register set-up and stream. Registers reset to zero, and a divide of
    zeros never enters the recurrence, so every register first takes an
    operand in one of the stream's formats."""
    options, window, count = MIXES.get(flip["unit"], ({}, GENERAL_WINDOW, STREAM_OPS))
    mix = StreamMix(**{**GENERAL, **options})
    formats = [fmt for fmt in mix.formats if fmt in (FMT.D64, FMT.D128, FMT.B128)]
    setup = []
    for reg in range(NREG):
        fmt = rng.choice(formats)
        if rng.random() < FINITE_SHARE:
            setup += move_in(reg, finite_operand(rng, fmt))
        else:
            setup += move_in(reg, random_operand(rng, fmt))
    return setup, RandomStream(rng, mix).take(count), window


async def restart(bench, recorder, rng):
    """Reset the block and the bench. The bench's own random streams (issue
    gaps, L1 ready and delays, trap acknowledge delays) are drawn again
    from the flip's seed, so that a flip run alone meets the same timing."""
    for agent in (bench, bench.issue, bench.retire, bench.trap, bench.l1):
        agent.rng = random.Random(rng.getrandbits(32))
    bench.issue.queue.clear()
    bench.issue.current = None
    bench.hung = False
    bench.errors.clear()
    recorder.clear()
    await bench.reset()
    recorder.clear()


def registers(faults, scoreboard):
    """Final register check on the register file flops. A wrong value is
    given with the operation that last wrote the register in the model."""
    model = scoreboard.model
    for reg in range(NREG):
        value = faults.value(REGISTER_DATA.format(index=reg))
        try:
            held_parity = faults.value(REGISTER_PARITY.format(index=reg))
        except FaultError:
            held_parity = None
        if value == model.regs[reg] and (held_parity is None or held_parity == parity(value)):
            continue
        if held_parity is not None and value is not None and held_parity != parity(value):
            return "detected", f"r{reg} fails its parity", ""
        context = scoreboard.producer.get(reg)
        text = producer_text(*context) if context else "no write since reset"
        seen = "X" if value is None else f"{value:#x}"
        return ("silent", f"r{reg} holds {seen}, model {model.regs[reg]:#x}",
                " | ".join(line.strip() for line in text.splitlines()))
    return "masked", "", ""


async def flip_when_held(bench, faults, flip, target):
    """Flip in the target cycle, or for a load or store data flop in the
    first cycle from there in which it holds data. Returns the cycle of the
    flip and, for those flops, whether it held data."""
    while bench.cycle < target:
        await bench.wait_cycles(1)
    held = holder(flip["flop"])
    if held is None:
        return await faults.flip(flip["flop"], flip["bit"]), None
    for _ in range(HOLD_LIMIT):
        # Read inside the cycle, after the edge has written the flops
        await Timer(OFFSET_PS, unit="ps")
        if held(faults, bench):
            return await faults.flip(flip["flop"], flip["bit"], bench.cycle), 1
        await bench.wait_cycles(1)
    return await faults.flip(flip["flop"], flip["bit"]), 0


async def run_flip(bench, faults, recorder, flip):
    rng = random.Random(flip["seed"])
    await restart(bench, recorder, random.Random(f"bench/{flip['seed']}"))
    setup, program, window = stream_for(flip, rng)
    record = {"id": flip["id"], "flop": flip["flop"], "bit": flip["bit"]}
    start = bench.cycle
    try:
        bench.push(setup)
        while bench.issue.busy:
            await bench.wait_cycles(1)
        start = bench.cycle
        bench.push(program)
        target = start + 1 + rng.randrange(window)
        cycle, held = await flip_when_held(bench, faults, flip, target)
        record["cycle"] = cycle - start
        if held is not None:
            record["held"] = held
        if flip["unit"] in BUSY:
            record["busy"] = faults.value(BUSY[flip["unit"]])
        while recorder.first is None and not bench.quiet and bench.cycle < cycle + RUN_LIMIT:
            await bench.wait_cycles(1)
    except FaultError as error:
        record.update({"class": "not run", "first": str(error)})
        return record
    except AssertionError:
        pass
    if recorder.first is None and not bench.quiet:
        recorder.first = ("hang", bench.cycle, "run did not finish", "")
    if recorder.first is None:
        await bench.wait_cycles(40)
    if recorder.first is None and recorder.skipped:
        recorder.first = ("silent", bench.cycle, f"{recorder.skipped} committed stores never sent",
                          "")
    if recorder.first is None:
        verdict, text, detail = registers(faults, bench.scoreboard)
        recorder.first = (verdict, bench.cycle, text, detail)
    verdict = recorder.first[0]
    if verdict == "masked" and recorder.note is not None:
        verdict = "timing"
    record.update({"class": verdict, "first": recorder.first[2]})
    if recorder.first[3]:
        record["detail"] = recorder.first[3]
    if recorder.note is not None:
        record["note"] = f"cycle {recorder.note[0] - start}: {recorder.note[1]}"
        record["notes"] = recorder.notes
    return record


@cocotb.test()
async def test_fault_campaign(dut):
    """Every flip of the job's plan, each after a reset and under its own
    short random stream, classified against the model."""
    flips = json.loads(Path(os.environ["RDQ_FAULT_PLAN"]).read_text())
    results = Path(os.environ["RDQ_FAULT_RESULTS"])
    bench = await open_bench(dut, "fault_campaign")
    faults = FaultInjector(bench)
    recorder = Recorder(bench)
    done = 0
    with results.open("w") as out:
        for flip in flips:
            record = await run_flip(bench, faults, recorder, flip)
            out.write(json.dumps(record) + "\n")
            out.flush()
            done += 1
    bench.log.info(f"FAULTS ran {done} of {len(flips)} flips")
    assert done == len(flips)
