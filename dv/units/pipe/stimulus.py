# =============================================================================
# stimulus.py : operand generators for the pipeline chain testbench
# =============================================================================

from rdq_model import defs
from rdq_model.decfmt import DEC32, DEC64, DEC128, DecRecord, FINITE, INF, QNAN, SNAN, decode, encode

DEC_FORMATS = {defs.FMT_D32: DEC32, defs.FMT_D64: DEC64, defs.FMT_D128: DEC128}
BIN_FIELDS = {defs.FMT_B64: (11, 52), defs.FMT_B128: (15, 112)}


# -----------------------------------------------------------------------------
# Decimal
# -----------------------------------------------------------------------------
def dec_digits(rng, count):
    """A coefficient of exactly count digits, often rich in 8 and 9, which
    exercise the large-digit declet forms."""
    if count == 0:
        return 0
    style = rng.random()
    if style < 0.3:
        alphabet = "89"
    elif style < 0.4:
        alphabet = "09"
    else:
        alphabet = "0123456789"
    text = rng.choice(alphabet.replace("0", ""))
    text += "".join(rng.choice(alphabet) for _ in range(count - 1))
    if rng.random() < 0.2:
        keep = rng.randint(1, count)
        text = text[:keep] + "0" * (count - keep)
    return int(text)


def dec_exponent(rng, fmt):
    pick = rng.random()
    if pick < 0.15:
        return fmt.qmin + rng.randint(0, 3)
    if pick < 0.3:
        return fmt.qmax - rng.randint(0, 3)
    if pick < 0.6:
        return rng.randint(-2 * fmt.digits, fmt.digits)
    return rng.randint(fmt.qmin, fmt.qmax)


def scramble_declets(rng, fmt, word):
    """Set bits 9:8 of declets that allow it, giving non-canonical forms of
    the same digits."""
    for declet in range(fmt.declets):
        value = (word >> (10 * declet)) & 0x3FF
        if (value >> 1) & 7 == 7 and (value >> 5) & 3 == 3 and rng.random() < 0.5:
            word |= rng.randint(1, 3) << (10 * declet + 8)
    return word


def dec_special(rng, fmt, kind, sign):
    payload = dec_digits(rng, rng.randint(0, fmt.digits - 1)) if rng.random() < 0.7 else 0
    word = encode(fmt, DecRecord(kind, sign, payload=payload if kind != INF else 0))
    if rng.random() < 0.3:
        # ignored exponent continuation bits (and trailing bits of an infinity)
        low = 10 * fmt.declets
        spare = fmt.cont_bits - 1 if kind != INF else fmt.cont_bits
        word |= rng.getrandbits(spare) << low
        if kind == INF:
            word |= rng.getrandbits(low)
    return word


def dec_operand(rng, fmt, kind=None):
    sign = rng.getrandbits(1)
    if kind is None:
        pick = rng.random()
        kind = ("raw" if pick < 0.05 else "zero" if pick < 0.15 else INF if pick < 0.21 else
                QNAN if pick < 0.27 else SNAN if pick < 0.33 else FINITE)
    if kind == "raw":
        return rng.getrandbits(fmt.bits)
    if kind in (INF, QNAN, SNAN):
        return dec_special(rng, fmt, kind, sign)
    count = 0 if kind == "zero" else rng.randint(1, fmt.digits)
    word = encode(fmt, DecRecord(FINITE, sign, dec_digits(rng, count), dec_exponent(rng, fmt)))
    return scramble_declets(rng, fmt, word) if rng.random() < 0.3 else word


def dec_partner(rng, fmt, word):
    """A second operand equal to, next to or exactly like the first, at
    another exponent where the coefficient allows."""
    record = decode(fmt, word)
    if record.kind != FINITE:
        return dec_operand(rng, fmt)
    coef, exp, sign = record.coefficient, record.exponent, record.sign
    pick = rng.random()
    if pick < 0.4:
        # same value, other exponent
        shift = rng.randint(-fmt.digits, fmt.digits)
        if shift > 0:
            room = fmt.digits - len(str(coef)) if coef else fmt.digits
            shift = min(shift, room, exp - fmt.qmin)
            coef, exp = coef * 10 ** shift, exp - shift
        elif shift < 0:
            zeros = len(str(coef)) - len(str(coef).rstrip("0")) if coef else fmt.digits
            shift = min(-shift, zeros, fmt.qmax - exp)
            coef, exp = coef // 10 ** shift, exp + shift
    elif pick < 0.7:
        coef = max(0, min(10 ** fmt.digits - 1, coef + rng.choice((-1, 1))))
    elif pick < 0.85:
        sign ^= 1
    return encode(fmt, DecRecord(FINITE, sign if rng.random() < 0.9 else sign ^ 1, coef, exp))


def quantum_near(rng, fmt, word):
    """A finite second operand whose exponent lies within a few coefficient
    lengths of the first operand's."""
    fmt = DEC_FORMATS[fmt]
    record = decode(fmt, word)
    base = record.exponent if record.kind == FINITE else dec_exponent(rng, fmt)
    exponent = max(fmt.qmin, min(fmt.qmax, base + rng.randint(-fmt.digits - 3, fmt.digits + 3)))
    coef = dec_digits(rng, rng.randint(0, fmt.digits))
    return encode(fmt, DecRecord(FINITE, rng.getrandbits(1), coef, exponent))


# -----------------------------------------------------------------------------
# Binary
# -----------------------------------------------------------------------------
def bin_word(fmt, sign, field, fraction):
    ebits, fbits = BIN_FIELDS[fmt]
    return (sign << (ebits + fbits)) | (field << fbits) | fraction


def bin_fraction(rng, fbits):
    pick = rng.random()
    if pick < 0.2:
        return 0
    if pick < 0.4:
        return rng.getrandbits(fbits) >> rng.randint(0, fbits - 1)
    if pick < 0.5:
        return (1 << fbits) - 1 - rng.getrandbits(8)
    return rng.getrandbits(fbits)


def bin_operand(rng, fmt, kind=None):
    ebits, fbits = BIN_FIELDS[fmt]
    emax, bias = (1 << ebits) - 1, (1 << (ebits - 1)) - 1
    sign = rng.getrandbits(1)
    if kind is None:
        pick = rng.random()
        kind = ("raw" if pick < 0.05 else "zero" if pick < 0.13 else "sub" if pick < 0.23 else
                "inf" if pick < 0.29 else "qnan" if pick < 0.35 else "snan" if pick < 0.41 else "norm")
    if kind == "raw":
        return rng.getrandbits(1 + ebits + fbits)
    if kind == "zero":
        return bin_word(fmt, sign, 0, 0)
    if kind == "sub":
        return bin_word(fmt, sign, 0, bin_fraction(rng, fbits) or 1)
    if kind == "inf":
        return bin_word(fmt, sign, emax, 0)
    if kind == "qnan":
        return bin_word(fmt, sign, emax, (1 << (fbits - 1)) | rng.getrandbits(fbits - 1))
    if kind == "snan":
        return bin_word(fmt, sign, emax, rng.getrandbits(fbits - 1) or 1)
    pick = rng.random()
    if pick < 0.15:
        field = rng.randint(1, 4)
    elif pick < 0.3:
        field = emax - rng.randint(1, 4)
    elif pick < 0.6:
        field = bias + rng.randint(-120, 120)
    else:
        field = rng.randint(1, emax - 1)
    return bin_word(fmt, sign, field, bin_fraction(rng, fbits))


def bin_partner(rng, fmt, word):
    ebits, fbits = BIN_FIELDS[fmt]
    width = 1 + ebits + fbits
    pick = rng.random()
    if pick < 0.25:
        return word
    if pick < 0.5:
        return (word + rng.choice((-1, 1))) & ((1 << width) - 1)
    if pick < 0.65:
        return word ^ (1 << (width - 1))
    if pick < 0.8:
        return (word & ~((1 << fbits) - 1)) | bin_fraction(rng, fbits)
    return bin_operand(rng, fmt)


# -----------------------------------------------------------------------------
# Narrowing
# -----------------------------------------------------------------------------
NARROW_TARGET = {defs.FMT_D64: defs.FMT_D32, defs.FMT_D128: defs.FMT_D64,
                 defs.FMT_B128: defs.FMT_B64}


def dec_narrow(rng, fmt, narrow):
    """A finite value near the edges of the narrower range: overflow and
    fold-down near qmax, subnormals and underflow to zero near qmin, and
    halfway cases at the narrower precision."""
    if rng.random() < 0.15:
        return dec_special(rng, fmt, rng.choice((QNAN, SNAN)), rng.getrandbits(1))
    count = rng.randint(1, fmt.digits)
    coef = dec_digits(rng, count)
    if rng.random() < 0.3 and count > narrow.digits:
        # a tie or a near tie below the narrower precision
        cut = count - narrow.digits
        tail = rng.choice((5 * 10 ** (cut - 1), 5 * 10 ** (cut - 1) - 1, 5 * 10 ** (cut - 1) + 1))
        coef = coef - coef % 10 ** cut + tail
    if rng.random() < 0.1:
        coef = 10 ** count - 1
    length = len(str(coef))
    pick = rng.random()
    if pick < 0.35:
        # top of the narrower range
        exponent = narrow.qmax + narrow.digits - length + rng.randint(-narrow.digits - 2, 3)
    elif pick < 0.8:
        # bottom of the narrower range
        exponent = narrow.qmin - length + rng.randint(-3, narrow.digits + 3)
    else:
        exponent = rng.randint(narrow.qmin - length - 2, narrow.qmax + 2)
    exponent = max(fmt.qmin, min(fmt.qmax, exponent))
    word = encode(fmt, DecRecord(FINITE, rng.getrandbits(1), coef, exponent))
    return scramble_declets(rng, fmt, word) if rng.random() < 0.3 else word


def bin_narrow(rng):
    """A binary128 value near the edges of binary64: overflow, subnormals,
    underflow to zero and halfway cases at 53 bits."""
    fmt = defs.FMT_B128
    fraction = bin_fraction(rng, 112)
    if rng.random() < 0.3:
        # halfway or next to it below the binary64 precision
        low = (1 << 59) + rng.choice((0, 0, -1, 1))
        fraction = (fraction >> 60 << 60) | low
    pick = rng.random()
    base = 16383 - 1023
    if pick < 0.3:
        field = 16383 + 1023 + rng.randint(-2, 2)
    elif pick < 0.75:
        field = base + rng.randint(-56, 3)
    else:
        field = base + rng.randint(-120, 2100)
    return bin_word(fmt, rng.getrandbits(1), field, fraction)


def narrow_operand(rng, fmt):
    if fmt == defs.FMT_B128:
        return bin_narrow(rng)
    return dec_narrow(rng, DEC_FORMATS[fmt], DEC_FORMATS[NARROW_TARGET[fmt]])


def operand(rng, fmt, kind=None):
    if fmt in DEC_FORMATS:
        return dec_operand(rng, DEC_FORMATS[fmt], kind)
    return bin_operand(rng, fmt, kind)


def partner(rng, fmt, word):
    if fmt in DEC_FORMATS:
        return dec_partner(rng, DEC_FORMATS[fmt], word)
    return bin_partner(rng, fmt, word)
