# ============================================================================
# test_fault_campaign.py : single-bit upsets under random streams
# ============================================================================

import json
import os
import random
from pathlib import Path

import cocotb

from rdq_tb.agents import SIZE_BYTES
from rdq_tb.bench import open_bench
from rdq_tb.encodings import CAUSE, FMT, NREG, OP
from rdq_tb.faults import REGISTER_DATA, REGISTER_PARITY, FaultError, FaultInjector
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
GENERAL = dict(dependent=0.4, reload=0.1, readback=0.05, convert=CONVERT_SHARE)
MIXES = {
    "dmul": (dict(opcodes=(OP.MUL, OP.FMA, OP.ADD), formats=(FMT.D64, FMT.D128)), 300, 24),
    "ddiv": (dict(opcodes=(OP.DIV, OP.SQRT, OP.ADD), formats=(FMT.D64, FMT.D128)), 300, 12),
    "bdiv": (dict(opcodes=(OP.DIV, OP.SQRT, OP.ADD), formats=(FMT.B128,)), 400, 12),
    "div":  (dict(opcodes=(OP.DIV, OP.SQRT, OP.ADD)), 400, 12),
}
GENERAL_WINDOW = 160

# Busy flops of the dividers (doc/architecture.rst section 10.6), logged
# with each flip so that a run shows how many flips met an operation
BUSY = {"ddiv": "u_div.u_ddiv.ddiv_busy", "bdiv": "u_div.u_bdiv.bdiv_busy"}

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
class Recorder:
    """Keeps the first deviation of a run from the model. A CHK or PAR trap
    report is a detection. A report, store or register mismatch is a
    corruption, the watchdog a hang, and any other bench error is kept as
    other. Stores are compared here in program order, and a store left out
    (dropped for bad data) is only judged at the end of the run."""

    def __init__(self, bench):
        self.bench = bench
        self.first = None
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
        self.skipped = 0
        self.stores = 0

    def _wrap(self, original):
        def error(message):
            self._note(self._kind(message), message)
            original(message)
        return error

    @staticmethod
    def _kind(message):
        if "watchdog" in message:
            return "hang"
        if "report mismatch" in message or "extra report" in message or "never arrived" in message:
            return "silent"
        # An offered request must hold its fields, so a change of the store
        # data while offered has reached the memory port.
        if "memory request changed" in message:
            return "silent"
        return "other"

    def _note(self, kind, message):
        if self.first is None:
            self.first = (kind, self.bench.cycle, message.splitlines()[0])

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
        self._note("silent", f"cycle {cycle}: store address={seen[0]:#x} bytes={seen[1]} "
                             f"data={seen[2]:#x} is no committed store of the model")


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


async def restart(bench, recorder):
    bench.issue.queue.clear()
    bench.issue.current = None
    bench.hung = False
    bench.errors.clear()
    recorder.clear()
    await bench.reset()
    recorder.clear()


def registers(faults, model):
    """Final register check on the register file flops."""
    for reg in range(NREG):
        value = faults.value(REGISTER_DATA.format(index=reg))
        try:
            held_parity = faults.value(REGISTER_PARITY.format(index=reg))
        except FaultError:
            held_parity = None
        if value == model.regs[reg] and (held_parity is None or held_parity == parity(value)):
            continue
        if held_parity is not None and value is not None and held_parity != parity(value):
            return "detected", f"r{reg} fails its parity"
        return "silent", f"r{reg} holds {value}, model {model.regs[reg]:#x}"
    return "masked", ""


async def run_flip(bench, faults, recorder, flip):
    rng = random.Random(flip["seed"])
    await restart(bench, recorder)
    setup, program, window = stream_for(flip, rng)
    record = {"id": flip["id"], "flop": flip["flop"], "bit": flip["bit"]}
    try:
        bench.push(setup)
        while bench.issue.busy:
            await bench.wait_cycles(1)
        start = bench.cycle
        bench.push(program)
        target = start + 1 + rng.randrange(window)
        while bench.cycle < target:
            await bench.wait_cycles(1)
        record["cycle"] = (await faults.flip(flip["flop"], flip["bit"])) - start
        if flip["unit"] in BUSY:
            record["busy"] = faults.value(BUSY[flip["unit"]])
        while recorder.first is None and not bench.quiet and bench.cycle < target + RUN_LIMIT:
            await bench.wait_cycles(1)
    except FaultError as error:
        record.update({"class": "not run", "first": str(error)})
        return record
    except AssertionError:
        pass
    if recorder.first is None and not bench.quiet:
        recorder.first = ("hang", bench.cycle, "run did not finish")
    if recorder.first is None:
        await bench.wait_cycles(40)
    if recorder.first is None and recorder.skipped:
        recorder.first = ("silent", bench.cycle, f"{recorder.skipped} committed stores never sent")
    if recorder.first is None:
        verdict, text = registers(faults, bench.model)
        recorder.first = (verdict, bench.cycle, text)
    record.update({"class": recorder.first[0], "first": recorder.first[2]})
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
