# =============================================================================
# dpd.py : densely packed decimal declet codec
# =============================================================================
# Declet bits are named p q r s t u v w x y from bit 9 down to bit 0, and the
# BCD digits a b c d, e f g h, i j k m from the most significant digit down.


def _bit(value, position):
    return (value >> position) & 1


def _digit(b3, b2, b1, b0):
    return (b3 << 3) | (b2 << 2) | (b1 << 1) | b0


def _large(r):
    return _digit(1, 0, 0, r)


# -----------------------------------------------------------------------------
# Decode
# -----------------------------------------------------------------------------
def decode_declet(declet):
    """Return the three digits (h, t, u) of a 10-bit declet."""
    if not 0 <= declet < 1024:
        raise ValueError(f"declet out of range: {declet}")
    p, q, r = _bit(declet, 9), _bit(declet, 8), _bit(declet, 7)
    s, t, u = _bit(declet, 6), _bit(declet, 5), _bit(declet, 4)
    v = _bit(declet, 3)
    w, x, y = _bit(declet, 2), _bit(declet, 1), _bit(declet, 0)

    pqr = _digit(0, p, q, r)
    stu = _digit(0, s, t, u)
    wxy = _digit(0, w, x, y)
    pqy = _digit(0, p, q, y)

    if v == 0:
        return pqr, stu, wxy
    if (w, x) == (0, 0):
        return pqr, stu, _large(y)
    if (w, x) == (0, 1):
        return pqr, _large(u), _digit(0, s, t, y)
    if (w, x) == (1, 0):
        return _large(r), stu, pqy

    # wx = 11: the digit pattern sits in st
    if (s, t) == (0, 0):
        return _large(r), _large(u), pqy
    if (s, t) == (0, 1):
        return _large(r), _digit(0, p, q, u), _large(y)
    if (s, t) == (1, 0):
        return pqr, _large(u), _large(y)

    # st = 11: p and q are ignored, and only pq = 00 is canonical
    return _large(r), _large(u), _large(y)


# -----------------------------------------------------------------------------
# Encode
# -----------------------------------------------------------------------------
def _declet(p, q, r, s, t, u, v, w, x, y):
    declet = 0
    for value in (p, q, r, s, t, u, v, w, x, y):
        declet = (declet << 1) | value
    return declet


def encode_declet(hundreds, tens, units):
    """Return the canonical declet of three decimal digits."""
    for digit in (hundreds, tens, units):
        if not 0 <= digit <= 9:
            raise ValueError(f"digit out of range: {digit}")
    a, b, c, d = (_bit(hundreds, k) for k in (3, 2, 1, 0))
    e, f, g, h = (_bit(tens, k) for k in (3, 2, 1, 0))
    i, j, k, m = (_bit(units, n) for n in (3, 2, 1, 0))

    pattern = (a, e, i)
    if pattern == (0, 0, 0):
        return _declet(b, c, d, f, g, h, 0, j, k, m)
    if pattern == (0, 0, 1):
        return _declet(b, c, d, f, g, h, 1, 0, 0, m)
    if pattern == (0, 1, 0):
        return _declet(b, c, d, j, k, h, 1, 0, 1, m)
    if pattern == (1, 0, 0):
        return _declet(j, k, d, f, g, h, 1, 1, 0, m)
    if pattern == (1, 1, 0):
        return _declet(j, k, d, 0, 0, h, 1, 1, 1, m)
    if pattern == (1, 0, 1):
        return _declet(f, g, d, 0, 1, h, 1, 1, 1, m)
    if pattern == (0, 1, 1):
        return _declet(b, c, d, 1, 0, h, 1, 1, 1, m)
    return _declet(0, 0, d, 1, 1, h, 1, 1, 1, m)


# -----------------------------------------------------------------------------
# Helpers on values and digit strings
# -----------------------------------------------------------------------------
def _declet_value(declet):
    hundreds, tens, units = decode_declet(declet)
    return 100 * hundreds + 10 * tens + units


# Tables built once from the bit-level codec above
DECLET_VALUES = tuple(_declet_value(declet) for declet in range(1024))
VALUE_DECLETS = tuple(encode_declet(value // 100, value // 10 % 10, value % 10)
                      for value in range(1000))


def declet_value(declet):
    if not 0 <= declet < 1024:
        raise ValueError(f"declet out of range: {declet}")
    return DECLET_VALUES[declet]


def value_declet(value):
    if not 0 <= value <= 999:
        raise ValueError(f"value out of range: {value}")
    return VALUE_DECLETS[value]


def is_canonical(declet):
    return value_declet(declet_value(declet)) == declet


def declets_to_int(field, count):
    """Decode `count` declets, most significant in the top bits of `field`."""
    value = 0
    for index in reversed(range(count)):
        value = value * 1000 + DECLET_VALUES[(field >> (10 * index)) & 0x3FF]
    return value


def int_to_declets(value, count):
    """Encode the low 3*count digits of `value` as canonical declets."""
    field = 0
    for index in range(count):
        value, digits = divmod(value, 1000)
        field |= VALUE_DECLETS[digits] << (10 * index)
    return field
