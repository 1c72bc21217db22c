# =============================================================================
# test_res.py : residue generators at full width against exact residues
# =============================================================================
import cocotb
from cocotb.triggers import Timer

from rdq_model.seeding import seeded

SETTLE_NS = 1
REPORT_LIMIT = 16
WIDTHS = (18, 24, 64, 67, 80, 95, 102, 113, 115, 116, 118, 126, 136, 140, 144, 147, 148,
          152, 256, 342)
RANDOM_VALUES = 400


def field_value(value, width, signed, decimal):
    """The number a field stands for: binary, or 4-bit digits weighted by
    powers of ten, less one field modulus when a signed field has its top
    bit set."""
    value &= (1 << width) - 1
    groups = (width + 3) // 4
    if decimal:
        number = sum(((value >> (4 * group)) & 0xF) * 10 ** group for group in range(groups))
        modulus = 10 ** groups
    else:
        number = value
        modulus = 1 << width
    if signed and value >> (width - 1) & 1:
        number -= modulus
    return number


def _resolved(signal):
    value = signal.value
    if not value.is_resolvable:
        return None
    return int(value)


def _stimuli(rng):
    full = (1 << 416) - 1
    nines = int("9" * 104, 16)
    yield 0
    yield full
    yield nines
    yield int("8" * 104, 16)
    for width in WIDTHS:
        yield 1 << (width - 1)
        yield (1 << width) - 1
        yield nines & ((1 << width) - 1)
    for _ in range(RANDOM_VALUES):
        kind = rng.randrange(3)
        if kind == 0:
            yield rng.getrandbits(416)
        elif kind == 1:
            yield int("".join(rng.choice("0123456789") for _ in range(104)), 16)
        else:
            yield int("".join(rng.choice("89ABCDEF") for _ in range(104)), 16)


def _summary(dut, name, mismatches, total):
    for text in mismatches[:REPORT_LIMIT]:
        dut._log.error(f"{name}: {text}")
    assert not mismatches, f"{name}: {len(mismatches)} of {total} cases differ"
    dut._log.info(f"{name}: {total} cases match")


@cocotb.test()
async def residues_at_design_widths(dut):
    """Every design width, unsigned and signed, in both radixes, on edge and
    random fields, non-decimal digits included."""
    rng = seeded("res/values", dut._log)
    mismatches = []
    total = 0
    for value in _stimuli(rng):
        for decimal in (0, 1):
            dut.res_dec.value = decimal
            dut.res_value.value = value
            await Timer(SETTLE_NS, unit="ns")
            outputs = _resolved(dut.res_out)
            thirds = _resolved(dut.res_mod3)
            for slot in range(2 * len(WIDTHS)):
                width, signed = WIDTHS[slot // 2], slot % 2
                number = field_value(value, width, signed, decimal)
                expected = number % (9 if decimal else 15)
                expected3 = number % 3
                seen = None if outputs is None else outputs >> (4 * slot) & 0xF
                seen3 = None if thirds is None else thirds >> (2 * slot) & 0x3
                total += 1
                if (seen, seen3) != (expected, expected3):
                    mismatches.append(f"width {width} signed {signed} dec {decimal} value "
                                      f"{value & ((1 << width) - 1):#x}: expected "
                                      f"{expected}/{expected3}, seen {seen}/{seen3}")
    _summary(dut, "residues", mismatches, total)


@cocotb.test()
async def residue_products(dut):
    """All 256 input pairs in both radixes."""
    mismatches = []
    for decimal in (0, 1):
        dut.res_dec.value = decimal
        for a in range(16):
            for b in range(16):
                dut.mul_a.value = a
                dut.mul_b.value = b
                await Timer(SETTLE_NS, unit="ns")
                expected = a * b % (9 if decimal else 15)
                seen = _resolved(dut.mul_out)
                if seen != expected:
                    mismatches.append(f"dec {decimal} {a} x {b}: expected {expected}, seen {seen}")
    _summary(dut, "products", mismatches, 512)
