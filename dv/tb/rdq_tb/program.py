# ============================================================================
# program.py : operation builders and random streams
# ============================================================================

from dataclasses import dataclass

from .built import pairs as built_pairs
from .encodings import (FMT, LEGAL_FORMATS, NREG, OP, OPCODE_NAMES, FORMAT_NAMES,
                        RADIX_CONVERSIONS, ROUNDING_NAMES, RM, WRITES_REGISTER, control_value)
from .operands import (BINARY, DECIMAL, conversion_source, fma_operands, random_operand,
                       sqrt_operand)

MASK64 = (1 << 64) - 1
ACCESS_BYTES = {FMT.D32: 4, FMT.D64: 8, FMT.B64: 8, FMT.D128: 16, FMT.B128: 16}


@dataclass
class Instr:
    opcode: int
    fmt:    int = 0
    rm:     int = 0
    src0:   int = 0
    src1:   int = 0
    src2:   int = 0
    dst:    int = 0
    host:   int = 0
    note:   str = ""
    readback: tuple = None
    error:  object = None

    def text(self):
        name = OPCODE_NAMES.get(self.opcode, f"op{self.opcode:#04x}")
        fmt = FORMAT_NAMES.get(self.fmt, str(self.fmt))
        rm = ROUNDING_NAMES.get(self.rm, str(self.rm))
        body = (f"{name} fmt={fmt} rm={rm} src={self.src0},{self.src1},{self.src2} "
                f"dst={self.dst} host={self.host:#x}")
        return f"{body} [{self.note}]" if self.note else body


# ----------------------------------------------------------------------------
# Builders
# ----------------------------------------------------------------------------
def arith(opcode, fmt, rm, src0, src1, dst, note=""):
    return Instr(opcode, fmt, rm, src0, src1, 0, dst, 0, note)


def fma(rm, src0, src1, src2, dst, note=""):
    return Instr(OP.FMA, FMT.B128, rm, src0, src1, src2, dst, 0, note)


def unary(opcode, fmt, rm, src0, dst, note=""):
    return Instr(opcode, fmt, rm, src0, 0, 0, dst, 0, note)


def from_host(opcode, fmt, rm, value, dst, note=""):
    """CVTSF, CVTUF and SCALEB take an integer on the host data."""
    return Instr(opcode, fmt, rm, 0, 0, 0, dst, value & MASK64, note)


def scaleb(fmt, rm, src0, count, dst, note=""):
    return Instr(OP.SCALEB, fmt, rm, src0, 0, 0, dst, count & MASK64, note)


def load(fmt, address, dst, note=""):
    return Instr(OP.LD, fmt, 0, 0, 0, 0, dst, address & MASK64, note)


def store(fmt, src0, address, note=""):
    return Instr(OP.ST, fmt, 0, src0, 0, 0, 0, address & MASK64, note)


# Register operands per opcode, the rest come from the host data
SOURCES = {OP.FMA: 3, OP.CVTSF: 0, OP.CVTUF: 0, OP.LD: 0}
SOURCES.update({opcode: 1 for opcode in (
    OP.RINT, OP.RINTX, OP.SCALEB, OP.LOGB, OP.CLASS, OP.NEG, OP.ABS, OP.SQRT,
    OP.CVTW, OP.CVTN, OP.CVTFS, OP.CVTFU, OP.ST, *RADIX_CONVERSIONS)})


def source_count(opcode):
    return SOURCES.get(opcode, 2)


def move_in(reg, value, high_first=False):
    low = Instr(OP.MVHL, src0=reg, dst=reg, host=value & MASK64, note=f"load r{reg}")
    high = Instr(OP.MVHH, src0=reg, dst=reg, host=(value >> 64) & MASK64,
                 note=f"load r{reg}")
    return [high, low] if high_first else [low, high]


def read_out(reg):
    return [Instr(OP.MVRL, src0=reg, readback=(reg, 0), note=f"read r{reg}"),
            Instr(OP.MVRH, src0=reg, readback=(reg, 1), note=f"read r{reg}")]


def write_control(value, note=""):
    return Instr(OP.WRCR, host=value & MASK64, note=note)


def read_control(note=""):
    return Instr(OP.RDCR, note=note)


# ----------------------------------------------------------------------------
# Rounding attributes
# ----------------------------------------------------------------------------
# DYN is listed once for every mode the control register can hold.
ATTRIBUTES = [(rm, 0) for rm in (RM.RNE, RM.RTZ, RM.RUP, RM.RDN, RM.RNA)] + \
             [(RM.DYN, mode) for mode in (RM.RNE, RM.RTZ, RM.RUP, RM.RDN, RM.RNA)]


def attribute_text(attribute):
    rm, mode = attribute
    if rm == RM.DYN:
        return f"DYN({ROUNDING_NAMES[mode]})"
    return ROUNDING_NAMES[rm]


# ----------------------------------------------------------------------------
# Directed cases
# ----------------------------------------------------------------------------
@dataclass
class Case:
    opcode:    int
    fmt:       int
    attribute: tuple
    a:         int
    b:         int = 0
    name:      str = ""
    c:         int = 0
    host:      int = 0


OPERAND_REGS = 16


def case_program(cases, enables=0, batch=8):
    """Load operands, run each case into its own register and read it back.

    Cases are grouped by rounding attribute so that the control register is
    written only when the dynamic mode changes. A group holds at most batch
    cases and as many as their operands fit in r0 to r15, and its results go
    to r16 upward.
    """
    program = []
    mode = None
    ordered = sorted(cases, key=lambda case: case.attribute[1] if case.attribute[0] == RM.DYN else -1)
    start = 0
    while start < len(ordered):
        group = []
        used = 0
        while (start + len(group) < len(ordered) and len(group) < batch
               and used + max(1, source_count(ordered[start + len(group)].opcode)) <= OPERAND_REGS):
            used += max(1, source_count(ordered[start + len(group)].opcode))
            group.append(ordered[start + len(group)])
        start += len(group)

        # Operands
        placed = []
        reg = 0
        for case in group:
            values = (case.a, case.b, case.c)[:source_count(case.opcode)]
            regs = []
            for value in values:
                program += move_in(reg, value)
                regs.append(reg)
                reg += 1
            if not regs:
                reg += 1
            placed.append(regs + [0] * (3 - len(regs)))

        # Operations
        for index, (case, regs) in enumerate(zip(group, placed)):
            rm, wanted = case.attribute
            if rm == RM.DYN and wanted != mode:
                program.append(write_control(control_value(enables, 0, wanted),
                                             note=f"mode {ROUNDING_NAMES[wanted]}"))
                mode = wanted
            note = f"{case.name} {attribute_text(case.attribute)}".strip()
            program.append(Instr(case.opcode, case.fmt, rm, regs[0], regs[1], regs[2],
                                 OPERAND_REGS + index, case.host & MASK64, note))

        # Results
        for index, case in enumerate(group):
            if case.opcode in WRITES_REGISTER:
                program += read_out(OPERAND_REGS + index)
    return program


def pair_cases(fmt, named, opcodes=(OP.ADD, OP.SUB), attributes=None, full=False):
    """Every ordered pair of named operands for each opcode.

    Without full, each pair takes one attribute per opcode in rotation, so
    every attribute meets every operand class across the sweep.
    """
    cases = []
    pool = attributes or ATTRIBUTES
    for i, (name_a, a) in enumerate(named):
        for j, (name_b, b) in enumerate(named):
            for k, opcode in enumerate(opcodes):
                chosen = pool if full else [pool[(i * 3 + j + k * 5) % len(pool)]]
                for attribute in chosen:
                    cases.append(Case(opcode, fmt, attribute, a, b,
                                      f"{name_a} {OPCODE_NAMES[opcode]} {name_b}"))
    return cases


def preloaded_sweep(fmt, named, opcodes=(OP.ADD, OP.SUB), attributes=None,
                    full=False, enables=0):
    """Operands stay loaded in low registers, results rotate through the
    registers above them and are read back in groups."""
    pool = attributes or ATTRIBUTES
    count = len(named)
    assert count <= NREG - 8
    result_regs = list(range(count, NREG))
    program = []
    for reg, (_, value) in enumerate(named):
        program += move_in(reg, value)

    jobs = {}
    for i in range(count):
        for j in range(count):
            for k, opcode in enumerate(opcodes):
                chosen = pool if full else [pool[(i * 3 + j + k * 5) % len(pool)]]
                for attribute in chosen:
                    jobs.setdefault(attribute, []).append((opcode, i, j))

    for attribute in sorted(jobs, key=lambda item: (item[0] == RM.DYN, item[1])):
        rm, mode = attribute
        if rm == RM.DYN:
            program.append(write_control(control_value(enables, 0, mode),
                                         note=f"mode {ROUNDING_NAMES[mode]}"))
        work = jobs[attribute]
        for start in range(0, len(work), len(result_regs)):
            group = work[start:start + len(result_regs)]
            for reg, (opcode, i, j) in zip(result_regs, group):
                note = f"{named[i][0]} {OPCODE_NAMES[opcode]} {named[j][0]} {attribute_text(attribute)}"
                program.append(arith(opcode, fmt, rm, i, j, reg, note=note))
            for reg, _ in zip(result_regs, group):
                program += read_out(reg)
    return program


# ----------------------------------------------------------------------------
# Random streams
# ----------------------------------------------------------------------------
# Share of radix conversions in the streams that carry them. A conversion
# holds the binary multiplier for 38 or 42 cycles, so the share is kept low
# to hold the run time of the streams.
CONVERT_SHARE = 0.015

# Decimal FMA and square root, which streams with a fixed pair list add
FUSED_PAIRS = ((OP.FMA, FMT.D64), (OP.FMA, FMT.D128))
ROOT_PAIRS = ((OP.SQRT, FMT.D64), (OP.SQRT, FMT.D128))


@dataclass
class StreamMix:
    opcodes:       tuple = None
    formats:       tuple = None
    pairs:         tuple = None
    dependent:     float = 0.3
    reload:        float = 0.08
    readback:      float = 0.04
    control_write: float = 0.01
    control_read:  float = 0.01
    illegal:       float = 0.005
    trap_enable:   float = 0.0
    dynamic:       float = 0.2
    memory_base:   int = 0x1000
    memory_span:   int = 512
    misaligned:    float = 0.02
    convert:       float = 0.0
    conversions:   tuple = None
    fresh_source:  float = 0.75
    fresh_fused:   float = 0.6

    def __post_init__(self):
        table = built_pairs()
        if self.pairs is None:
            self.pairs = tuple((opcode, fmt) for opcode, fmt in table
                               if opcode not in RADIX_CONVERSIONS
                               and (self.opcodes is None or opcode in self.opcodes)
                               and (self.formats is None or fmt in self.formats))
        if self.conversions is None:
            self.conversions = tuple((opcode, fmt) for opcode, fmt in table
                                     if opcode in RADIX_CONVERSIONS
                                     and (self.formats is None or fmt in self.formats))
        if not self.pairs:
            raise ValueError("stream mix selects no built operation")
        if self.convert and not self.conversions:
            raise ValueError("stream mix has a conversion share but no built conversion")
        self.opcodes = tuple(sorted({opcode for opcode, _ in self.pairs}))
        self.formats = tuple(sorted({fmt for _, fmt in self.pairs}))


# Integers at the edges of the 64-bit and decimal coefficient ranges
def random_integer(rng):
    choice = rng.randrange(6)
    if choice == 0:
        return rng.choice((0, 1, MASK64, 1 << 63, (1 << 63) - 1, (1 << 63) + 1))
    if choice == 1:
        return (10 ** rng.choice((15, 16, 17, 19)) + rng.randint(-3, 3)) & MASK64
    if choice == 2:
        return -rng.randint(1, 1 << 63) & MASK64
    if choice == 3:
        return rng.getrandbits(rng.randint(1, 64))
    return rng.getrandbits(64)


def random_count(rng, fmt):
    limit = 800 if fmt == FMT.D64 else 12356
    choice = rng.randrange(5)
    if choice == 0:
        return rng.choice((0, limit, -limit, limit + 1, -limit - 1, 1 << 63, (1 << 63) - 1))
    if choice == 1:
        return rng.randint(-40, 40)
    return rng.randint(-limit - 50, limit + 50)


class RandomStream:
    def __init__(self, rng, mix):
        self.rng = rng
        self.mix = mix
        self.recent = []

    def _source(self):
        if self.recent and self.rng.random() < self.mix.dependent:
            return self.rng.choice(self.recent[-3:])
        return self.rng.randrange(NREG)

    def _remember(self, reg):
        self.recent.append(reg)
        del self.recent[:-8]

    def _control(self):
        enables = 0
        if self.rng.random() < self.mix.trap_enable:
            enables = self.rng.getrandbits(5)
        sticky = self.rng.getrandbits(5) if self.rng.random() < 0.3 else 0
        mode = self.rng.randint(0, 4)
        if self.rng.random() < 0.05:
            mode = self.rng.choice((5, 6, 7))
        return write_control(control_value(enables, sticky, mode), note="random mode")

    def _illegal(self):
        rng = self.rng
        choice = rng.randrange(3)
        if choice == 0:
            opcode = rng.choice([code for code in range(64) if code not in OPCODE_NAMES])
            return Instr(opcode, rng.randrange(8), rng.randrange(8), rng.randrange(32),
                         rng.randrange(32), rng.randrange(32), rng.randrange(32),
                         rng.getrandbits(64), note="illegal opcode")
        kinds = self.mix.pairs + (self.mix.conversions if self.mix.convert else ())
        opcode, fmt = rng.choice(kinds)
        if choice == 1:
            fmt = rng.choice([code for code in range(8) if code not in LEGAL_FORMATS[opcode]])
            return arith(opcode, fmt, 0, self._source(), self._source(),
                         rng.randrange(NREG), note="illegal format")
        return arith(opcode, fmt, rng.choice((5, 6)),
                     self._source(), self._source(), rng.randrange(NREG),
                     note="illegal rounding")

    def _address(self, fmt):
        rng = self.rng
        size = ACCESS_BYTES[fmt]
        address = self.mix.memory_base + rng.randrange(self.mix.memory_span // size) * size
        if rng.random() < self.mix.misaligned:
            address += rng.randrange(1, size)
        return address

    def operation(self, opcode, fmt, rm, dst):
        """One random operation of a given kind, its register sources drawn
        from recent destinations with the dependent share."""
        rng = self.rng
        sources = [self._source() for _ in range(3)]
        if opcode in (OP.CVTSF, OP.CVTUF):
            return from_host(opcode, fmt, rm, random_integer(rng), dst, note="random")
        if opcode == OP.SCALEB:
            return scaleb(fmt, rm, sources[0], random_count(rng, fmt), dst, note="random")
        if opcode == OP.LD:
            return load(fmt, self._address(fmt), dst, note="random")
        if opcode == OP.ST:
            return store(fmt, sources[0], self._address(fmt), note="random")
        return Instr(opcode, fmt, rm, sources[0], sources[1], sources[2], dst, 0, "random")

    def conversion(self, rm, dst):
        """A radix conversion, most often of a source loaded just before it
        and chosen for the destination's range limits and rounding
        boundaries. A narrow source sometimes has junk above its bits."""
        rng = self.rng
        opcode, fmt = rng.choice(self.mix.conversions)
        program = []
        if rng.random() < self.mix.fresh_source:
            source = rng.randrange(NREG)
            value = conversion_source(rng, opcode, fmt, RADIX_CONVERSIONS[opcode])
            bits = (DECIMAL.get(fmt) or BINARY[fmt]).bits
            if bits < 128 and rng.random() < 0.2:
                value |= rng.getrandbits(128 - bits) << bits
            program = move_in(source, value, high_first=rng.random() < 0.5)
        else:
            source = self._source()
        self._remember(dst)
        return program + [Instr(opcode, fmt, rm, source, 0, 0, dst, 0, "random conversion")]

    def fused(self, opcode, fmt, rm, dst):
        """A decimal FMA or square root on operands loaded just before it,
        drawn for the addend's alignment or the root's rounding boundary."""
        rng = self.rng
        form = DECIMAL[fmt]
        values = fma_operands(rng, form) if opcode == OP.FMA else (sqrt_operand(rng, form),)
        regs = rng.sample(range(NREG), len(values))
        program = []
        for reg, value in zip(regs, values):
            program += move_in(reg, value, high_first=rng.random() < 0.5)
        regs += [rng.randrange(NREG)] * (3 - len(regs))
        self._remember(dst)
        return program + [Instr(opcode, fmt, rm, regs[0], regs[1], regs[2], dst, 0,
                                "random fused" if opcode == OP.FMA else "random root")]

    def next(self):
        rng = self.rng
        mix = self.mix
        draw = rng.random()
        if draw < mix.reload:
            reg = rng.randrange(NREG)
            self._remember(reg)
            return move_in(reg, random_operand(rng, rng.choice(mix.formats)),
                           high_first=rng.random() < 0.5)
        draw -= mix.reload
        if draw < mix.readback:
            return read_out(self._source())
        draw -= mix.readback
        if draw < mix.control_write:
            return [self._control()]
        draw -= mix.control_write
        if draw < mix.control_read:
            return [read_control()]
        draw -= mix.control_read
        if draw < mix.illegal:
            return [self._illegal()]
        rm = RM.DYN if rng.random() < mix.dynamic else rng.randint(0, 4)
        dst = rng.randrange(NREG)
        if mix.convert and rng.random() < mix.convert:
            return self.conversion(rm, dst)
        opcode, fmt = rng.choice(mix.pairs)
        if opcode in (OP.FMA, OP.SQRT) and fmt in DECIMAL and rng.random() < mix.fresh_fused:
            return self.fused(opcode, fmt, rm, dst)
        instr = self.operation(opcode, fmt, rm, dst)
        if opcode in WRITES_REGISTER:
            self._remember(dst)
        return [instr]

    def take(self, count):
        program = []
        while len(program) < count:
            program += self.next()
        return program
