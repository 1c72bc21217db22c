# =============================================================================
# test_unp.py : E1 unpack unit tests
# =============================================================================
# Expected fields come from the interchange decoders of rdq_model, decimal
# classes from Python's decimal module, and binary128 classes from softfloatpy.
# The significand and exponent fields are checked against the exact value of
# the encoding as a fraction.

import decimal
from fractions import Fraction

import cocotb
import softfloatpy
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rdq_model import binfmt, decfmt, dpd
from rdq_model.seeding import seeded

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
FMT_D32, FMT_D64, FMT_D128, FMT_B64, FMT_B128 = 0, 1, 2, 3, 4
CL_ZERO, CL_SUB, CL_NORM, CL_INF, CL_QNAN, CL_SNAN = range(6)

# Decimal interchange parameters: width, exponent continuation bits,
# declets, precision, bias, emax
DEC = {
    FMT_D32: dict(width=32, cont=6, declets=2, prec=7, bias=101, emax=96, model=decfmt.DEC32),
    FMT_D64: dict(width=64, cont=8, declets=5, prec=16, bias=398, emax=384, model=decfmt.DEC64),
    FMT_D128: dict(
        width=128, cont=12, declets=11, prec=34, bias=6176, emax=6144, model=decfmt.DEC128
    ),
}

# Binary interchange parameters: width, exponent bits, precision
BIN = {
    FMT_B64: dict(width=64, ebits=11, prec=53, bias=1023, model=binfmt.BIN64),
    FMT_B128: dict(width=128, ebits=15, prec=113, bias=16383, model=binfmt.BIN128),
}

DECIMAL_CLASS = {
    "sNaN": CL_SNAN,
    "NaN": CL_QNAN,
    "Infinity": CL_INF,
    "Zero": CL_ZERO,
    "Subnormal": CL_SUB,
    "Normal": CL_NORM,
}


def bcd(value):
    field = 0
    for position, char in enumerate(reversed(str(value))):
        field |= int(char) << (4 * position)
    return field


def digit_count(value):
    return len(str(value)) if value else 0


def decimal_context(fmt):
    spec = DEC[fmt]
    return decimal.Context(
        prec=spec["prec"], Emax=spec["emax"], Emin=1 - spec["emax"], clamp=1
    )


# -----------------------------------------------------------------------------
# Expected unpack
# -----------------------------------------------------------------------------
def expect_decimal(fmt, data):
    spec = DEC[fmt]
    prec = spec["prec"]
    record = decfmt.decode(spec["model"], data)
    sign = record.sign
    if record.kind == decfmt.INF:
        return dict(sign=sign, cls=CL_INF, coef=0, exp=0, lzc=prec)
    if decfmt.is_nan(record):
        cls = CL_SNAN if record.kind == decfmt.SNAN else CL_QNAN
        payload = record.payload
        return dict(sign=sign, cls=cls, coef=payload, exp=0, lzc=prec - digit_count(payload))
    coef = record.coefficient
    value = decfmt.record_to_decimal(record)
    cls = DECIMAL_CLASS[decimal_context(fmt).number_class(value).lstrip("+-")]
    assert (cls == CL_SUB) == decfmt.is_subnormal(spec["model"], record)
    return dict(
        sign=sign,
        cls=cls,
        coef=coef,
        exp=record.exponent + spec["bias"],
        lzc=prec - digit_count(coef),
    )


def expect_binary(fmt, data):
    spec = BIN[fmt]
    width, ebits, prec = spec["width"], spec["ebits"], spec["prec"]
    frac_bits = prec - 1
    bits = data & ((1 << width) - 1)
    sign = bits >> (width - 1)
    biased = (bits >> frac_bits) & ((1 << ebits) - 1)
    frac = bits & ((1 << frac_bits) - 1)
    emax = (1 << ebits) - 1

    if biased == emax:
        coef, exponent = frac, 0
        if frac == 0:
            cls = CL_INF
        else:
            cls = CL_QNAN if frac >> (frac_bits - 1) else CL_SNAN
    elif biased == 0:
        coef, exponent = frac, 1
        cls = CL_ZERO if frac == 0 else CL_SUB
    else:
        coef, exponent = frac | (1 << frac_bits), biased
        cls = CL_NORM
    lzc = prec - coef.bit_length()
    nsig = (coef << lzc) & ((1 << prec) - 1)
    nexp = (exponent - lzc) & 0xFFFF
    return dict(sign=sign, cls=cls, coef=coef, exp=exponent, lzc=lzc, nsig=nsig, nexp=nexp)


# -----------------------------------------------------------------------------
# Independent cross-checks of the expectation
# -----------------------------------------------------------------------------
def cross_check_binary(fmt, data, exp):
    """Check the expected fields against the exact value and the classes."""
    spec = BIN[fmt]
    model = spec["model"]
    is_nan = exp["cls"] in (CL_QNAN, CL_SNAN)
    assert binfmt.is_nan(model, data) == is_nan
    assert binfmt.is_snan(model, data) == (exp["cls"] == CL_SNAN)
    assert binfmt.is_inf(model, data) == (exp["cls"] == CL_INF)
    if fmt == FMT_B128:
        value = softfloatpy.Float128.from_bytes(data.to_bytes(16, "big"))
        assert value.is_nan() == is_nan
        assert value.is_signaling_nan() == (exp["cls"] == CL_SNAN)
        assert value.is_inf() == (exp["cls"] == CL_INF)
    if exp["cls"] in (CL_ZERO, CL_SUB, CL_NORM):
        magnitude = abs(binfmt.to_fraction(model, data))
        shift = spec["bias"] + spec["prec"] - 1
        assert magnitude == exp["coef"] * Fraction(2) ** (exp["exp"] - shift)
        nexp = exp["nexp"] - 0x10000 if exp["nexp"] & 0x8000 else exp["nexp"]
        assert magnitude == exp["nsig"] * Fraction(2) ** (nexp - shift)


# -----------------------------------------------------------------------------
# Operand builders
# -----------------------------------------------------------------------------
def noncanonical_declet(rng):
    """One of the 24 declets with vwx = 111, st = 11 and pq != 00."""
    pq = rng.choice((1, 2, 3))
    return (pq << 8) | (rng.getrandbits(1) << 7) | (0b11 << 5) | (
        rng.getrandbits(1) << 4) | (0b111 << 1) | rng.getrandbits(1)


def build_decimal(fmt, sign, top, continuation, trailing):
    spec = DEC[fmt]
    cont, declets = spec["cont"], spec["declets"]
    comb = (top << cont) | continuation
    return (sign << (spec["width"] - 1)) | (comb << (10 * declets)) | trailing


def decimal_finite(fmt, sign, coef, exponent):
    """Canonical encoding of a finite value from its coefficient and biased exponent."""
    spec = DEC[fmt]
    record = decfmt.DecRecord(decfmt.FINITE, sign, coef, exponent - spec["bias"])
    return decfmt.encode(spec["model"], record)


def random_trailing(rng, declets, noncanonical_rate=0.1):
    field = 0
    for index in range(declets):
        if rng.random() < noncanonical_rate:
            declet = noncanonical_declet(rng)
        else:
            declet = rng.getrandbits(10)
        field |= declet << (10 * index)
    return field


def random_upper(rng, fmt, width):
    """Garbage above a narrow operand, which unpack must ignore."""
    return rng.getrandbits(128 - width) << width if width < 128 else 0


def decimal_directed(fmt, rng):
    spec = DEC[fmt]
    cont, declets, prec = spec["cont"], spec["declets"], spec["prec"]
    qmax_biased = 3 * (1 << cont) - 1
    cases = []

    # Zeros and extreme exponents
    for exponent in (0, 1, spec["bias"], qmax_biased):
        for sign in (0, 1):
            cases.append(decimal_finite(fmt, sign, 0, exponent))
            cases.append(decimal_finite(fmt, sign, 1, exponent))
            cases.append(decimal_finite(fmt, sign, 10**prec - 1, exponent))
            cases.append(decimal_finite(fmt, sign, 8 * 10 ** (prec - 1), exponent))

    # Subnormal boundary: biased exponent just below and at the leading zero count
    for digits in range(1, prec + 1):
        coef = 10 ** (digits - 1)
        lzc = prec - digits
        for exponent in (lzc - 1, lzc, lzc + 1):
            if exponent >= 0:
                cases.append(decimal_finite(fmt, 0, coef, exponent))

    # Every leading digit in both coefficient forms
    for msd in range(10):
        cases.append(decimal_finite(fmt, 0, msd * 10 ** (prec - 1) + 7, spec["bias"]))

    # Large-coefficient form with all nines, the largest coefficient DPD can hold
    all_nines = dpd.int_to_declets(10 ** (3 * declets) - 1, declets)
    cases.append(build_decimal(fmt, 0, 0b11001, 0, all_nines))

    # Non-canonical declets in every position, in both forms
    for index in range(declets):
        for top in (0b00101, 0b11010):
            trailing = noncanonical_declet(rng) << (10 * index)
            cases.append(build_decimal(fmt, 1, top, rng.getrandbits(cont), trailing))
    cases.append(build_decimal(fmt, 0, 0b11011, 0, int("1111101110" * declets, 2)))

    # Infinities with junk in the continuation and trailing fields
    for sign in (0, 1):
        cases.append(build_decimal(fmt, sign, 0b11110, 0, 0))
        cases.append(
            build_decimal(fmt, sign, 0b11110, (1 << cont) - 1, (1 << (10 * declets)) - 1)
        )

    # NaNs: quiet and signaling, empty, largest and non-canonical payloads
    max_payload = dpd.int_to_declets(10 ** (3 * declets) - 1, declets)
    for signaling in (0, 1):
        for sign in (0, 1):
            high = signaling << (cont - 1)
            cases.append(build_decimal(fmt, sign, 0b11111, high, 0))
            cases.append(build_decimal(fmt, sign, 0b11111, high, dpd.int_to_declets(123, declets)))
            cases.append(build_decimal(fmt, sign, 0b11111, high, max_payload))
            cases.append(
                build_decimal(fmt, sign, 0b11111, high | 1, noncanonical_declet(rng) << 0)
            )
    return cases


def binary_directed(fmt):
    spec = BIN[fmt]
    width, ebits, prec = spec["width"], spec["ebits"], spec["prec"]
    frac_bits = prec - 1
    emax = (1 << ebits) - 1
    frac_all = (1 << frac_bits) - 1
    cases = []

    def pack(sign, biased, frac):
        return (sign << (width - 1)) | (biased << frac_bits) | frac

    for sign in (0, 1):
        cases += [
            pack(sign, 0, 0),
            pack(sign, 0, 1),
            pack(sign, 0, frac_all),
            pack(sign, 1, 0),
            pack(sign, 1, frac_all),
            pack(sign, emax - 1, frac_all),
            pack(sign, emax >> 1, 0),
            pack(sign, emax, 0),
            pack(sign, emax, 1),
            pack(sign, emax, 1 << (frac_bits - 1)),
            pack(sign, emax, frac_all),
        ]

    # Every leading zero count of a subnormal
    for position in range(frac_bits):
        cases.append(pack(0, 0, 1 << position))
        cases.append(pack(1, 0, (1 << position) | 1))
    return cases


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class UnpackBench:
    def __init__(self, dut):
        self.dut = dut
        self.checked = 0

    async def start(self):
        self.dut.format_e1.value = FMT_D128
        self.dut.data_e1.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns", impl="gpi").start())
        self.dut.rst_n.value = 0
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def apply(self, fmt, data):
        await FallingEdge(self.dut.clk)
        self.dut.format_e1.value = fmt
        self.dut.data_e1.value = data
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.check(fmt, data)

    def check(self, fmt, data):
        dut = self.dut
        label = f"format {fmt} data {data:#034x}"
        for name in ("sign_e2", "class_e2", "coef_e2", "exp_e2", "lzc_e2", "nsig_e2", "nexp_e2"):
            assert getattr(dut, name).value.is_resolvable, f"{label}: {name} not resolvable"
        got_sign = int(dut.sign_e2.value)
        got_class = int(dut.class_e2.value)
        got_coef = int(dut.coef_e2.value)
        got_exp = int(dut.exp_e2.value)
        got_lzc = int(dut.lzc_e2.value)

        if fmt in DEC:
            exp = expect_decimal(fmt, data)
            want_coef = bcd(exp["coef"])
        else:
            exp = expect_binary(fmt, data)
            cross_check_binary(fmt, data, exp)
            want_coef = exp["coef"]

        assert got_sign == exp["sign"], f"{label}: sign {got_sign} != {exp['sign']}"
        assert got_class == exp["cls"], f"{label}: class {got_class} != {exp['cls']}"
        assert got_coef == want_coef, f"{label}: coef {got_coef:#x} != {want_coef:#x}"
        assert got_exp == exp["exp"], f"{label}: exp {got_exp} != {exp['exp']}"
        assert got_lzc == exp["lzc"], f"{label}: lzc {got_lzc} != {exp['lzc']}"
        if fmt in BIN:
            got_nsig = int(dut.nsig_e2.value)
            got_nexp = int(dut.nexp_e2.value)
            assert got_nsig == exp["nsig"], f"{label}: nsig {got_nsig:#x} != {exp['nsig']:#x}"
            assert got_nexp == exp["nexp"], f"{label}: nexp {got_nexp:#x} != {exp['nexp']:#x}"
        self.checked += 1


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """Control outputs are zero, and the class is zero, while reset is held."""
    dut.format_e1.value = FMT_B128
    dut.data_e1.value = (0x7FFF << 112) | 1
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.sign_e2.value) == 0
    assert int(dut.class_e2.value) == CL_ZERO
    assert int(dut.exp_e2.value) == 0
    assert int(dut.lzc_e2.value) == 0
    assert int(dut.nexp_e2.value) == 0


@cocotb.test()
async def test_known_encodings(dut):
    """Encodings of one, typed from the formats' definitions."""
    bench = UnpackBench(dut)
    await bench.start()
    anchors = [
        (FMT_D32, 0x22500001, CL_NORM, 1, 101),
        (FMT_D64, 0x2238000000000001, CL_NORM, 1, 398),
        (FMT_D128, 0x22080000000000000000000000000001, CL_NORM, 1, 6176),
        (FMT_D64, 0x77FCFF3FCFF3FCFF, CL_NORM, bcd(10**16 - 1), 767),
        (FMT_B64, 0x3FF0000000000000, CL_NORM, 1 << 52, 1023),
        (FMT_B128, 0x3FFF << 112, CL_NORM, 1 << 112, 16383),
    ]
    for fmt, data, cls, coef, exponent in anchors:
        await bench.apply(fmt, data)
        assert int(dut.class_e2.value) == cls
        assert int(dut.coef_e2.value) == coef
        assert int(dut.exp_e2.value) == exponent
    dut._log.info("%d known encodings checked", bench.checked)


@cocotb.test()
async def test_decimal_directed(dut):
    """Zeros, exponent limits, subnormal edges, both forms, non-canonical declets, specials."""
    bench = UnpackBench(dut)
    await bench.start()
    rng = seeded("test_decimal_directed", dut._log)
    for fmt in (FMT_D32, FMT_D64, FMT_D128):
        width = DEC[fmt]["width"]
        for data in decimal_directed(fmt, rng):
            await bench.apply(fmt, data)
            await bench.apply(fmt, data | random_upper(rng, fmt, width))
    dut._log.info("%d decimal directed operands checked", bench.checked)


@cocotb.test()
async def test_decimal_random(dut):
    """Random decimal64 and decimal128 operands, a few decimal32."""
    bench = UnpackBench(dut)
    await bench.start()
    rng = seeded("test_decimal_random", dut._log)
    plan = [(FMT_D128, 3000), (FMT_D64, 3000), (FMT_D32, 300)]
    for fmt, count in plan:
        spec = DEC[fmt]
        width, cont, declets = spec["width"], spec["cont"], spec["declets"]
        for _ in range(count):
            choice = rng.random()
            if choice < 0.5:
                data = rng.getrandbits(width)
            else:
                top = rng.getrandbits(5)
                data = build_decimal(
                    fmt,
                    rng.getrandbits(1),
                    top,
                    rng.getrandbits(cont),
                    random_trailing(rng, declets, noncanonical_rate=0.2),
                )
            await bench.apply(fmt, data | random_upper(rng, fmt, width))
    dut._log.info("%d decimal random operands checked", bench.checked)


@cocotb.test()
async def test_binary_directed(dut):
    """Zeros, subnormals of every leading-zero count, exponent limits, infinities, NaNs."""
    bench = UnpackBench(dut)
    await bench.start()
    rng = seeded("test_binary_directed", dut._log)
    for fmt in (FMT_B128, FMT_B64):
        width = BIN[fmt]["width"]
        for data in binary_directed(fmt):
            await bench.apply(fmt, data)
            await bench.apply(fmt, data | random_upper(rng, fmt, width))
    dut._log.info("%d binary directed operands checked", bench.checked)


@cocotb.test()
async def test_binary_random(dut):
    """Random binary128 and binary64 operands, weighted toward subnormals."""
    bench = UnpackBench(dut)
    await bench.start()
    rng = seeded("test_binary_random", dut._log)
    for fmt, count in ((FMT_B128, 3000), (FMT_B64, 1000)):
        spec = BIN[fmt]
        width, ebits, prec = spec["width"], spec["ebits"], spec["prec"]
        frac_bits = prec - 1
        for _ in range(count):
            choice = rng.random()
            if choice < 0.4:
                data = rng.getrandbits(width)
            else:
                biased = rng.choice((0, 0, 1, (1 << ebits) - 1, rng.getrandbits(ebits)))
                frac = rng.getrandbits(frac_bits) >> rng.randrange(frac_bits)
                data = (rng.getrandbits(1) << (width - 1)) | (biased << frac_bits) | frac
            await bench.apply(fmt, data | random_upper(rng, fmt, width))
    dut._log.info("%d binary random operands checked", bench.checked)


@cocotb.test()
async def test_back_to_back(dut):
    """Operands of different formats on consecutive cycles."""
    bench = UnpackBench(dut)
    await bench.start()
    rng = seeded("test_back_to_back", dut._log)
    formats = (FMT_D32, FMT_D64, FMT_D128, FMT_B64, FMT_B128)
    for _ in range(2000):
        fmt = rng.choice(formats)
        await bench.apply(fmt, rng.getrandbits(128))
    dut._log.info("%d mixed operands checked", bench.checked)
