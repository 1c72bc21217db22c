# ============================================================================
# bdivref.py : radix-4 SRT reference and selection thresholds
# ============================================================================
"""Bit-level model of the rdq_bdiv recurrence and the generator of its
digit-selection thresholds (rtl/include/rdq_bdiv.vh)."""

import sys
from fractions import Fraction

# ----------------------------------------------------------------------------
# Fixed-point layout
# ----------------------------------------------------------------------------
FRAC = 116
INT = 4
WIDTH = FRAC + INT
MOD = 1 << WIDTH
ITERATIONS = 58
EST_FRAC = 4
EST_W = INT + EST_FRAC
RHO = Fraction(2, 3)
INDEX_BITS = 3


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Thresholds
# ----------------------------------------------------------------------------
# Digit k is chosen for m_k <= y < m_{k+1}, where y is the estimate of 4w in
# units of 2^-EST_FRAC and the divisor D lies in [1 + i/8, 1 + (i+1)/8]. The
# estimate is low by less than two units of its last place. Square root uses
# D = 2S[j] and adds (k +/- rho)^2 u to both bounds, u = 4^-(j+1) <= ROOT_U.
ROOT_U = Fraction(1, 64)


def threshold_range(index, k):
    unit = Fraction(1, 1 << EST_FRAC)
    d_lo = 1 + Fraction(index, 1 << INDEX_BITS)
    d_hi = 1 + Fraction(index + 1, 1 << INDEX_BITS)
    corners = [(d, u) for d in (d_lo, d_hi) for u in (0, ROOT_U)]
    low = max((k - RHO) * d + (k - RHO) ** 2 * u for d, u in corners)
    high = min((k - 1 + RHO) * d + (k - 1 + RHO) ** 2 * u for d, u in corners) - unit
    return -(-low // unit), high // unit


def thresholds():
    table = []
    for index in range(1 << INDEX_BITS):
        row = []
        for k in (-1, 0, 1, 2):
            lo_units, hi_units = threshold_range(index, k)
            if lo_units > hi_units:
                raise ValueError(f"no threshold for i={index} k={k}")
            row.append(int((lo_units + hi_units + 1) // 2))
        table.append(row)
    return table


TABLE = thresholds()


def select(estimate, index):
    row = TABLE[index]
    digit = -2
    for k, bound in zip((-1, 0, 1, 2), row):
        if estimate >= bound:
            digit = k
    return digit


# Square root starts from S2 = k/16, the nearest of 8/16 to 16/16 to the
# root, chosen by comparing the top ten fraction bits of x with (2k - 1)^2.
# The early partial roots of a plain start drift too far for the shared
# thresholds, so the recurrence begins at j = 2 with w2 = 16x - k^2/16.
ROOT_EDGES = tuple((2 * k - 1) ** 2 for k in range(9, 17))


def root_start(x_top):
    k = 8
    for edge in ROOT_EDGES:
        if x_top >= edge:
            k += 1
    return k


# ----------------------------------------------------------------------------
# Recurrence
# ----------------------------------------------------------------------------
def run(nsig0, nsig1, sqrt_op, odd=False, flip=None, digits=None):
    """Returns (q, qm, w) after the iterations, as the RTL holds them.

    Divide: w0 = x/4, or x/2 when x < d, with d = nsig1. Square root: x is
    nsig/4, or nsig/2 for an odd exponent, and the recurrence starts from S2
    and w2 = 16(x - S2^2). flip = (count, register, bit) inverts one bit of
    "q" or "qm" ahead of the step of that count, and digits, a list, takes
    the selected digits in step order."""
    if sqrt_op:
        shift = 3 if odd else 2
        x = nsig0 << shift
        k = root_start(x >> (FRAC - 10))
        ws = ((x << 4) - (k * k << (FRAC - 4))) % MOD
        q, qm = k << (FRAC - 4), (k - 1) << (FRAC - 4)
        d = 0
        skip = 2
    else:
        shift = 3 if nsig0 < nsig1 else 2
        ws = (nsig0 << shift) % MOD
        q, qm = 0, (-(1 << FRAC)) % MOD
        d = nsig1 << 4
        skip = 0
    wc = 0
    mask = 1 << (FRAC - 2 - 2 * skip)
    for count in range(skip, ITERATIONS):
        if flip is not None and flip[0] == count:
            if flip[1] == "q":
                q ^= 1 << flip[2]
            else:
                qm ^= 1 << flip[2]
        estimate = signed(((ws << 2) >> (WIDTH - EST_W)) + ((wc << 2) >> (WIDTH - EST_W)), EST_W)
        if sqrt_op:
            index = 7 if (q >> FRAC) & 1 else (q >> (FRAC - 4)) & 7
        else:
            index = (d >> (FRAC - 3)) & 7
        s = select(estimate, index)
        if digits is not None:
            digits.append(s)
        mag = abs(s)
        if s == 0:
            term, cin = 0, 0
        else:
            base = d if not sqrt_op else (q if s > 0 else qm)
            term = base << (mag - 1 + int(sqrt_op))
            if sqrt_op:
                pattern = {1: 1, 2: 4, -1: 7, -2: 12}[s]
                term |= pattern * mask
            term %= MOD
            if s > 0:
                term, cin = (~term) % MOD, 1
            else:
                cin = 0
        a, b = (ws << 2) % MOD, (wc << 2) % MOD
        ws = a ^ b ^ term
        wc = (((a & b) | (a & term) | (b & term)) << 1 | cin) % MOD
        if s > 0:
            q, qm = q | (s * mask), q | ((s - 1) * mask)
        elif s == 0:
            q, qm = q, qm | (3 * mask)
        else:
            q, qm = qm | ((4 + s) * mask), qm | ((3 + s) * mask)
        mask >>= 2
    return q, qm, signed(ws + wc, WIDTH)


def result(nsig0, nsig1, sqrt_op, odd=False):
    q, qm, w = run(nsig0, nsig1, sqrt_op, odd)
    return (qm if w < 0 else q), int(w != 0)


def emit_header(path):
    lines = [
        "// " + "=" * 76,
        "// rdq_bdiv.vh : radix-4 digit selection thresholds (generated)",
        "// " + "=" * 76,
        "// Generated by dv/units/bdiv/bdivref.py, do not edit. Row i (bits 8i+7:8i)",
        "// serves divisors in [1 + i/8, 1 + (i+1)/8], and each entry is the",
        "// smallest estimate of 4w, in sixteenths, that selects the digit named.",
        "",
    ]
    for k, name in zip(range(4), ("NEG1", "ZERO", "POS1", "POS2")):
        packed = "_".join(f"{(TABLE[i][k]) & 0xFF:08b}" for i in reversed(range(8)))
        lines.append(f"localparam [8*8-1:0] BDIV_SEL_{name:<4} = 64'b{packed};")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    for row_index, row in enumerate(TABLE):
        print(row_index, row)
    if len(sys.argv) > 1:
        emit_header(sys.argv[1])
