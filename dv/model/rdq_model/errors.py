# =============================================================================
# errors.py : declared hardware errors and the words each operation reads
# =============================================================================
from dataclasses import dataclass

from . import defs

D32, D64, D128, B64, B128 = (defs.FMT_D32, defs.FMT_D64, defs.FMT_D128,
                             defs.FMT_B64, defs.FMT_B128)

# -----------------------------------------------------------------------------
# Words per value
# -----------------------------------------------------------------------------
ALL_WORDS = (1 << defs.PAR_W) - 1
LOW_HALF  = 0b0011
HIGH_HALF = 0b1100
FORMAT_WORDS = {D32: 0b0001, D64: LOW_HALF, B64: LOW_HALF, D128: ALL_WORDS,
                B128: ALL_WORDS}

S0, S1, S2, ENTRY = (1 << defs.PSRC_S0, 1 << defs.PSRC_S1, 1 << defs.PSRC_S2,
                     1 << defs.PSRC_ENTRY)

RADIX_CONVERSIONS = (defs.OP_CVTD32, defs.OP_CVTD64, defs.OP_CVTD128,
                     defs.OP_CVTB64, defs.OP_CVTB128)
ONE_SOURCE = {defs.OP_RINT, defs.OP_RINTX, defs.OP_SCALEB, defs.OP_LOGB,
              defs.OP_CLASS, defs.OP_NEG, defs.OP_ABS, defs.OP_SQRT,
              defs.OP_CVTW, defs.OP_CVTN, defs.OP_CVTFS, defs.OP_CVTFU,
              defs.OP_ST, *RADIX_CONVERSIONS}
NO_REGISTER = {defs.OP_LD, defs.OP_RDCR, defs.OP_WRCR, defs.OP_CVTSF,
               defs.OP_CVTUF}

# Operations whose entry words 0 and 1 leave in retire_host
HOST_RESULT = {defs.OP_CMPQ, defs.OP_CMPS, defs.OP_SAMEQ, defs.OP_CLASS,
               defs.OP_CVTFS, defs.OP_CVTFU, defs.OP_MVRL, defs.OP_MVRH,
               defs.OP_RDCR}


def register_reads(op):
    """(mask bit, register, words) for every register value a legal
    operation reads. The half moves read their destination as source 0."""
    opcode = op.opcode
    if opcode == defs.OP_MVHL:
        return ((S0, op.dst, HIGH_HALF),)
    if opcode == defs.OP_MVHH:
        return ((S0, op.dst, LOW_HALF),)
    if opcode == defs.OP_MVRL:
        return ((S0, op.src0, LOW_HALF),)
    if opcode == defs.OP_MVRH:
        return ((S0, op.src0, HIGH_HALF),)
    if opcode in NO_REGISTER:
        return ()
    words = FORMAT_WORDS[op.fmt]
    sources = ((S0, op.src0), (S1, op.src1), (S2, op.src2))
    count = 3 if opcode == defs.OP_FMA else 1 if opcode in ONE_SOURCE else 2
    return tuple((place, register, words) for place, register in sources[:count])


# -----------------------------------------------------------------------------
# Declarations
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Trap:
    """The operation's entry holds an error when it reaches the head, so it
    traps precisely with this cause and mask."""
    cause: int
    mask:  int


@dataclass(frozen=True)
class Spoil:
    """The operation's result is damaged in its completion buffer entry
    after the write. The operation commits normally and its destination
    keeps the damage: each data bit listed is inverted and each word of
    parity_words has its parity bit inverted."""
    data_bits:    tuple = ()
    parity_words: tuple = ()


@dataclass(frozen=True)
class Deferred:
    """A committed divide or square root whose residue check fails when it
    finishes, or a committed store whose data check fails. A store with
    reached set fails at acceptance with both copies of the listed words
    bad, so it reaches the L1 with those words unknown."""
    reached: bool = False
    words:   tuple = ()


def parity_error(*places):
    return Trap(defs.CAUSE_PAR, sum(1 << place for place in places))


def check_error(*checks):
    return Trap(defs.CAUSE_CHK, sum(1 << check for check in checks))


# -----------------------------------------------------------------------------
# Deferred error window
# -----------------------------------------------------------------------------
@dataclass
class Window:
    """A committed operation whose deferred error is still to be taken,
    with what the younger operations did meanwhile."""
    kind:        str
    tag:         int
    dst:         int = 0
    result:      int = 0
    span:        tuple = (0, 0)
    overwritten: bool = False
    younger:     int = 0
