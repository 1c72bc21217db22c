# ============================================================================
# built.py : operations this build implements
# ============================================================================

from .encodings import ARITH_FORMATS, DECIMAL_FORMATS, FMT, LEGAL_FORMATS, OP, RADIX_CONVERSIONS

# Random streams draw their arithmetic from this table alone. Host moves,
# RDCR and WRCR are built and every stream draws them on its own. Enable an
# operation class here when its unit is integrated.
BUILT = {
    OP.ADD: ARITH_FORMATS,
    OP.SUB: ARITH_FORMATS,
    OP.NEG: ARITH_FORMATS,
    OP.ABS: ARITH_FORMATS,
    OP.CPSGN: ARITH_FORMATS,
}

# Classes that land with the units under construction
MULTIPLIER = {
    OP.MUL: ARITH_FORMATS,
    OP.FMA: LEGAL_FORMATS[OP.FMA],
    OP.CVTSF: DECIMAL_FORMATS,
    OP.CVTUF: DECIMAL_FORMATS,
    OP.CVTFS: DECIMAL_FORMATS,
    OP.CVTFU: DECIMAL_FORMATS,
}
DIVIDER = {
    OP.DIV: ARITH_FORMATS,
    OP.SQRT: LEGAL_FORMATS[OP.SQRT],
}
MEMORY = {
    OP.LD: LEGAL_FORMATS[OP.LD],
    OP.ST: LEGAL_FORMATS[OP.ST],
}
PIPELINE = {opcode: LEGAL_FORMATS[opcode] for opcode in (
    OP.CMPQ, OP.CMPS, OP.MIN, OP.MAX, OP.QUANT, OP.SAMEQ, OP.RINT, OP.RINTX,
    OP.SCALEB, OP.LOGB, OP.CLASS, OP.NEG, OP.ABS, OP.CPSGN, OP.CVTW, OP.CVTN)}
PIPELINE.update({opcode: (FMT.B128,) for opcode in (
    OP.CVTSF, OP.CVTUF, OP.CVTFS, OP.CVTFU)})
CONVERTER = {opcode: LEGAL_FORMATS[opcode] for opcode in RADIX_CONVERSIONS}

for table in (MULTIPLIER, DIVIDER, MEMORY, PIPELINE, CONVERTER):
    for opcode, formats in table.items():
        BUILT[opcode] = tuple(sorted(set(BUILT.get(opcode, ())) | set(formats)))

ALL = {}
for table in (BUILT, MULTIPLIER, DIVIDER, MEMORY, PIPELINE, CONVERTER):
    for opcode, formats in table.items():
        ALL[opcode] = tuple(sorted(set(ALL.get(opcode, ())) | set(formats)))


def pairs(table=None):
    """(opcode, format) pairs of a table, the built one by default."""
    table = BUILT if table is None else table
    return tuple((opcode, fmt) for opcode in sorted(table) for fmt in table[opcode])


def is_built(opcode, fmt):
    return fmt in BUILT.get(opcode, ())
