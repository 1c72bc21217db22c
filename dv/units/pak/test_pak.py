# =============================================================================
# test_pak.py : E8 pack unit tests
# =============================================================================
# Expected encodings come from the interchange encoders of rdq_model. Decimal
# round trips start and end at Python's decimal module, and binary results are
# checked against the exact value of the fields.

import decimal
from fractions import Fraction

import cocotb
from cocotb.triggers import Timer

from rdq_model import binfmt, decfmt, dpd
from rdq_model.seeding import seeded

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
FMT_D32, FMT_D64, FMT_D128, FMT_B64, FMT_B128 = 0, 1, 2, 3, 4
CL_ZERO, CL_SUB, CL_NORM, CL_INF, CL_QNAN, CL_SNAN = range(6)
OP_ADD, OP_CVTW, OP_CVTN, OP_QUANT = 0x00, 0x18, 0x19, 0x06

DEC = {
    FMT_D32: dict(width=32, declets=2, prec=7, bias=101, emax=96, model=decfmt.DEC32),
    FMT_D64: dict(width=64, declets=5, prec=16, bias=398, emax=384, model=decfmt.DEC64),
    FMT_D128: dict(width=128, declets=11, prec=34, bias=6176, emax=6144, model=decfmt.DEC128),
}

BIN = {
    FMT_B64: dict(width=64, ebits=11, prec=53, bias=1023, model=binfmt.BIN64),
    FMT_B128: dict(width=128, ebits=15, prec=113, bias=16383, model=binfmt.BIN128),
}

B128_QNAN = 0x7FFF8000000000000000000000000000
B64_QNAN = 0x7FF8000000000000


def bcd(value):
    field = 0
    for position, char in enumerate(reversed(str(value))):
        field |= int(char) << (4 * position)
    return field


def qmax_biased(fmt):
    spec = DEC[fmt]
    return spec["emax"] - spec["prec"] + 1 + spec["bias"]


# -----------------------------------------------------------------------------
# Expected encodings
# -----------------------------------------------------------------------------
def encode_decimal(fmt, sign, coef, exponent):
    spec = DEC[fmt]
    record = decfmt.DecRecord(decfmt.FINITE, sign, coef, exponent - spec["bias"])
    return decfmt.encode(spec["model"], record)


def encode_decimal_special(fmt, sign, infinite, payload=0):
    kind = decfmt.INF if infinite else decfmt.QNAN
    return decfmt.encode(DEC[fmt]["model"], decfmt.DecRecord(kind, sign, payload=payload))


def decode_decimal(fmt, bits):
    spec = DEC[fmt]
    assert bits >> spec["width"] == 0, "bits above the format are set"
    return decfmt.to_decimal(spec["model"], bits)


def payload_of(value):
    return int("".join(str(digit) for digit in value.as_tuple().digits) or "0")


def canonical_declets(bits, declets):
    return all(
        dpd.is_canonical((bits >> (10 * index)) & 0x3FF) for index in range(declets)
    )


# -----------------------------------------------------------------------------
# Driver
# -----------------------------------------------------------------------------
class PackBench:
    def __init__(self, dut):
        self.dut = dut
        self.checked = 0

    async def pack(self, fmt, cls, sign=0, coef=0, exponent=0, flags=0, opcode=OP_ADD):
        dut = self.dut
        dut.rnd_sign_e8.value = sign
        dut.rnd_class_e8.value = cls
        dut.rnd_coef_e8.value = coef
        dut.rnd_exp_e8.value = exponent
        dut.rnd_flags_e8.value = flags
        dut.iss_format_e8.value = fmt
        dut.iss_opcode_e8.value = opcode
        await Timer(1, unit="ns")
        assert dut.pak_data_e8.value.is_resolvable, "pak_data_e8 not resolvable"
        assert int(dut.pak_flags_e8.value) == flags, "flags not passed through"
        self.checked += 1
        return int(dut.pak_data_e8.value)

    async def expect(self, want, *args, **kwargs):
        got = await self.pack(*args, **kwargs)
        assert got == want, f"{args} {kwargs}: got {got:#034x}, want {want:#034x}"
        return got


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_known_encodings(dut):
    """Encodings of one and of the largest decimal64, typed from the formats."""
    bench = PackBench(dut)
    await bench.expect(0x22500001, FMT_D32, CL_NORM, coef=1, exponent=101)
    await bench.expect(0x2238000000000001, FMT_D64, CL_NORM, coef=1, exponent=398)
    await bench.expect(
        0x22080000000000000000000000000001, FMT_D128, CL_NORM, coef=1, exponent=6176
    )
    await bench.expect(
        0x77FCFF3FCFF3FCFF, FMT_D64, CL_NORM, coef=bcd(10**16 - 1), exponent=767
    )
    await bench.expect(0x3FF0000000000000, FMT_B64, CL_NORM, coef=1 << 52, exponent=1023)
    await bench.expect(0x3FFF << 112, FMT_B128, CL_NORM, coef=1 << 112, exponent=16383)


@cocotb.test()
async def test_decimal_round_trip(dut):
    """Random finite decimal values through pack and back to Python Decimal."""
    bench = PackBench(dut)
    rng = seeded("test_decimal_round_trip", dut._log)
    for fmt, count in ((FMT_D128, 3000), (FMT_D64, 3000), (FMT_D32, 300)):
        spec = DEC[fmt]
        prec = spec["prec"]
        for _ in range(count):
            digits = rng.randint(0, prec)
            coef = rng.randrange(10 ** (digits - 1), 10**digits) if digits else 0
            if rng.random() < 0.2:
                coef = rng.choice((0, 10**prec - 1, 8 * 10 ** (prec - 1), 9 * 10 ** (prec - 1)))
            exponent = rng.choice(
                (0, qmax_biased(fmt), spec["bias"], rng.randint(0, qmax_biased(fmt)))
            )
            sign = rng.getrandbits(1)
            value = decimal.Decimal(
                (sign, tuple(int(char) for char in str(coef)), exponent - spec["bias"])
            )
            flags = rng.getrandbits(5)
            cls = CL_NORM if coef else CL_ZERO
            got = await bench.expect(
                encode_decimal(fmt, sign, coef, exponent),
                fmt,
                cls,
                sign=sign,
                coef=bcd(coef),
                exponent=exponent,
                flags=flags,
            )
            back = decode_decimal(fmt, got)
            assert back.compare_total(value) == 0, f"{value} came back as {back}"
            assert canonical_declets(got, spec["declets"])
    dut._log.info("%d decimal values packed", bench.checked)


@cocotb.test()
async def test_decimal_specials(dut):
    """Infinities and NaNs are canonical whatever the other inputs hold."""
    bench = PackBench(dut)
    rng = seeded("test_decimal_specials", dut._log)
    for fmt in (FMT_D32, FMT_D64, FMT_D128):
        spec = DEC[fmt]
        prec = spec["prec"]
        for _ in range(200):
            sign = rng.getrandbits(1)
            junk_coef = bcd(rng.randrange(10**prec))
            junk_exp = rng.randint(0, qmax_biased(fmt))
            got = await bench.expect(
                encode_decimal_special(fmt, sign, infinite=True),
                fmt,
                CL_INF,
                sign=sign,
                coef=junk_coef,
                exponent=junk_exp,
            )
            assert decode_decimal(fmt, got).is_infinite()

            # The payload digit in position P-1 does not fit and is dropped
            payload = rng.choice((0, 1, 10 ** (prec - 1) - 1, rng.randrange(10 ** (prec - 1))))
            top_digit = rng.randrange(10)
            for cls in (CL_QNAN, CL_SNAN):
                got = await bench.expect(
                    encode_decimal_special(fmt, sign, infinite=False, payload=payload),
                    fmt,
                    cls,
                    sign=sign,
                    coef=bcd(top_digit * 10 ** (prec - 1) + payload),
                    exponent=junk_exp,
                )
                back = decode_decimal(fmt, got)
                assert back.is_qnan() and back.is_signed() == bool(sign)
                assert payload_of(back) == payload
                assert canonical_declets(got, spec["declets"])
    dut._log.info("%d decimal specials packed", bench.checked)


@cocotb.test()
async def test_binary(dut):
    """Binary128 and binary64 finite values, infinities and the canonical NaN."""
    bench = PackBench(dut)
    rng = seeded("test_binary", dut._log)
    for fmt, count in ((FMT_B128, 3000), (FMT_B64, 1000)):
        spec = BIN[fmt]
        width, ebits, prec = spec["width"], spec["ebits"], spec["prec"]
        frac_bits = prec - 1
        emax = (1 << ebits) - 1
        qnan = B128_QNAN if fmt == FMT_B128 else B64_QNAN
        for _ in range(count):
            sign = rng.getrandbits(1)
            biased = rng.choice((0, 1, emax - 1, rng.randint(0, emax - 1)))
            hidden = 0 if biased == 0 else 1
            frac = rng.getrandbits(frac_bits) >> rng.randrange(frac_bits)
            cls = CL_NORM if (biased or frac) else CL_ZERO
            want = (sign << (width - 1)) | (biased << frac_bits) | frac
            got = await bench.expect(
                want,
                fmt,
                cls,
                sign=sign,
                coef=(hidden << frac_bits) | frac,
                exponent=biased,
                flags=rng.getrandbits(5),
            )
            scale = max(biased, 1) - spec["bias"] - frac_bits
            value = ((hidden << frac_bits) | frac) * Fraction(2) ** scale
            assert binfmt.to_fraction(spec["model"], got) == (-value if sign else value)

            junk = rng.getrandbits(prec)
            await bench.expect(
                (sign << (width - 1)) | (emax << frac_bits),
                fmt,
                CL_INF,
                sign=sign,
                coef=junk,
                exponent=emax,
            )
            for cls in (CL_QNAN, CL_SNAN):
                await bench.expect(qnan, fmt, cls, sign=sign, coef=junk, exponent=emax)
    dut._log.info("%d binary results packed", bench.checked)


@cocotb.test()
async def test_conversion_formats(dut):
    """Widening and narrowing conversions pack in the destination format."""
    bench = PackBench(dut)
    rng = seeded("test_conversion_formats", dut._log)
    steps = [
        (OP_CVTW, FMT_D32, FMT_D64),
        (OP_CVTW, FMT_D64, FMT_D128),
        (OP_CVTW, FMT_B64, FMT_B128),
        (OP_CVTN, FMT_D64, FMT_D32),
        (OP_CVTN, FMT_D128, FMT_D64),
        (OP_CVTN, FMT_B128, FMT_B64),
        (OP_QUANT, FMT_D64, FMT_D64),
        (OP_ADD, FMT_D32, FMT_D32),
        (OP_ADD, FMT_B64, FMT_B64),
    ]
    for opcode, source, dest in steps:
        for _ in range(100):
            sign = rng.getrandbits(1)
            if dest in DEC:
                prec = DEC[dest]["prec"]
                coef = rng.randrange(10**prec)
                exponent = rng.randint(0, qmax_biased(dest))
                want = encode_decimal(dest, sign, coef, exponent)
                coef_field = bcd(coef)
            else:
                spec = BIN[dest]
                frac_bits = spec["prec"] - 1
                exponent = rng.randint(1, (1 << spec["ebits"]) - 2)
                frac = rng.getrandbits(frac_bits)
                want = (sign << (spec["width"] - 1)) | (exponent << frac_bits) | frac
                coef_field = (1 << frac_bits) | frac
            await bench.expect(
                want,
                source,
                CL_NORM,
                sign=sign,
                coef=coef_field,
                exponent=exponent,
                opcode=opcode,
            )
    dut._log.info("%d conversion results packed", bench.checked)


@cocotb.test()
async def test_narrow_upper_clear(dut):
    """Narrow results leave bits above their width zero for every class."""
    bench = PackBench(dut)
    rng = seeded("test_narrow_upper_clear", dut._log)
    for fmt, width in ((FMT_D32, 32), (FMT_D64, 64), (FMT_B64, 64)):
        for cls in (CL_ZERO, CL_NORM, CL_INF, CL_QNAN, CL_SNAN):
            for _ in range(20):
                got = await bench.pack(
                    fmt,
                    cls,
                    sign=1,
                    coef=rng.getrandbits(136),
                    exponent=rng.getrandbits(16),
                    flags=rng.getrandbits(5),
                )
                assert got >> width == 0, f"format {fmt} class {cls}: {got:#034x}"
    dut._log.info("%d narrow results checked", bench.checked)
