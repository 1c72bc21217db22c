# =============================================================================
# model.py : program-order transaction model of the coprocessor
# =============================================================================
import copy
from dataclasses import dataclass

from . import defs
from . import ops
from .errors import (ALL_WORDS, HOST_RESULT, ENTRY, Deferred, Spoil, Trap, Window,
                     register_reads)

D64, D128, D32, B64, B128 = (defs.FMT_D64, defs.FMT_D128, defs.FMT_D32,
                             defs.FMT_B64, defs.FMT_B128)

# -----------------------------------------------------------------------------
# Legal formats per opcode, None for operations that ignore the format
# -----------------------------------------------------------------------------
LEGAL_FORMATS = {
    defs.OP_ADD:    {D64, D128, B128},
    defs.OP_SUB:    {D64, D128, B128},
    defs.OP_CMPQ:   {D64, D128, B128},
    defs.OP_CMPS:   {D64, D128, B128},
    defs.OP_MIN:    {D64, D128, B128},
    defs.OP_MAX:    {D64, D128, B128},
    defs.OP_QUANT:  {D64, D128},
    defs.OP_SAMEQ:  {D64, D128},
    defs.OP_RINT:   {D64, D128, B128},
    defs.OP_RINTX:  {D64, D128, B128},
    defs.OP_SCALEB: {D64, D128},
    defs.OP_LOGB:   {D64, D128},
    defs.OP_CLASS:  {D64, D128, B128},
    defs.OP_NEG:    {D64, D128, B128},
    defs.OP_ABS:    {D64, D128, B128},
    defs.OP_CPSGN:  {D64, D128, B128},
    defs.OP_MUL:    {D64, D128, B128},
    defs.OP_FMA:    {D64, D128, B128},
    defs.OP_DIV:    {D64, D128, B128},
    defs.OP_SQRT:   {D64, D128, B128},
    defs.OP_CVTD32: {B64, B128},
    defs.OP_CVTD64: {B64, B128},
    defs.OP_CVTD128: {B64, B128},
    defs.OP_CVTW:   {D32, D64, B64},
    defs.OP_CVTN:   {D64, D128, B128},
    defs.OP_CVTSF:  {D64, D128, B128},
    defs.OP_CVTUF:  {D64, D128, B128},
    defs.OP_CVTFS:  {D64, D128, B128},
    defs.OP_CVTFU:  {D64, D128, B128},
    defs.OP_CVTB64: {D32, D64, D128},
    defs.OP_CVTB128: {D32, D64, D128},
    defs.OP_MVHL:   None,
    defs.OP_MVHH:   None,
    defs.OP_MVRL:   None,
    defs.OP_MVRH:   None,
    defs.OP_LD:     {D32, D64, D128, B64, B128},
    defs.OP_ST:     {D32, D64, D128, B64, B128},
    defs.OP_RDCR:   None,
    defs.OP_WRCR:   None,
}

ACCESS_BYTES = {D32: 4, D64: 8, B64: 8, D128: 16, B128: 16}

CAUSE_ORDER = [
    (defs.NV, defs.CAUSE_NV),
    (defs.DZ, defs.CAUSE_DZ),
    (defs.OF, defs.CAUSE_OF),
    (defs.UF, defs.CAUSE_UF),
    (defs.NX, defs.CAUSE_NX),
]

CR_ENABLES  = 0x1F << defs.CR_EN_LO
CR_STICKY   = 0x1F << defs.CR_FL_LO
CR_ROUNDING = 0x7 << defs.CR_RM_LO
CR_WRITABLE = CR_ENABLES | CR_STICKY | CR_ROUNDING

MASK64  = (1 << 64) - 1
MASK128 = (1 << 128) - 1

# Operations that write issue_dst
WRITES = set(LEGAL_FORMATS) - {
    defs.OP_CMPQ, defs.OP_CMPS, defs.OP_SAMEQ, defs.OP_CLASS, defs.OP_CVTFS,
    defs.OP_CVTFU, defs.OP_MVRL, defs.OP_MVRH, defs.OP_ST, defs.OP_RDCR,
    defs.OP_WRCR}

DIVIDES = (defs.OP_DIV, defs.OP_SQRT)
DIVIDE_FLAGS = {defs.OP_DIV: defs.NV | defs.DZ | defs.OF | defs.UF | defs.NX,
                defs.OP_SQRT: defs.NV | defs.NX}


@dataclass
class Op:
    opcode: int
    fmt:    int = 0
    rm:     int = 0
    src0:   int = 0
    src1:   int = 0
    src2:   int = 0
    dst:    int = 0
    tag:    int = 0
    host:   int = 0


@dataclass(frozen=True)
class Report:
    tag:   int
    flags: int
    trap:  int
    cause: int
    host:  int


class Model:
    def __init__(self):
        self.mem = {}
        self.reset()

    def reset(self):
        """State after rst_n: registers and control register cleared."""
        self.regs = [0] * defs.NREG
        self.cr = 0
        self.stores = []
        self.trap_pending = False
        self.bad = [0] * defs.NREG
        self.window = None
        self.unknown_store_bits = {}

    def trap_ack(self):
        """A deferred error still open is taken first, because its report
        comes ahead of the one the acknowledge answers."""
        if self.window is not None:
            self.take_deferred()
        self.trap_pending = False

    def fork(self):
        return copy.deepcopy(self)

    # -------------------------------------------------------------------------
    # Register faults
    # -------------------------------------------------------------------------
    def flip_data(self, reg, bit):
        """A data bit of a register flips, so its word fails parity."""
        self.regs[reg] ^= 1 << bit
        self.bad[reg] ^= 1 << (bit // defs.WORD_W)

    def flip_parity(self, reg, word):
        self.bad[reg] ^= 1 << word

    def parity_mask(self, op):
        """PAR mask bits of the sources whose read words fail parity."""
        mask = 0
        for place, reg, words in register_reads(op):
            if self.bad[reg] & words:
                mask |= place
        return mask

    # -------------------------------------------------------------------------
    # Decode
    # -------------------------------------------------------------------------
    def is_legal(self, op):
        if op.opcode not in LEGAL_FORMATS:
            return False
        if op.rm in (5, 6):
            return False
        formats = LEGAL_FORMATS[op.opcode]
        if formats is not None and op.fmt not in formats:
            return False
        if op.opcode in (defs.OP_LD, defs.OP_ST):
            return (op.host & MASK64) % ACCESS_BYTES[op.fmt] == 0
        if op.opcode == defs.OP_WRCR:
            return (op.host >> defs.CR_RM_LO) & 0x7 <= defs.RM_RNA
        return True

    def latency(self, op):
        """Class latency in cycles, None for loads and illegal encodings."""
        if not self.is_legal(op) or op.opcode == defs.OP_LD:
            return None
        decimal = op.fmt in (D64, D128)
        if op.opcode == defs.OP_MUL:
            return {B128: defs.LAT_BMUL, D64: defs.LAT_DMUL16,
                    D128: defs.LAT_DMUL34}[op.fmt]
        if op.opcode == defs.OP_DIV:
            return {B128: defs.LAT_BDIV, D64: defs.LAT_DDIV16,
                    D128: defs.LAT_DDIV34}[op.fmt]
        if op.opcode == defs.OP_FMA:
            return {B128: defs.LAT_FMA, D64: defs.LAT_DFMA16,
                    D128: defs.LAT_DFMA34}[op.fmt]
        if op.opcode == defs.OP_SQRT:
            return {B128: defs.LAT_BDIV, D64: defs.LAT_DSQRT16,
                    D128: defs.LAT_DSQRT34}[op.fmt]
        if op.opcode in (defs.OP_CVTD32, defs.OP_CVTD64, defs.OP_CVTD128):
            return defs.LAT_CVBD
        if op.opcode in (defs.OP_CVTB64, defs.OP_CVTB128):
            return defs.LAT_CVDB
        conversions = (defs.OP_CVTSF, defs.OP_CVTUF, defs.OP_CVTFS, defs.OP_CVTFU)
        if op.opcode in conversions and decimal:
            return defs.LAT_DCVT
        return defs.LAT_PIPE

    def rounding(self, op):
        if op.rm == defs.RM_DYN:
            return (self.cr >> defs.CR_RM_LO) & 0x7
        return op.rm

    # -------------------------------------------------------------------------
    # Issue
    # -------------------------------------------------------------------------
    def issue(self, op, load_error=False, error=None):
        """Execute one accepted operation in program order. Returns its
        Report, or None when it is discarded behind an unacknowledged trap.
        load_error is the response error bit the L1 gives a load, and error
        a declaration of rdq_model.errors for a fault on this operation."""
        if self.trap_pending:
            return None
        if self.window is not None and not self.commits_behind(op):
            self.take_deferred()
            return None
        if not self.is_legal(op):
            if error is not None:
                raise ValueError("an illegal operation reads nothing and holds no error")
            return self._trap(op, 0, defs.CAUSE_ILL)

        # Precise errors
        parity = self.parity_mask(op)
        if isinstance(error, Trap):
            if (error.cause == defs.CAUSE_PAR and error.mask & ENTRY
                    and op.opcode not in HOST_RESULT):
                raise ValueError("only an operation with a host result has an ENTRY check")
            if error.cause == defs.CAUSE_PAR:
                parity |= error.mask
            elif error.cause != defs.CAUSE_CHK:
                raise ValueError(f"cause {error.cause} is not a detected error")
        if parity:
            return self._error(op, defs.CAUSE_PAR, parity)
        if isinstance(error, Trap):
            return self._error(op, error.cause, error.mask)
        if isinstance(error, Deferred):
            return self._deferred(op, error)

        report = self._execute(op, load_error)
        if isinstance(error, Spoil) and not report.trap:
            if op.opcode not in WRITES:
                raise ValueError("a spoiled result needs an operation that writes a register")
            for bit in error.data_bits:
                self.flip_data(op.dst, bit)
            for word in error.parity_words:
                self.flip_parity(op.dst, word)
        return report

    def _execute(self, op, load_error):

        handler = {
            defs.OP_MVHL: self._move_to_register,
            defs.OP_MVHH: self._move_to_register,
            defs.OP_MVRL: self._move_to_host,
            defs.OP_MVRH: self._move_to_host,
            defs.OP_LD:   self._load,
            defs.OP_ST:   self._store,
            defs.OP_RDCR: self._read_cr,
            defs.OP_WRCR: self._write_cr,
        }.get(op.opcode, self._numeric)
        if op.opcode == defs.OP_LD:
            return handler(op, load_error)
        return handler(op)

    def _trap(self, op, flags, cause):
        self.trap_pending = True
        return Report(op.tag & 0xFF, flags, 1, cause, 0)

    def _error(self, op, cause, mask):
        self.trap_pending = True
        return Report(op.tag & 0xFF, 0, 1, cause, mask)

    def _commit(self, op, flags=0, result=None, host=None):
        """Retire a non-trapping operation, or trap on an enabled flag."""
        enabled = flags & (self.cr >> defs.CR_EN_LO) & 0x1F
        if enabled:
            cause = next(code for flag, code in CAUSE_ORDER if enabled & flag)
            return self._trap(op, flags, cause)
        if result is not None:
            self.regs[op.dst] = result & MASK128
            self.bad[op.dst] = 0
            if self.window is not None and self.window.dst == op.dst:
                self.window.overwritten = True
        self.cr |= (flags & 0x1F) << defs.CR_FL_LO
        return Report(op.tag & 0xFF, flags, 0, defs.CAUSE_NONE,
                      (host or 0) & MASK64)

    # -------------------------------------------------------------------------
    # Numeric operations
    # -------------------------------------------------------------------------
    def _numeric(self, op):
        outcome = ops.execute(op.opcode, op.fmt, self.rounding(op),
                              self.regs[op.src0], self.regs[op.src1],
                              self.regs[op.src2], op.host & MASK64)
        return self._commit(op, outcome.flags, outcome.result, outcome.host)

    # -------------------------------------------------------------------------
    # Moves and control register
    # -------------------------------------------------------------------------
    def _move_to_register(self, op):
        current = self.regs[op.dst]
        data = op.host & MASK64
        if op.opcode == defs.OP_MVHL:
            value = (current & (MASK64 << 64)) | data
        else:
            value = (data << 64) | (current & MASK64)
        return self._commit(op, result=value)

    def _move_to_host(self, op):
        source = self.regs[op.src0]
        if op.opcode == defs.OP_MVRH:
            source >>= 64
        return self._commit(op, host=source & MASK64)

    def _read_cr(self, op):
        return self._commit(op, host=self.cr)

    def _write_cr(self, op):
        report = self._commit(op)
        self.cr = op.host & CR_WRITABLE
        return report

    # -------------------------------------------------------------------------
    # Memory
    # -------------------------------------------------------------------------
    def _access(self, op):
        return op.host & MASK64, ACCESS_BYTES[op.fmt]

    def _load(self, op, load_error):
        address, size = self._access(op)
        if load_error:
            return self._trap(op, 0, defs.CAUSE_LDERR)
        data = 0
        for offset in reversed(range(size)):
            if address + offset not in self.mem:
                raise KeyError(f"load of unset byte {address + offset:#x}")
            data = (data << 8) | (self.mem[address + offset] & 0xFF)
        return self._commit(op, result=data)

    def _store(self, op):
        address, size = self._access(op)
        data = self.regs[op.src0] & ((1 << (8 * size)) - 1)
        report = self._commit(op)
        self.stores.append((address, size, data))
        for offset in range(size):
            self.mem[address + offset] = (data >> (8 * offset)) & 0xFF
        return report

    # -------------------------------------------------------------------------
    # Deferred errors
    # -------------------------------------------------------------------------
    def _deferred(self, op, error):
        """The operation commits and its report becomes a CHK report. The
        error is taken later, by take_deferred or by the first younger
        operation that cannot commit while it is outstanding."""
        if self.window is not None:
            raise ValueError("only one deferred error can be outstanding")
        tag = op.tag & 0xFF
        if op.opcode in DIVIDES:
            enables = (self.cr >> defs.CR_EN_LO) & 0x1F
            if enables & DIVIDE_FLAGS[op.opcode]:
                raise ValueError("an enabled trap keeps the divide from committing early")
            outcome = ops.execute(op.opcode, op.fmt, self.rounding(op),
                                  self.regs[op.src0], self.regs[op.src1],
                                  self.regs[op.src2], op.host & MASK64)
            self.window = Window("divide", tag, dst=op.dst,
                                 result=outcome.result & MASK128)
            check = defs.CHK_BDIV if op.fmt == B128 else defs.CHK_DDIV
        elif op.opcode == defs.OP_ST:
            address, size = self._access(op)
            if error.reached:
                data = self.regs[op.src0] & ((1 << (8 * size)) - 1)
                unknown = 0
                for word in error.words:
                    unknown |= ((1 << defs.WORD_W) - 1) << (defs.WORD_W * word)
                unknown &= (1 << (8 * size)) - 1
                self.unknown_store_bits[len(self.stores)] = unknown
                self.stores.append((address, size, data))
                for offset in range(size):
                    if unknown >> (8 * offset) & 0xFF:
                        self.mem.pop(address + offset, None)
                    else:
                        self.mem[address + offset] = (data >> (8 * offset)) & 0xFF
            self.window = Window("store", tag, span=(address, address + size))
            check = defs.CHK_STORE
        else:
            raise ValueError("only a divide, a square root or a store has a deferred error")
        return Report(tag, 0, 1, defs.CAUSE_CHK, 1 << check)

    def commits_behind(self, op):
        """Whether a younger operation can commit before the outstanding
        deferred error is found. Anything that waits for the divide's
        result, for the idle divide engine or for the store to be accepted
        cannot."""
        window = self.window
        if not self.is_legal(op):
            return True
        if window.kind == "divide":
            if op.opcode in DIVIDES or op.opcode in (defs.OP_RDCR, defs.OP_WRCR):
                return False
            if not window.overwritten:
                return all(reg != window.dst for _, reg, _ in register_reads(op))
            return True
        if op.opcode == defs.OP_LD:
            address, size = self._access(op)
            low, high = window.span
            return not (address < high and low < address + size)
        return True

    def take_deferred(self):
        """The outstanding deferred error is taken now: a divide writes its
        result with every parity bit inverted unless a younger operation
        wrote the register, and nothing that has not committed survives."""
        window = self.window
        if window is None:
            raise ValueError("no deferred error is outstanding")
        if window.kind == "divide" and not window.overwritten:
            self.regs[window.dst] = window.result
            self.bad[window.dst] = ALL_WORDS
        self.window = None
        self.trap_pending = True
