# ============================================================================
# test_top_sequences.py : engine operations back to back, across traps and resets
# ============================================================================

import itertools

import cocotb

from rdq_model.seeding import seeded

from rdq_tb.bench import RESET_TO_READY, open_bench
from rdq_tb.encodings import (BINARY_SOURCES, CLASS_LATENCY, DECIMAL_FORMATS, DECIMAL_SOURCES,
                              DEFS, FMT, NX, OP, RADIX_CONVERSIONS, RM, control_value,
                              latency_class)
from rdq_tb.operands import (BINARY, DECIMAL, binary128_exact, binary128_random,
                             conversion_source, decimal_finite)
from rdq_tb.program import (Instr, arith, from_host, load, move_in, random_integer,
                            read_control, read_out, store, unary, write_control)
from rdq_tb.retire import wait_stopped, wait_until

# ----------------------------------------------------------------------------
# Register plan
# ----------------------------------------------------------------------------
# Operands sit in r0 to r15 and no sequence writes them, so no operation
# waits for a source. Narrow operands carry junk above their width, which a
# stale format select would read.
TRIPLES     = {FMT.B128: (0, 1, 2), FMT.D64: (3, 4, 5), FMT.D128: (6, 7, 8)}
SOURCE_REG  = {FMT.B64: 9, FMT.B128: 10, FMT.D32: 11, FMT.D64: 12, FMT.D128: 13}
INTEGER_REG = {FMT.D64: 14, FMT.D128: 15}
RESULTS     = list(range(16, 32))

ERROR_ADDRESS = 0x3000
STORE_ADDRESS = 0x3100

# ----------------------------------------------------------------------------
# Engine classes
# ----------------------------------------------------------------------------
II_BMUL = DEFS["RDQ_II_BMUL"]
UNIT = {"bmul": "binary multiplier", "fma": "binary multiplier", "dcvt": "binary multiplier",
        "cvdb": "binary multiplier", "cvbd": "binary multiplier",
        "dmul16": "decimal multiplier", "dmul34": "decimal multiplier",
        "dfma16": "decimal multiplier", "dfma34": "decimal multiplier",
        "ddiv16": "divide engine", "ddiv34": "divide engine", "dsqrt16": "divide engine",
        "dsqrt34": "divide engine", "bdiv": "divide engine"}


def hold(label):
    """Cycles from an operation's IS to the first IS of the next operation
    on its unit. The multipliers hand their results to the pipeline 4 cycles
    before the latency ends, and the divide engine is free once its result
    is forwarded."""
    if label in ("bmul", "fma", "dcvt"):
        return II_BMUL
    if UNIT[label] == "divide engine":
        return CLASS_LATENCY[label]
    return CLASS_LATENCY[label] - 4


# Kinds of the pair sequences, with the formats each takes
MULTIPLIER_KINDS = (
    ("binary MUL",  OP.MUL,     (FMT.B128,)),
    ("binary FMA",  OP.FMA,     (FMT.B128,)),
    ("decimal MUL", OP.MUL,     DECIMAL_FORMATS),
    ("decimal FMA", OP.FMA,     DECIMAL_FORMATS),
    ("CVTSF",       OP.CVTSF,   DECIMAL_FORMATS),
    ("CVTUF",       OP.CVTUF,   DECIMAL_FORMATS),
    ("CVTFS",       OP.CVTFS,   DECIMAL_FORMATS),
    ("CVTFU",       OP.CVTFU,   DECIMAL_FORMATS),
    ("CVTD32",      OP.CVTD32,  BINARY_SOURCES),
    ("CVTD64",      OP.CVTD64,  BINARY_SOURCES),
    ("CVTD128",     OP.CVTD128, BINARY_SOURCES),
    ("CVTB64",      OP.CVTB64,  DECIMAL_SOURCES),
    ("CVTB128",     OP.CVTB128, DECIMAL_SOURCES),
)

# One operation per class, grouped so that each group holds one operation
# of each unit
DIVIDES = (("DDIV16", OP.DIV, FMT.D64), ("DDIV34", OP.DIV, FMT.D128),
           ("BDIV", OP.DIV, FMT.B128), ("DSQRT16", OP.SQRT, FMT.D64),
           ("DSQRT34", OP.SQRT, FMT.D128), ("BSQRT", OP.SQRT, FMT.B128))
DECIMAL_MULTIPLIES = (("DFMA34", OP.FMA, FMT.D128), ("DMUL34", OP.MUL, FMT.D128),
                      ("DFMA16", OP.FMA, FMT.D64), ("DMUL16", OP.MUL, FMT.D64))
BINARY_MULTIPLIES = (("CVBD", OP.CVTD32, FMT.B128), ("CVDB", OP.CVTB64, FMT.D128),
                     ("FMA", OP.FMA, FMT.B128), ("BMUL", OP.MUL, FMT.B128),
                     ("DCVT", OP.CVTFS, FMT.D128))
GROUPS = tuple(zip(DIVIDES, itertools.cycle(DECIMAL_MULTIPLIES),
                   itertools.cycle(BINARY_MULTIPLIES)))

# Short operations that follow a group on the same units
FOLLOWERS = {"divide engine": (("DDIV16", OP.DIV, FMT.D64), ("DSQRT16", OP.SQRT, FMT.D64)),
             "decimal multiplier": (("DMUL16", OP.MUL, FMT.D64), ("DFMA16", OP.FMA, FMT.D64)),
             "binary multiplier": (("BMUL", OP.MUL, FMT.B128), ("DCVT", OP.CVTSF, FMT.D64))}

ATTRIBUTES = (RM.RNE, RM.RTZ, RM.RUP, RM.RDN, RM.RNA, RM.DYN)

# The fallback acknowledge, well inside the watchdog, answers a trap that
# the bench did not see before its report left, so the run goes on to
# report it.
FALLBACK_ACK = (200, 200)


def label_of(instr):
    return latency_class(instr.opcode, instr.fmt)


def latency_of(kind):
    return CLASS_LATENCY[latency_class(kind[1], kind[2])]


def unit_of(kind):
    return UNIT[latency_class(kind[1], kind[2])]


# ----------------------------------------------------------------------------
# Operations and operands
# ----------------------------------------------------------------------------
def engine(opcode, fmt, rm, dst, host=0, note=""):
    """One engine operation on the operand registers of its format."""
    if opcode in (OP.MUL, OP.FMA, OP.DIV):
        first, second, third = TRIPLES[fmt]
        return Instr(opcode, fmt, rm, first, second, third, dst, 0, note)
    if opcode == OP.SQRT:
        return unary(opcode, fmt, rm, TRIPLES[fmt][2], dst, note)
    if opcode in (OP.CVTSF, OP.CVTUF):
        return from_host(opcode, fmt, rm, host, dst, note)
    if opcode in (OP.CVTFS, OP.CVTFU):
        return unary(opcode, fmt, rm, INTEGER_REG[fmt], dst, note)
    return unary(opcode, fmt, rm, SOURCE_REG[fmt], dst, note)


def narrow(rng, fmt, value):
    bits = (DECIMAL.get(fmt) or BINARY[fmt]).bits
    return value if bits == 128 else value | rng.getrandbits(128 - bits) << bits


def finite(rng, fmt, sign):
    if fmt == FMT.B128:
        return binary128_random(rng, rng.randint(-60, 60), sign)
    form = DECIMAL[fmt]
    coefficient = rng.randint(10 ** (form.digits - 1), form.max_coefficient)
    return decimal_finite(form, sign, coefficient, rng.randint(-2 * form.digits, form.digits))


def small(fmt, value):
    if fmt == FMT.B128:
        return binary128_exact(value)
    return decimal_finite(DECIMAL[fmt], 0, value, 0)


def operand_setup(rng, exact=False):
    """Moves that load r0 to r15. Exact operands are small integers, whose
    products, sums, quotients and roots raise no flag."""
    values = {}
    for fmt, (first, second, third) in TRIPLES.items():
        if exact:
            divisor, quotient, root = (rng.randint(1, 99) for _ in range(3))
            words = (small(fmt, divisor * quotient), small(fmt, divisor), small(fmt, root * root))
        else:
            words = (finite(rng, fmt, rng.getrandbits(1)), finite(rng, fmt, rng.getrandbits(1)),
                     finite(rng, fmt, 0))
        for reg, word in zip((first, second, third), words):
            values[reg] = narrow(rng, fmt, word)
    for fmt, reg in SOURCE_REG.items():
        opcode = rng.choice([code for code, target in RADIX_CONVERSIONS.items()
                             if (fmt in DECIMAL) != (target in DECIMAL)])
        values[reg] = narrow(rng, fmt, conversion_source(rng, opcode, fmt, RADIX_CONVERSIONS[opcode]))
    for fmt, reg in INTEGER_REG.items():
        form = DECIMAL[fmt]
        coefficient = rng.randint(10, 10 ** rng.randint(2, min(form.digits, 20)))
        values[reg] = narrow(rng, fmt, decimal_finite(form, rng.random() < 0.2, coefficient,
                                                      rng.randint(-4, -1)))
    # Each half move reads its register, so the first halves of all
    # registers go ahead of the second halves and no move waits for another.
    halves = [move_in(reg, values[reg], high_first=rng.random() < 0.5) for reg in sorted(values)]
    return [pair[0] for pair in halves] + [pair[1] for pair in halves]


def other(rng, choices, previous):
    """A choice that differs from the previous one where the kind allows."""
    fresh = [choice for choice in choices if choice != previous]
    return rng.choice(fresh or list(choices))


def kind_op(rng, kind, dst, previous=(None, None), note=""):
    """An operation of a (label, opcode, format) kind with a rounding
    attribute that differs from the previous operation's."""
    label, opcode, fmt = kind
    rm = other(rng, ATTRIBUTES, previous[1])
    return engine(opcode, fmt, rm, dst, random_integer(rng), note or label)


def filler_adds(rng, count, start=0):
    program = []
    fmt, rm = None, None
    for index in range(count):
        fmt = other(rng, tuple(TRIPLES), fmt)
        rm = other(rng, ATTRIBUTES, rm)
        first, second, _ = TRIPLES[fmt]
        program.append(arith(rng.choice((OP.ADD, OP.SUB)), fmt, rm, first, second,
                             RESULTS[(start + index) % len(RESULTS)], note="filler"))
    return program


def every_pair(count):
    """A sequence over 0 .. count-1 in which every ordered pair, a value
    followed by itself included, stands side by side exactly once (a de
    Bruijn sequence of order two, opened at its start)."""
    sequence, word = [], [0] * 3

    def extend(position, period):
        if position > 2:
            if 2 % period == 0:
                sequence.extend(word[1:period + 1])
            return
        word[position] = word[position - period]
        extend(position + 1, period)
        for value in range(word[position - period] + 1, count):
            word[position] = value
            extend(position + 1, position)

    extend(1, 1)
    sequence.append(sequence[0])
    pairs = set(zip(sequence, sequence[1:]))
    assert len(sequence) == count * count + 1 and len(pairs) == count * count
    return sequence


# ----------------------------------------------------------------------------
# IS and result write cycles
# ----------------------------------------------------------------------------
WB_LOAD = 2


class Timeline:
    """IS cycles by tag and the first cycle of each reset, taken from the
    latency monitor's samples. An armed load gets its post program in the
    cycle it writes its entry, and a trap_ack pulse after it."""

    def __init__(self, bench):
        self.bench = bench
        self.issued = {}
        self.resets = []
        self.last = None
        self.armed = None
        self.written = None
        self.exact = False
        self.traps = 0
        self.placed = 0
        sample = bench.latency.sample

        def record(cycle, is_fire, is_tag, wb_fire, wb_tags, stall):
            if self.last is not None and cycle != self.last + 1:
                self.resets.append(self.last + 1)
            self.last = cycle
            if is_fire:
                self.issued[is_tag] = cycle
            if wb_fire >> WB_LOAD & 1:
                self._load_written(cycle, wb_tags >> (8 * WB_LOAD) & 0xFF)
            sample(cycle, is_fire, is_tag, wb_fire, wb_tags, stall)

        bench.latency.sample = record

    def clear(self):
        self.issued.clear()
        self.written = None
        self.exact = False

    def is_cycle(self, instr):
        return self.issued.get(self.bench.scoreboard.tags.get(id(instr)))

    def arm(self, instr, post):
        self.armed = (instr, post)

    # The trap of a failed load is taken in the cycle after the load writes
    # its entry and is outstanding from the cycle after that. The bench sees
    # it in that cycle only when the issue queue was empty before it, so the
    # pulse is placed by cycle only then. Otherwise the bench's early
    # acknowledge answers once it sees the trap.
    def _load_written(self, cycle, tag):
        if self.armed is None or self.bench.scoreboard.by_tag.get(tag) is not self.armed[0]:
            return
        _, post = self.armed
        self.armed = None
        self.written = cycle
        self.exact = not self.bench.issue.busy and self.bench.occupancy == 0
        self.traps += 1
        if self.exact:
            self.placed += 1
            self.bench.trap.scheduled.add(cycle + 2)
        self.bench.push(post)


def check_spacing(bench, timeline, program, what):
    """No engine operation enters IS before the older one on its unit lets
    it, cancelled operations included."""
    last = {}
    for instr in program:
        label = label_of(instr)
        cycle = timeline.is_cycle(instr)
        if label not in UNIT or cycle is None:
            continue
        unit = UNIT[label]
        if unit in last:
            older_cycle, older = last[unit]
            bench.check(cycle - older_cycle >= hold(label_of(older)),
                        f"{what}: {instr.text()} in IS {cycle - older_cycle} cycles after "
                        f"{older.text()}, the {unit} is held for {hold(label_of(older))}")
        last[unit] = (cycle, instr)


async def open_sequence_bench(dut, name):
    bench = await open_bench(dut, name, gap=0.0, ready=1.0, ack_delay=FALLBACK_ACK,
                             ack_mode="early", early_delay=(0, 0))
    bench.l1.ready_forced = 1
    bench.l1.error_addresses.add(ERROR_ADDRESS)
    return bench, Timeline(bench), seeded(name)


# ----------------------------------------------------------------------------
# Multiplier kinds in every order
# ----------------------------------------------------------------------------
async def multiplier_pairs(dut, name, stalled):
    bench, timeline, rng = await open_sequence_bench(dut, name)
    order = rng.sample(range(len(MULTIPLIER_KINDS)), len(MULTIPLIER_KINDS))
    sequence = [order[index] for index in every_pair(len(MULTIPLIER_KINDS))]
    seen_pairs = set()
    held = 0

    # Windows of 16 overlap by one operation, so every neighbouring pair of
    # the sequence is issued back to back inside one window.
    for start in range(0, len(sequence) - 1, len(RESULTS) - 1):
        window = sequence[start:start + len(RESULTS)]
        program = operand_setup(rng) + [write_control(control_value(0, 0, rng.randint(0, 4)))]
        # With the setup's 33 reports and 27 pads waiting, the report queue
        # fills behind the fourth engine operation, so commit stops while
        # the others complete.
        if stalled:
            program += [Instr(OP.MVRL, src0=reg, note="pad") for reg in range(27)]
        previous = (None, None)
        engines = []
        for dst, index in zip(RESULTS, window):
            label, opcode, formats = MULTIPLIER_KINDS[index]
            fmt = other(rng, formats, previous[0])
            instr = kind_op(rng, (label, opcode, fmt), dst, previous)
            engines.append(instr)
            previous = (fmt, instr.rm)
        seen_pairs |= set(zip(window, window[1:]))
        readback = [instr for reg in RESULTS for instr in read_out(reg)]

        timeline.clear()
        if stalled:
            bench.retire.ready_probability = 0.0
            first = bench.cycle
            bench.push(program + engines + readback)
            await wait_stopped(bench, quiet=60, limit=4000)
            held += bench.cycle - first
            bench.retire.ready_probability = 1.0
        else:
            bench.push(program + engines + readback)
        await bench.drain(settle=0)
        check_spacing(bench, timeline, engines, f"window at {start}")

    bench.log.info(f"PAIRS kinds={len(MULTIPLIER_KINDS)} pairs={len(seen_pairs)} "
                   f"retire_held_cycles={held}")
    await bench.finish()
    assert len(seen_pairs) == len(MULTIPLIER_KINDS) ** 2, f"{len(seen_pairs)} pairs issued"


@cocotb.test()
async def test_seq_multiplier_pairs(dut):
    """Every ordered pair of the thirteen multiplier kinds (binary and
    decimal MUL and FMA, the four decimal integer and five radix
    conversions) offered back to back, formats and rounding attributes
    changing on every operation."""
    await multiplier_pairs(dut, "test_seq_multiplier_pairs", stalled=False)


@cocotb.test()
async def test_seq_multiplier_pairs_stalled(dut):
    """The same pairs with retire_ready low until acceptance stops, so the
    report queue fills and commit stops while engine results arrive."""
    await multiplier_pairs(dut, "test_seq_multiplier_pairs_stalled", stalled=True)


# ----------------------------------------------------------------------------
# Divide chains
# ----------------------------------------------------------------------------
CHAIN_KINDS = (("binary MUL", OP.MUL, (FMT.B128,)), ("binary FMA", OP.FMA, (FMT.B128,)),
               ("decimal MUL", OP.MUL, (FMT.D64,)), ("DCVT", OP.CVTSF, (FMT.D64,)),
               ("ADD", OP.ADD, tuple(TRIPLES)), ("SUB", OP.SUB, tuple(TRIPLES)))
CHAIN_FOLLOWERS = 3


def chain_follower(rng, kind, dst, previous, exact):
    label, opcode, formats = kind
    fmt = other(rng, formats, previous[0])
    rm = other(rng, ATTRIBUTES, previous[1])
    if opcode in (OP.ADD, OP.SUB):
        first, second, _ = TRIPLES[fmt]
        return arith(opcode, fmt, rm, first, second, dst, note=label)
    host = rng.randint(0, 10 ** 15) if exact else random_integer(rng)
    return engine(opcode, fmt, rm, dst, host, note=label)


async def divide_chain(bench, timeline, rng, exact):
    """Every ordered pair of the six divide kinds. Each divide is followed
    by multiplies and adds, and the next divide waits in IS for the engine,
    so it must enter IS in the cycle its predecessor's result is forwarded.
    Followers come from classes whose pipeline slot cannot meet the next
    divide's, and at most one of them uses the decimal multiplier, so none
    holds the next divide behind it in the issue queue."""
    sequence = every_pair(len(DIVIDES))
    gaps = []
    per_window = len(RESULTS) // (CHAIN_FOLLOWERS + 1)
    for start in range(0, len(sequence) - 1, per_window - 1):
        window = sequence[start:start + per_window]
        program = operand_setup(rng, exact)
        if exact:
            program.append(write_control(control_value(NX, 0, rng.randint(0, 4))))
        divides, body = [], []
        previous = (None, None)
        results = iter(RESULTS)
        for index in window:
            divide = kind_op(rng, DIVIDES[index], next(results), previous)
            divides.append(divide)
            body.append(divide)
            previous = (divide.fmt, divide.rm)
            for kind in rng.sample(CHAIN_KINDS, CHAIN_FOLLOWERS):
                follower = chain_follower(rng, kind, next(results), previous, exact)
                body.append(follower)
                previous = (follower.fmt, follower.rm)
        readback = [instr for reg in RESULTS for instr in read_out(reg)]
        timeline.clear()
        await bench.run(program + body + readback, settle=0)
        check_spacing(bench, timeline, body, "divide chain")
        for older, younger in zip(divides, divides[1:]):
            first, second = timeline.is_cycle(older), timeline.is_cycle(younger)
            if first is None or second is None:
                bench.error(f"divide chain: {older.text()} or {younger.text()} never in IS")
                continue
            gaps.append(second - first - CLASS_LATENCY[label_of(older)])
            bench.check(second - first == CLASS_LATENCY[label_of(older)],
                        f"divide chain: {younger.text()} in IS {second - first} cycles after "
                        f"{older.text()}, expected {CLASS_LATENCY[label_of(older)]}")
    return gaps


@cocotb.test()
async def test_seq_divide_chain(dut):
    """Every ordered pair of DIV and SQRT in D64, D128 and B128, each
    divide followed at once by multiplies and adds and the next divide in
    the cycle the engine allows: once with traps off, so every divide
    commits early, and once on exact operands with the inexact trap
    enabled, which refuses every early commit."""
    bench, timeline, rng = await open_sequence_bench(dut, "test_seq_divide_chain")
    for exact in (False, True):
        gaps = await divide_chain(bench, timeline, rng, exact)
        await bench.run([write_control(0)], settle=0)
        bench.log.info(f"CHAIN exact={exact} pairs={len(gaps)} late={sum(1 for gap in gaps if gap)}")
    await bench.finish()


# ----------------------------------------------------------------------------
# Traps in flight
# ----------------------------------------------------------------------------
def failing_load(note="load error, traps"):
    return load(FMT.D128, ERROR_ADDRESS, RESULTS[15], note=note)


def post_program(rng, kinds, in_flight):
    """Operations offered from the cycle the trap is taken: one of a
    different kind on each unit the group holds, a control register read,
    and read-backs of every destination."""
    program, destinations = [], []
    for unit in sorted({unit_of(kind) for kind in kinds}):
        taken = {kind[0] for kind in kinds}
        follower = next(kind for kind in FOLLOWERS[unit] if kind[0] not in taken)
        dst = RESULTS[8 + len(destinations)]
        program.append(kind_op(rng, follower, dst, note=f"{follower[0]} after"))
        destinations.append(dst)
    program.append(read_control(note="after"))
    for reg in [instr.dst for instr in in_flight] + destinations:
        program += read_out(reg)
    return program


def trap_landed(bench, timeline, record, what):
    """Where the bench can see it, the trap of the failed load is taken and
    acknowledged where the specification puts them, and the operation held
    on the issue port is accepted in the cycle after the acknowledge.
    Returns the cycle the trap is taken by the specification."""
    written = timeline.written
    if written is None:
        bench.error(f"{what}: the failing load never wrote its entry")
        return None
    bench.check(record.acked is not None, f"{what}: the trap was never acknowledged")
    if timeline.exact:
        bench.check(record.taken == written + 1,
                    f"{what}: trap taken at {record.taken}, the load wrote its entry at {written}")
        bench.check(record.acked == written + 2,
                    f"{what}: trap_ack honoured at {record.acked}, sent at {written + 2}")
        after = [cycle for cycle in bench.accept_cycles[-40:] if cycle > written + 2]
        bench.check(after and after[0] == written + 3,
                    f"{what}: trap_ack at {written + 2}, first acceptance after it at "
                    f"{after[0] if after else 'none'}")
    return written + 1


async def trap_round(bench, timeline, rng, program, trapping, in_flight, kinds, delay):
    timeline.clear()
    bench.l1.delay = (delay, delay)
    post = post_program(rng, kinds, in_flight)
    timeline.arm(trapping, post)
    records = len(bench.trap_history)
    bench.push(program)
    await bench.drain(settle=0)
    check_spacing(bench, timeline, program + post, f"trap round, delay {delay}")
    if len(bench.trap_history) <= records:
        bench.error(f"the failing load {trapping.text()} was not predicted to trap")
        return {}, {}
    record = bench.trap_history[records]
    taken = trap_landed(bench, timeline, record, f"delay {delay}")
    offsets, acks = {}, {}
    for instr, kind in zip(in_flight, kinds):
        cycle = timeline.is_cycle(instr)
        if taken is not None and cycle is not None:
            offsets[kind[0]] = taken - cycle
            if record.acked is not None and taken > cycle:
                acks[kind[0]] = record.acked - cycle
    return offsets, acks


def coverage(bench, covered, kinds, what, low=None):
    """Every offset from low, or from the smallest one reached, to the
    result write of each kind."""
    for kind in kinds:
        offsets = covered.get(kind[0], {0})
        wanted = set(range(min(offsets) if low is None else low, latency_of(kind) + 1))
        missing = sorted(wanted - covered.get(kind[0], set()))
        bench.log.info(f"COVER {what} kind={kind[0]} from={min(wanted)} to={max(wanted)} "
                       f"missing={missing}")
        bench.check(not missing, f"{what}: nothing at IS + {missing} of {kind[0]}")


# The trap is taken a fixed number of cycles after the failing load is
# accepted, plus the L1 delay. Fillers between the load and the group reach
# the offsets below that, down to a trap in the IS cycle of the group's last
# operation.
FILLERS_MAX = 10


@cocotb.test()
async def test_seq_trap_cancels_engines(dut):
    """An older load that fails in the L1 traps while one operation of each
    unit is in flight, in every cycle from IS to the result write of each.
    trap_ack comes in the first cycle the trap is outstanding, and a
    different operation of each unit is offered from the cycle the trap is
    taken, so it is accepted in the first cycle issue reopens."""
    bench, timeline, rng = await open_sequence_bench(dut, "test_seq_trap_cancels_engines")
    covered, acked = {}, {}
    for group in GROUPS:
        await bench.run(operand_setup(rng), settle=0)
        longest = max(latency_of(kind) for kind in group)
        plans = [(fillers, 1) for fillers in range(FILLERS_MAX, 0, -1)]
        plans += [(0, delay) for delay in range(1, 3 * longest)]
        for fillers, delay in plans:
            trapping = failing_load()
            in_flight = [kind_op(rng, kind, RESULTS[index]) for index, kind in enumerate(group)]
            program = [trapping] + filler_adds(rng, fillers, 3) + in_flight
            offsets, acks = await trap_round(bench, timeline, rng, program, trapping, in_flight,
                                             group, delay)
            for label, offset in offsets.items():
                covered.setdefault(label, set()).add(offset)
            for label, offset in acks.items():
                acked.setdefault(label, set()).add(offset)
            if all(offsets.get(kind[0], -1) > latency_of(kind) for kind in group):
                break
    kinds = [kind for group in GROUPS for kind in group]
    coverage(bench, covered, kinds, "trap cancel", low=1)
    coverage(bench, acked, kinds, "trap_ack cancel")
    bench.log.info(f"TRAPS loads={timeline.traps} acknowledged_by_cycle={timeline.placed}")
    await bench.finish()


@cocotb.test()
async def test_seq_trap_behind_divide(dut):
    """A divide or square root of each kind commits early and a younger
    load that fails in the L1 traps in every cycle the divide is in flight
    from the first the load reaches. The divide finishes and reports ahead
    of the trap, and the next divide, offered from the cycle the trap is
    taken, waits for it. An illegal operation right behind the divide traps
    before any load can."""
    bench, timeline, rng = await open_sequence_bench(dut, "test_seq_trap_behind_divide")
    covered, acked = {}, {}
    for kind in DIVIDES:
        await bench.run(operand_setup(rng), settle=0)
        latency = latency_of(kind)

        # Illegal operation at once
        divide = kind_op(rng, kind, RESULTS[0])
        post = post_program(rng, (kind,), [divide])
        timeline.clear()
        await bench.run([divide, Instr(0x3F, note="undefined opcode, traps")] + post, settle=0)

        for delay in range(1, latency + 2):
            trapping = failing_load()
            divide = kind_op(rng, kind, RESULTS[0])
            offsets, acks = await trap_round(bench, timeline, rng, [divide, trapping], trapping,
                                             [divide], (kind,), delay)
            if kind[0] in offsets:
                covered.setdefault(kind[0], set()).add(offsets[kind[0]])
            if kind[0] in acks:
                acked.setdefault(kind[0], set()).add(acks[kind[0]])
            if offsets.get(kind[0], 0) > latency:
                break
    coverage(bench, covered, DIVIDES, "trap behind divide")
    coverage(bench, acked, DIVIDES, "trap_ack behind divide")
    bench.log.info(f"TRAPS loads={timeline.traps} acknowledged_by_cycle={timeline.placed}")
    await bench.finish()


# ----------------------------------------------------------------------------
# Reset in flight
# ----------------------------------------------------------------------------
def first_access(rng, index, kinds):
    """The operation held on the issue port across the release: an engine
    operation of another kind on a unit the group held, a register read, a
    store or a load."""
    choice = index % 4
    if choice == 0:
        unit = unit_of(kinds[index // 4 % len(kinds)])
        kind = next(kind for kind in FOLLOWERS[unit] if kind[0] not in {k[0] for k in kinds})
        return kind_op(rng, kind, RESULTS[8], note="first after reset")
    if choice == 1:
        return Instr(OP.MVRL, src0=rng.choice(RESULTS[:3]), note="first after reset")
    if choice == 2:
        return store(FMT.D128, rng.choice(RESULTS[:3]), STORE_ADDRESS, note="first after reset")
    return load(FMT.D64, STORE_ADDRESS + 8, RESULTS[9], note="first after reset")


@cocotb.test()
async def test_seq_reset_in_flight(dut):
    """A reset lands in flight of one operation of each unit, at offsets
    that step through the longest of them and hit the pipeline hand-over of
    each, and an operation held on the issue port across the release is
    accepted in the first cycle the block allows."""
    bench, timeline, rng = await open_sequence_bench(dut, "test_seq_reset_in_flight")
    landed = {}
    rounds = 0
    for group in GROUPS:
        longest = max(latency_of(kind) for kind in group)
        marks = {latency_of(kind) + step for kind in group for step in (-5, -4, -3, -1)}
        for offset in sorted(set(range(1, longest + 2, 5)) | marks):
            in_flight = [kind_op(rng, kind, RESULTS[index]) for index, kind in enumerate(group)]
            timeline.clear()
            bench.push(operand_setup(rng) + in_flight)
            await wait_until(bench, lambda: timeline.is_cycle(in_flight[-1]) is not None
                             and not bench.issue.busy, 400, "group in IS")
            start = timeline.is_cycle(in_flight[0])
            await bench.wait_cycles(max(0, start + offset - bench.cycle))
            bench.push([first_access(rng, rounds, group)])
            await bench.reset(rng.randint(2, 4), rng.randint(1, 2000), rng.randint(1, 2000))
            asserted = timeline.resets[-1]
            for instr, kind in zip(in_flight, group):
                landed.setdefault(kind[0], set()).add(asserted - timeline.is_cycle(instr))
            await bench.drain(settle=0)
            bench.check(bench.first_accept[-1] == RESET_TO_READY,
                        f"reset at IS + {asserted - start}: first operation accepted "
                        f"{bench.first_accept[-1]} cycles after the release edge")
            bench.push(post_program(rng, group, in_flight))
            await bench.drain(settle=0)
            rounds += 1
    for group in GROUPS:
        for kind in group:
            inside = sorted(offset for offset in landed[kind[0]] if 0 < offset < latency_of(kind))
            bench.log.info(f"RESET kind={kind[0]} inside={inside}")
            bench.check(len(inside) >= 3, f"only {len(inside)} resets inside {kind[0]}")
    bench.log.info(f"RESET rounds={rounds}")
    await bench.finish()
