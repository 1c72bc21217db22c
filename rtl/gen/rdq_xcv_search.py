#!/usr/bin/env python3
# ============================================================================
# rdq_xcv_search.py : worst cases of the radix conversions
# ============================================================================

import argparse
import heapq
import math
import multiprocessing
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rdq_model import decfmt  # noqa: E402

RESULTS   = ROOT / "rtl" / "gen" / "xcv_search.txt"
HARD      = ROOT / "dv" / "tests" / "cases" / "xcv_hard.txt"
EXACT     = ROOT / "dv" / "tests" / "cases" / "xcv_exact.txt"
GENERATOR = "rtl/gen/rdq_xcv_search.py (make xcv-search)"

TABLE_W   = 256
MARGIN    = 8
J_LOW     = -48
J_HIGH    = 63
HARD_KEEP = 24
HARD_POOL = 96

# A modulus up to EXACT_BITS bits is searched exactly. Above it no source can
# sit on the grid, and the ratio is cut to APPROX_BITS fraction bits with the
# cut error carried into the bound.
EXACT_BITS  = 640
APPROX_BITS = 640


# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Dec:
    name: str
    digits: int
    qmin: int
    qmax: int
    emax: int


@dataclass(frozen=True)
class Bin:
    name: str
    precision: int
    emin: int
    emax: int
    exp_bits: int


D32  = Dec("D32", 7, -101, 90, 96)
D64  = Dec("D64", 16, -398, 369, 384)
D128 = Dec("D128", 34, -6176, 6111, 6144)
B64  = Bin("B64", 53, -1022, 1023, 11)
B128 = Bin("B128", 113, -16382, 16383, 15)

DEC_MODEL = {"D32": decfmt.DEC32, "D64": decfmt.DEC64, "D128": decfmt.DEC128}

PAIRS = [(source, dest) for source in (D32, D64, D128) for dest in (B64, B128)] + \
        [(source, dest) for source in (B64, B128) for dest in (D32, D64, D128)]


# ----------------------------------------------------------------------------
# Linear minimum modulo
# ----------------------------------------------------------------------------
def min_mod(n, m, a, b):
    """Smallest (a x + b) mod m over 0 <= x < n and an x reaching it.

    Between two wraps past a multiple of m the sequence rises, so only x = 0
    and the first x after each wrap can hold the minimum. The values after the
    wraps form the same problem modulo a, which gives a Euclid descent.
    """
    stack = []
    while a != 0:
        wraps = (a * (n - 1) + b) // m
        if wraps == 0:
            break
        stack.append((m, a, b, wraps))
        n, m, a, b = wraps, a, m % a, (b - m * wraps) % a
    value, x = b, 0
    while stack:
        m, a, b, wraps = stack.pop()
        k = wraps - x
        x_up = -((b - m * k) // a)
        up = a * x_up + b - m * k
        if b <= up:
            value, x = b, 0
        else:
            value, x = up, x_up
    return value, x


# ----------------------------------------------------------------------------
# Distance of one span
# ----------------------------------------------------------------------------
@dataclass
class Span:
    """Sources C in [low, high] whose scaled value t = C u / v is tested."""
    low: int
    high: int
    num: int
    den: int
    near: int = 0
    near_den: int = 1
    near_c: int = 0
    exact: bool = True
    zero_first: int = 0
    zero_last: int = -1


def span_distance(span, exact_bits=EXACT_BITS, approx_bits=APPROX_BITS):
    """Fill the smallest non-zero distance of t to the integers.

    u and v must be coprime. The zero set is C = v i. In exact mode the
    distance is exact. In the cut mode it is a lower bound, and v > high
    rules zeros out.
    """
    low, high, u, v = span.low, span.high, span.num, span.den
    count = high - low + 1

    if v.bit_length() <= exact_bits:
        a = u % v
        span.exact = True
        span.zero_first = -(-low // v)
        span.zero_last = high // v
        if v == 1:
            span.near, span.near_den, span.near_c = 0, 1, 0
            return span
        if count >= v:
            inverse = pow(a, -1, v)
            span.near, span.near_den = 1, v
            span.near_c = low + (inverse - low) % v
            return span
        pieces = [(low, high)]
        if span.zero_first <= span.zero_last:
            zero = span.zero_first * v
            pieces = [piece for piece in ((low, zero - 1), (zero + 1, high)) if piece[0] <= piece[1]]
        best = None
        for start, end in pieces:
            length = end - start + 1
            for step in (a, v - a):
                value, x = min_mod(length, v, step, step * start % v)
                if best is None or value < best[0]:
                    best = (value, start + x)
        if best is None:
            span.near, span.near_den, span.near_c = 0, 1, 0
        else:
            span.near, span.near_den, span.near_c = best[0], v, best[1]
        return span

    if v <= high:
        raise ValueError("a modulus above the exact limit must exceed every source")
    bits = approx_bits
    while True:
        modulus = 1 << bits
        cut = (u << bits) // v & (modulus - 1)
        below, x_below = min_mod(count, modulus, cut, cut * low % modulus)
        above, x_above = min_mod(count, modulus, modulus - cut, (modulus - cut) * low % modulus)
        if below > 0 and above > high:
            break
        bits *= 2
    span.exact = False
    span.zero_first, span.zero_last = 0, -1
    if below <= above - high:
        span.near, span.near_c = below, low + x_below
    else:
        span.near, span.near_c = above - high, low + x_above
    span.near_den = modulus
    return span


# ----------------------------------------------------------------------------
# Relative bound
# ----------------------------------------------------------------------------
def relative_bits(span):
    """-log2 of the bound near / t_max, t_max = high u / v (float, for reports)."""
    return (math.log2(span.near_den) + math.log2(span.high) + math.log2(span.num)
            - math.log2(span.near) - math.log2(span.den))


def relative_holds(span, bits):
    """Exact test of near / t_max >= 2^-bits."""
    return span.near * span.den << bits >= span.near_den * span.high * span.num


# ----------------------------------------------------------------------------
# Decimal to binary
# ----------------------------------------------------------------------------
def ceil_div(a, b):
    return -(-a // b)


def scaled(a2, a5):
    """2^a2 x 5^a5 as a numerator and a denominator."""
    num = (1 << max(a2, 0)) * 5 ** max(a5, 0)
    den = (1 << max(-a2, 0)) * 5 ** max(-a5, 0)
    return num, den


def floor_log2(num, den):
    """floor(log2(num / den)) for positive integers."""
    guess = num.bit_length() - den.bit_length()
    if guess >= 0:
        return guess if num >= den << guess else guess - 1
    return guess if num << -guess >= den else guess - 1


def d2b_spans(source, dest, q):
    """Spans of one decimal exponent, one per binade E that C 10^q reaches.

    x = C 10^q lies in [2^E, 2^(E+1)), and its boundaries are the multiples of
    2^(E-p), so t = C 5^q 2^(q-E+p). A binade is in range from emin - p to
    emax.
    """
    p = dest.precision
    c_max = 10 ** source.digits - 1
    num10, den10 = scaled(q, q)
    spans = []
    for e in range(floor_log2(num10, den10), floor_log2(c_max * num10, den10) + 1):
        num2, den2 = scaled(e, 0)
        low = max(1, ceil_div(num2 * den10, den2 * num10))
        high = min(c_max, ceil_div(2 * num2 * den10, den2 * num10) - 1)
        if low > high:
            continue
        num, den = scaled(q - e + p, q)
        spans.append((e, Span(low, high, num, den), dest.emin - p <= e <= dest.emax))
    return spans


# ----------------------------------------------------------------------------
# Binary to decimal
# ----------------------------------------------------------------------------
def floor_log10_pow2(e2):
    """Largest d with 10^d <= 2^e2."""
    d = math.floor(e2 * math.log10(2))
    num, den = scaled(e2, 0)
    while 10 ** max(d + 1, 0) * den <= num * 10 ** max(-d - 1, 0):
        d += 1
    while 10 ** max(d, 0) * den > num * 10 ** max(-d, 0):
        d -= 1
    return d


def b2d_source_grid(source, e2):
    """Source spacing 2^g and significand range of leading-bit exponent e2."""
    g = max(e2, source.emin) - (source.precision - 1)
    return g, 1 << (e2 - g), (1 << (e2 - g + 1)) - 1


def b2d_span(source, dest, e2):
    """Span of one binary exponent: y = x / 10^k with k = floor(e2 log10 2) - P.

    The boundaries are the integers of y, so t = y = C 2^(g-k) 5^-k.
    """
    g, low, high = b2d_source_grid(source, e2)
    k = floor_log10_pow2(e2) - dest.digits
    num, den = scaled(g - k, -k)
    return k, Span(low, high, num, den), b2d_in_range(dest, e2)


def b2d_in_range(dest, e2):
    """The binade holds values from half the smallest subnormal to 10^(emax+1)."""
    qmin = dest.qmin
    num_low, den_low = scaled(e2 + 1, 0)
    num_top, den_top = scaled(e2, 0)
    ten_low_num, ten_low_den = scaled(qmin - 1, qmin)
    ten_top_num, ten_top_den = scaled(dest.emax + 1, dest.emax + 1)
    above_floor = num_low * ten_low_den > ten_low_num * den_low
    below_top = num_top * ten_top_den < ten_top_num * den_top
    return above_floor and below_top


# ----------------------------------------------------------------------------
# Zero sets
# ----------------------------------------------------------------------------
def d2b_zeros(span):
    """First zero source with an even t (exact) and with an odd t (midpoint)."""
    first, last = span.zero_first, span.zero_last
    exact = midpoint = None
    for i in range(first, min(last, first + 1) + 1):
        if span.num * i % 2 == 0:
            exact = exact or span.den * i
        else:
            midpoint = midpoint or span.den * i
    return exact, midpoint


def b2d_zeros(span, digits):
    """Zero sources of a binary span whose decimal result is exact or a midpoint.

    y = u i for C = v i. The result drops the digits of y below its top P, one
    below 10^(P+1) and two above. Whether a dropped part is 0 or half depends
    on i modulo 100 only, so 200 consecutive i of each part decide it.
    """
    first, last = span.zero_first, span.zero_last
    split = ceil_div(10 ** (digits + 1), span.num)
    exact = midpoint = None
    for part_low, part_high, dropped in ((first, min(last, split - 1), 10),
                                         (max(first, split), last, 100)):
        for i in range(part_low, min(part_high, part_low + 199) + 1):
            rest = span.num * i % dropped
            if rest == 0 and exact is None:
                exact = span.den * i
            if rest == dropped // 2 and midpoint is None:
                midpoint = span.den * i
    return exact, midpoint


# ----------------------------------------------------------------------------
# Search of one chunk of exponents
# ----------------------------------------------------------------------------
@dataclass
class Chunk:
    pair: int
    exponents: list
    worst: dict = field(default_factory=dict)
    failing: list = field(default_factory=list)
    spans: int = 0
    in_range: int = 0
    cut_spans: int = 0
    cut_in_range: int = 0
    hard: list = field(default_factory=list)
    outside: list = field(default_factory=list)
    zeros: list = field(default_factory=list)


def keep(heap, record, size):
    if len(heap) < size:
        heapq.heappush(heap, record)
    elif record > heap[0]:
        heapq.heapreplace(heap, record)


def search_chunk(task):
    """Bound every span of the exponents of one task.

    worst maps an exponent to its lowest bound in range and its lowest bound
    over every span, each as a record (bits, exponent, binade, C, exact).
    """
    pair, exponents, limit_bits = task
    source, dest = PAIRS[pair]
    chunk = Chunk(pair, exponents)
    to_binary = isinstance(source, Dec)

    for exponent in exponents:
        if to_binary:
            spans = d2b_spans(source, dest, exponent)
            j = exponent
        else:
            k, span, in_range = b2d_span(source, dest, exponent)
            spans = [(k, span, in_range)]
            j = -k

        worst_in = worst_all = None
        for binade, span, in_range in spans:
            span_distance(span)
            chunk.spans += 1
            chunk.in_range += in_range
            chunk.cut_spans += not span.exact
            chunk.cut_in_range += in_range and not span.exact
            if span.zero_first <= span.zero_last:
                count = span.zero_last - span.zero_first + 1
                if to_binary:
                    exact, midpoint = d2b_zeros(span)
                    normal = dest.emin <= binade <= dest.emax
                else:
                    exact, midpoint = b2d_zeros(span, dest.digits)
                    normal = in_range
                chunk.zeros.append((exponent, j, binade, count, exact, midpoint, normal, in_range))
            if span.near == 0:
                continue

            bits = relative_bits(span)
            if not relative_holds(span, limit_bits):
                chunk.failing.append((exponent, binade, in_range))
            record = (bits, exponent, binade, span.near_c, span.exact)
            if worst_all is None or bits > worst_all[0]:
                worst_all = record
            if in_range:
                if worst_in is None or bits > worst_in[0]:
                    worst_in = record
                keep(chunk.hard, record, HARD_POOL)
            else:
                keep(chunk.outside, record, 4)
        chunk.worst[exponent] = (worst_in, worst_all)
    return chunk


def pair_tasks(pair, size):
    source, dest = PAIRS[pair]
    if isinstance(source, Dec):
        exponents = list(range(source.qmin, source.qmax + 1))
    else:
        exponents = list(range(source.emin - source.precision + 1, source.emax + 1))
    return [exponents[start:start + size] for start in range(0, len(exponents), size)]


# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------
def dec_word(fmt, coefficient, exponent):
    model = DEC_MODEL[fmt.name]
    record = decfmt.DecRecord(decfmt.FINITE, 0, coefficient, exponent)
    return decfmt.encode(model, record)


def bin_word(fmt, significand, g):
    """Encoding of significand x 2^g."""
    p = fmt.precision
    bias = (1 << (fmt.exp_bits - 1)) - 1
    lead = g + significand.bit_length() - 1
    if lead >= fmt.emin:
        fraction = (significand << (p - significand.bit_length())) - (1 << (p - 1))
        return ((lead + bias) << (p - 1)) | fraction
    shift = g - (fmt.emin - p + 1)
    return significand << shift


def word_hex(fmt, word):
    bits = 32 if fmt.name == "D32" else 64 if fmt.name in ("D64", "B64") else 128
    return f"0x{word:0{bits // 4}X}"


def source_word(source, exponent, coefficient):
    if isinstance(source, Dec):
        return word_hex(source, dec_word(source, coefficient, exponent))
    g, _, _ = b2d_source_grid(source, exponent)
    return word_hex(source, bin_word(source, coefficient, g))


# ----------------------------------------------------------------------------
# Check of the closest cases with MPFR
# ----------------------------------------------------------------------------
def mpfr_bits(source, dest, exponent, coefficient):
    """-log2 of the relative distance and the binade or k, computed in MPFR."""
    import gmpy2

    with gmpy2.context(gmpy2.get_context(), precision=1600):
        if isinstance(source, Dec):
            x = gmpy2.mpfr(coefficient) * gmpy2.mpfr(10) ** exponent
            binade = gmpy2.get_exp(x) - 1
            t = gmpy2.mul_2exp(x, dest.precision - binade)
        else:
            g, _, _ = b2d_source_grid(source, exponent)
            x = gmpy2.mul_2exp(gmpy2.mpfr(coefficient), g)
            e2 = gmpy2.get_exp(x) - 1
            binade = int(gmpy2.floor(e2 * gmpy2.log10(2))) - dest.digits
            t = x / gmpy2.mpfr(10) ** binade
        distance = abs(t - gmpy2.rint(t))
        return float(-gmpy2.log2(distance / t)), binade


def check_hard(source, dest, records):
    """Largest gap between the bound of a span and MPFR at its closest source.

    The source's own distance can only be larger than the bound of its span,
    and by less than 1 bit, because t_max < 2 t. A failure raises.
    """
    gap = 0.0
    for bits, exponent, binade, coefficient, _ in records:
        actual, actual_binade = mpfr_bits(source, dest, exponent, coefficient)
        if actual_binade != binade or not bits - 1.0 - 1e-6 <= actual <= bits + 1e-6:
            raise AssertionError(f"{source.name} to {dest.name} exponent {exponent} C {coefficient}: "
                                 f"bound 2^-{bits:.4f}, MPFR 2^-{actual:.4f}")
        gap = max(gap, bits - actual)
    return gap


# ----------------------------------------------------------------------------
# Constant of floor(e2 log10 2)
# ----------------------------------------------------------------------------
def log10_constant(e2_low, e2_high):
    """Shortest (c, s) with (e2 c) >> s = floor(e2 log10 2) over the range."""
    truth = [floor_log10_pow2(e2) for e2 in range(e2_low, e2_high + 1)]
    for shift in range(8, 64):
        base = math.floor(math.log10(2) * (1 << shift))
        for constant in (base, base + 1):
            if all((e2 * constant) >> shift == d for e2, d in zip(range(e2_low, e2_high + 1), truth)):
                return constant, shift
    return None


# ----------------------------------------------------------------------------
# Search of every pair
# ----------------------------------------------------------------------------
@dataclass
class PairResult:
    source: object
    dest: object
    exponents: int = 0
    spans: int = 0
    in_range: int = 0
    cut_spans: int = 0
    cut_in_range: int = 0
    worst: dict = field(default_factory=dict)
    failing: list = field(default_factory=list)
    hard: list = field(default_factory=list)
    outside: list = field(default_factory=list)
    zeros: list = field(default_factory=list)


def run_search(jobs, chunk_size, limit_bits, log):
    tasks = []
    for pair in sorted(range(len(PAIRS)), key=lambda pair: -PAIRS[pair][0].digits
                       if isinstance(PAIRS[pair][0], Dec) else 0):
        tasks += [(pair, exponents, limit_bits) for exponents in pair_tasks(pair, chunk_size)]
    results = [PairResult(source, dest) for source, dest in PAIRS]

    with multiprocessing.Pool(jobs) as pool:
        for done, chunk in enumerate(pool.imap_unordered(search_chunk, tasks), 1):
            result = results[chunk.pair]
            result.exponents += len(chunk.exponents)
            result.spans += chunk.spans
            result.in_range += chunk.in_range
            result.cut_spans += chunk.cut_spans
            result.cut_in_range += chunk.cut_in_range
            result.worst.update(chunk.worst)
            result.failing += chunk.failing
            result.zeros += chunk.zeros
            for record in chunk.hard:
                keep(result.hard, record, HARD_POOL)
            for record in chunk.outside:
                keep(result.outside, record, 4)
            if done % 200 == 0 or done == len(tasks):
                log(f"{done}/{len(tasks)} chunks")
    # Neighbouring exponents often share a coefficient at the same relative
    # distance, so the list keeps the closest span of each coefficient.
    for result in results:
        result.hard.sort(reverse=True)
        seen = set()
        distinct = []
        for record in result.hard:
            if record[3] not in seen:
                seen.add(record[3])
                distinct.append(record)
        result.hard = distinct[:HARD_KEEP]
        result.outside.sort(reverse=True)
    return results


def lowest(result, which):
    records = [worst[which] for worst in result.worst.values() if worst[which] is not None]
    return max(records) if records else None


# ----------------------------------------------------------------------------
# Zero sets by j
# ----------------------------------------------------------------------------
def zero_table(result):
    """{j: [binade low, binade high, exact source, midpoint source]} in range."""
    table = {}
    for exponent, j, binade, _, exact, midpoint, normal, in_range in sorted(result.zeros):
        if not in_range:
            continue
        row = table.setdefault(j, [binade, binade, None, None, None, None])
        row[0], row[1] = min(row[0], binade), max(row[1], binade)
        # Prefer sources whose result is normal
        for slot, found in ((2, exact), (3, midpoint)):
            if found is not None and (row[slot] is None or (normal and not row[slot + 2])):
                row[slot], row[slot + 2] = (exponent, found), normal
    return table


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
def ruled(title, path_name):
    return ["# " + "=" * 76, f"# {path_name} : {title}", "# " + "=" * 76]


def pair_name(result):
    return f"{result.source.name} to {result.dest.name}"


def write_results(path, results, limit_bits, gaps, cases, constant, checks, seconds, jobs):
    lines = ruled("worst cases of the radix conversions", path.name)
    lines += [f"# Written by {GENERATOR}.", ""]
    add = lines.append

    add(f"Table width W = {TABLE_W}. The product errs by less than 2^-{TABLE_W - 1} of its value,")
    add(f"and a pair holds when every bound in range is at least 2^-{limit_bits}.")
    add("")
    add("Bounds in range")
    add("---------------")
    add(f"{'Pair':<14}{'Exponents':>10}{'Spans':>10}{'Cut':>10}{'Bound':>11}{'Margin':>8}"
        f"{'W needed':>10}{'Holds':>7}   At exponent, binade")
    for result in results:
        worst = lowest(result, 0)
        failing = sum(1 for failure in result.failing if failure[2])
        margin = TABLE_W - 1 - worst[0]
        need = math.ceil(worst[0] + MARGIN + 1)
        add(f"{pair_name(result):<14}{result.exponents:>10}{result.in_range:>10}{result.cut_in_range:>10}"
            f"{'2^-' + format(worst[0], '.2f'):>11}{margin:>8.2f}{need:>10}"
            f"{'yes' if failing == 0 else 'no':>7}   {worst[1]}, {worst[2]}")
    add("")
    add("Bounds over every span, the out-of-range binades included")
    add("---------------------------------------------------------")
    add(f"{'Pair':<14}{'Spans':>10}{'Cut':>10}{'Bound':>11}{'Margin':>8}{'Failing':>9}"
        "   At exponent, binade")
    for result in results:
        worst = lowest(result, 1)
        add(f"{pair_name(result):<14}{result.spans:>10}{result.cut_spans:>10}"
            f"{'2^-' + format(worst[0], '.2f'):>11}"
            f"{TABLE_W - 1 - worst[0]:>8.2f}{len(result.failing):>9}   {worst[1]}, {worst[2]}")
    add("")
    add("The exponent is q for a decimal source and e2 for a binary one. The binade")
    add("is E of a binary result, or k of y = x / 10^k for a decimal result. A span")
    add("holds the sources of one exponent and one binade. Spans whose modulus")
    add(f"exceeds 2^{EXACT_BITS} were cut to {APPROX_BITS} fraction bits (column Cut), and their")
    add("bound includes the cut error. Every other span was searched exactly. The")
    add("columns Holds and Failing come from an exact comparison of every bound with")
    add(f"2^-{limit_bits}.")
    add("")

    add(f"Zero distances, j from {J_LOW} to {J_HIGH}")
    add("-" * len(lines[-1]))
    outside = [(pair_name(result), zero[1]) for result in results for zero in result.zeros
               if not J_LOW <= zero[1] <= J_HIGH]
    add(f"Zero distances outside j = {J_LOW} to {J_HIGH}: {len(outside)}.")
    add("A decimal source C 10^q is on the grid when 5^-q divides C (q < 0) and its")
    add("value O 2^z (O odd) has O < 2^(p+1). The result is exact for O < 2^p and a")
    add("midpoint otherwise. A binary source is on the grid when y is an integer. Its")
    add("decimal result is exact when the digits of y below the top P are zero, and a")
    add("midpoint when they are 5 or 50. The binades column gives E or k. An exact or")
    add("midpoint source is given by its exponent and coefficient, with a normal result")
    add("where one exists.")
    add("")
    for result in results:
        table = zero_table(result)
        add(f"{pair_name(result)}: zero distances at j = {compact([j for j in table])}")
        add(f"  {'j':>4}  {'Binades':<13}  {'Exact':<44}  Midpoint")
        for j in sorted(table):
            low, high, exact, midpoint, _, _ = table[j]
            add(f"  {j:>4}  {f'{low} to {high}':<13}  {show(exact):<44}  {show(midpoint)}")
        add("")

    add("Closest spans in range")
    add("----------------------")
    add("MPFR at 1600 bits puts each closest source less than 1 bit beyond the bound")
    add(f"of its span (largest gap {max(gaps.values()):.3f} bits). The {cases} cases of the")
    add("case files were decoded by the reference model and rechecked with fractions.")
    add("The list keeps the closest span of each coefficient.")
    add("")
    for result in results:
        add(f"{pair_name(result)}:")
        add(f"  {'Bound':>10}  {'Exponent':>8}  {'Binade':>7}  Coefficient")
        for bits, exponent, binade, coefficient, _ in result.hard:
            add(f"  {'2^-' + format(bits, '.2f'):>10}  {exponent:>8}  {binade:>7}  {coefficient}")
        add("")

    add("Binary exponent of the decimal scale")
    add("------------------------------------")
    if constant:
        add(f"floor(e2 log10 2) = (e2 x {constant[0]}) >> {constant[1]} for every e2 from "
            f"{B128.emin - B128.precision + 1} to {B128.emax}.")
    else:
        add("No constant of up to 64 bits gives floor(e2 log10 2) over the binary128 range.")
    add("")
    add("Checks")
    add("------")
    lines.extend(checks)
    add("")
    add(f"The search took {seconds:.0f} s on {jobs} processes.")
    path.write_text("\n".join(lines) + "\n")


def compact(values):
    """1, 2, 3, 5 as '1 to 3, 5'."""
    values = sorted(values)
    runs = []
    for value in values:
        if runs and value == runs[-1][1] + 1:
            runs[-1][1] = value
        else:
            runs.append([value, value])
    return ", ".join(f"{a}" if a == b else f"{a} to {b}" for a, b in runs) or "none"


def show(found):
    if found is None:
        return "none"
    exponent, coefficient = found
    return f"{exponent}, {coefficient}"


def write_cases(hard_path, exact_path, results):
    header = ["# One case a line: <source format> <destination format> <source hex> <note>.",
              "# Run every case with each rounding attribute (RNE, RTZ, RUP, RDN, RNA), and",
              "# once more with the sign bit set.", ""]

    lines = ruled("closest sources of the radix conversions", hard_path.name)
    lines += [f"# Written by {GENERATOR}.", "# The note gives the source exponent, the binade",
              "# and the bound of the distance to the nearest rounding boundary."] + header
    for result in results:
        for tag, records in (("hard", result.hard), ("outside", result.outside)):
            for bits, exponent, binade, coefficient, _ in records:
                word = source_word(result.source, exponent, coefficient)
                lines.append(f"{result.source.name} {result.dest.name} {word} {tag} exponent={exponent} "
                             f"binade={binade} bound=2^-{bits:.2f}")
    hard_path.parent.mkdir(parents=True, exist_ok=True)
    hard_path.write_text("\n".join(lines) + "\n")

    lines = ruled("exact and midpoint sources of the radix conversions", exact_path.name)
    lines += [f"# Written by {GENERATOR}.", "# For every j with such sources, one whose result",
              "# is exact and one that is a midpoint of the destination."] + header
    for result in results:
        table = zero_table(result)
        for j in sorted(table):
            _, _, exact, midpoint, _, _ = table[j]
            for tag, found in (("exact", exact), ("midpoint", midpoint)):
                if found is None:
                    continue
                exponent, coefficient = found
                word = source_word(result.source, exponent, coefficient)
                lines.append(f"{result.source.name} {result.dest.name} {word} {tag} j={j} "
                             f"exponent={exponent}")
    exact_path.write_text("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Self-test on small formats
# ----------------------------------------------------------------------------
def brute_floor_log2(x):
    from fractions import Fraction
    e = x.numerator.bit_length() - x.denominator.bit_length()
    while Fraction(2) ** e > x:
        e -= 1
    while Fraction(2) ** (e + 1) <= x:
        e += 1
    return e


def brute_floor_log10(x):
    from fractions import Fraction
    d = math.floor(math.log10(x.numerator) - math.log10(x.denominator))
    while Fraction(10) ** d > x:
        d -= 1
    while Fraction(10) ** (d + 1) <= x:
        d += 1
    return d


def compare_spans(label, spans, groups):
    """Check each span against its brute-force group {C: t}.

    Spans whose modulus exceeds every source are searched once more in the cut
    mode at 11, 14 and 24 bits. Return the number of spans and of cut searches.
    """
    from fractions import Fraction
    if sorted(spans) != sorted(groups):
        raise AssertionError(f"{label}: spans {sorted(spans)} differ from {sorted(groups)}")
    cuts = 0
    for key, span in spans.items():
        group = groups[key]
        if sorted(group) != list(range(span.low, span.high + 1)):
            raise AssertionError(f"{label} {key}: sources {span.low} to {span.high} differ")
        gaps = {c: min(t - math.floor(t), math.ceil(t) - t) for c, t in group.items()}
        zeros = sorted(c for c, gap in gaps.items() if gap == 0)
        if zeros != [span.den * i for i in range(span.zero_first, span.zero_last + 1)]:
            raise AssertionError(f"{label} {key}: zero set differs")
        nonzero = [gap for gap in gaps.values() if gap]
        if not nonzero:
            continue
        near = Fraction(span.near, span.near_den)
        if near != min(nonzero) or gaps[span.near_c] != near:
            raise AssertionError(f"{label} {key}: distance {near}, brute force {min(nonzero)}")
        bound = near / (Fraction(span.high * span.num, span.den))
        if min(gap / group[c] for c, gap in gaps.items() if gap) < bound:
            raise AssertionError(f"{label} {key}: relative bound too high")

        if span.den <= span.high:
            continue
        cuts += 1
        for bits in (11, 14, 24):
            cut = span_distance(Span(span.low, span.high, span.num, span.den), exact_bits=0,
                                approx_bits=bits)
            low = Fraction(cut.near, cut.near_den)
            if not 0 < low <= min(nonzero) or \
                    min(nonzero) - low > Fraction(span.high + 1, cut.near_den):
                raise AssertionError(f"{label} {key}: cut bound {low}, brute force {min(nonzero)}")
    return len(spans), cuts


def selftest(log):
    import random
    from fractions import Fraction

    rng = random.Random(5)
    for _ in range(20000):
        m = rng.randint(1, 400)
        n = rng.randint(1, 500)
        a, b = rng.randrange(m), rng.randrange(m)
        value, x = min_mod(n, m, a, b)
        if value != min((a * i + b) % m for i in range(n)) or (a * x + b) % m != value:
            raise AssertionError(f"min_mod({n}, {m}, {a}, {b})")
    log("the linear minimum modulo matches brute force on 20000 random cases")

    # Decimal to binary
    dec = Dec("T3", 3, -15, 12, 14)
    binary = Bin("T7", 7, -30, 31, 0)
    checked = zero_count = cuts = 0
    for q in range(dec.qmin, dec.qmax + 1):
        groups = {}
        for c in range(1, 10 ** dec.digits):
            x = c * Fraction(10) ** q
            e = brute_floor_log2(x)
            groups.setdefault(e, {})[c] = x / Fraction(2) ** (e - binary.precision)
        spans = {}
        for e, span, _ in d2b_spans(dec, binary, q):
            spans[e] = span_distance(span)
            if span.zero_first <= span.zero_last:
                exact, midpoint = d2b_zeros(span)
                ts = [groups[e][c] for c in groups[e] if groups[e][c].denominator == 1]
                zero_count += 1
                if (exact is not None) != any(t % 2 == 0 for t in ts) or \
                        (midpoint is not None) != any(t % 2 == 1 for t in ts):
                    raise AssertionError(f"decimal to binary q {q} E {e}: families differ")
        counts = compare_spans(f"decimal to binary q {q}", spans, groups)
        checked, cuts = checked + counts[0], cuts + counts[1]
    log(f"decimal to binary: {checked} spans ({zero_count} with zeros, {cuts} also cut) of a "
        f"3-digit decimal to a 7-bit binary format match brute force")

    # Binary to decimal
    binary = Bin("T10", 10, -40, 40, 0)
    dec = Dec("T2", 2, -25, 24, 25)
    p = binary.precision
    values = [(m, e - p + 1) for e in range(binary.emin, binary.emax + 1)
              for m in range(1 << (p - 1), 1 << p)]
    values += [(m, binary.emin - p + 1) for m in range(1, 1 << (p - 1))]
    groups = {}
    for m, g in values:
        x = m * Fraction(2) ** g
        e2 = brute_floor_log2(x)
        k = brute_floor_log10(Fraction(2) ** e2) - dec.digits
        y = x / Fraction(10) ** k
        if not 10 ** dec.digits <= y < 2 * 10 ** (dec.digits + 1):
            raise AssertionError(f"binary to decimal: y = {y} out of its digit range")
        c = x / Fraction(2) ** b2d_source_grid(binary, e2)[0]
        if c.denominator != 1:
            raise AssertionError(f"binary to decimal: {x} is off the source grid of e2 {e2}")
        groups.setdefault(e2, {})[int(c)] = y
    spans = {}
    zero_count = 0
    for e2 in range(binary.emin - p + 1, binary.emax + 1):
        _, span, _ = b2d_span(binary, dec, e2)
        spans[e2] = span_distance(span)
        if span.zero_first <= span.zero_last:
            zero_count += 1
            exact, midpoint = b2d_zeros(span, dec.digits)
            ys = [int(y) for y in groups[e2].values() if y.denominator == 1]
            drops = [10 if y < 10 ** (dec.digits + 1) else 100 for y in ys]
            if (exact is not None) != any(y % d == 0 for y, d in zip(ys, drops)) or \
                    (midpoint is not None) != any(y % d == d // 2 for y, d in zip(ys, drops)):
                raise AssertionError(f"binary to decimal e2 {e2}: families differ")
    checked, cuts = compare_spans("binary to decimal", spans, groups)
    log(f"binary to decimal: {checked} spans ({zero_count} with zeros, {cuts} also cut) of a "
        f"10-bit binary to a 2-digit decimal format match brute force")


# ----------------------------------------------------------------------------
# Check of the case files
# ----------------------------------------------------------------------------
def check_cases(hard_path, exact_path):
    """Decode every case with the reference model and recheck it with fractions.

    A hard case must lie off the grid and at most 1 bit beyond the bound in its
    note. An exact case must lie on the grid with an exact result, a midpoint
    case halfway between two results. Return the number of cases.
    """
    from fractions import Fraction
    from rdq_model import binfmt

    formats = {fmt.name: fmt for fmt in (D32, D64, D128, B64, B128)}
    models = {"B64": binfmt.BIN64, "B128": binfmt.BIN128}
    count = 0
    for path in (hard_path, exact_path):
        for number, line in enumerate(path.read_text().splitlines(), 1):
            if not line.strip() or line.startswith("#"):
                continue
            source_name, dest_name, word, note = line.split(maxsplit=3)
            source, dest = formats[source_name], formats[dest_name]
            fields = dict(item.split("=") for item in note.split()[1:])
            where = f"{path.name} line {number}"
            if isinstance(source, Dec):
                record = decfmt.decode(DEC_MODEL[source_name], int(word, 16))
                x = record.coefficient * Fraction(10) ** record.exponent
                exponent = record.exponent
                binade = brute_floor_log2(x)
                t = x / Fraction(2) ** (binade - dest.precision)
                j = exponent
            else:
                x = binfmt.to_fraction(models[source_name], int(word, 16))
                exponent = brute_floor_log2(x)
                binade = brute_floor_log10(Fraction(2) ** exponent) - dest.digits
                t = x / Fraction(10) ** binade
                j = -binade
            if int(fields["exponent"]) != exponent or int(fields.get("j", j)) != j:
                raise AssertionError(f"{where}: exponent or j differs from the note")
            gap = min(t - math.floor(t), math.ceil(t) - t)

            kind = note.split()[0]
            if kind in ("hard", "outside"):
                bound = float(fields["bound"][3:])
                bits = math.log2(t.numerator) + math.log2(gap.denominator) - \
                    math.log2(t.denominator) - math.log2(gap.numerator) if gap else None
                if int(fields["binade"]) != binade or bits is None or \
                        not bound - 1.0 - 0.01 <= bits <= bound + 0.01:
                    raise AssertionError(f"{where}: distance 2^-{bits} against bound 2^-{bound}")
            elif isinstance(source, Dec):
                normal = dest.emin <= binade <= dest.emax
                if gap or not normal or int(t) % 2 != (kind == "midpoint"):
                    raise AssertionError(f"{where}: not a normal {kind} source")
            else:
                dropped = 10 if t < 10 ** (dest.digits + 1) else 100
                rest = int(t) % dropped if not gap else None
                if rest != (0 if kind == "exact" else dropped // 2):
                    raise AssertionError(f"{where}: not an {kind} source")
            count += 1
    return count


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Bound the distance of every conversion source "
                                     "to its rounding boundaries.")
    parser.add_argument("--jobs", type=int, default=2, help="processes, at most 2")
    parser.add_argument("--chunk", type=int, default=32, help="exponents per task")
    parser.add_argument("--selftest", action="store_true", help="only compare with brute force")
    parser.add_argument("--check-cases", action="store_true", help="only recheck the case files")
    parser.add_argument("--results", type=Path, default=RESULTS)
    parser.add_argument("--hard", type=Path, default=HARD)
    parser.add_argument("--exact", type=Path, default=EXACT)
    args = parser.parse_args()
    jobs = max(1, min(args.jobs, 2))

    started = time.time()
    checks = []

    def log(message):
        print(f"[{time.time() - started:7.1f} s] {message}", flush=True)

    def note(message):
        checks.append(message[0].upper() + message[1:] + ".")
        log(message)

    if args.check_cases:
        log(f"{check_cases(args.hard, args.exact)} cases rechecked")
        return 0
    selftest(note)
    if args.selftest:
        return 0

    limit_bits = TABLE_W - 1 - MARGIN
    results = run_search(jobs, args.chunk, limit_bits, log)

    gaps = {}
    for result in results:
        gaps[pair_name(result)] = check_hard(result.source, result.dest, result.hard + result.outside)
    log("closest sources confirmed with MPFR")
    constant = log10_constant(B128.emin - B128.precision + 1, B128.emax)

    write_cases(args.hard, args.exact, results)
    cases = check_cases(args.hard, args.exact)
    log(f"wrote {args.hard.name} and {args.exact.name}, {cases} cases rechecked")

    seconds = time.time() - started
    write_results(args.results, results, limit_bits, gaps, cases, constant, checks, seconds, jobs)
    log(f"wrote {args.results.name}")

    outside = [zero for result in results for zero in result.zeros if not J_LOW <= zero[1] <= J_HIGH]
    return 1 if outside else 0


if __name__ == "__main__":
    sys.exit(main())
