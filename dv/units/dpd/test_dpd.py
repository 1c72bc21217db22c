# =============================================================================
# test_dpd.py : exhaustive declet decoder and encoder tests
# =============================================================================
import cocotb
from cocotb.triggers import Timer

from rdq_model import dpd

SETTLE_NS = 1
REPORT_LIMIT = 16


def _bcd(hundreds, tens, units):
    return (hundreds << 8) | (tens << 4) | units


def _resolved(signal):
    value = signal.value
    if not value.is_resolvable:
        return None
    return int(value)


def _summary(dut, name, mismatches, total):
    for stimulus, expected, seen in mismatches[:REPORT_LIMIT]:
        dut._log.error(f"{name}: in {stimulus:#05x} expected {expected:#05x} seen {seen}")
    assert not mismatches, f"{name}: {len(mismatches)} of {total} cases differ"


@cocotb.test()
async def decoder_all_declets(dut):
    """Every one of the 1024 declets, the 24 non-canonical ones included."""
    mismatches = []
    for declet in range(1024):
        dut.dec_declet.value = declet
        await Timer(SETTLE_NS, unit="ns")
        expected = _bcd(*dpd.decode_declet(declet))
        seen = _resolved(dut.dec_digits)
        if seen != expected:
            mismatches.append((declet, expected, "X" if seen is None else f"{seen:#05x}"))
    _summary(dut, "decoder", mismatches, 1024)


@cocotb.test()
async def encoder_all_values(dut):
    """Every value 000 to 999 gives its canonical declet."""
    mismatches = []
    for value in range(1000):
        digits = (value // 100, value // 10 % 10, value % 10)
        dut.enc_digits.value = _bcd(*digits)
        await Timer(SETTLE_NS, unit="ns")
        expected = dpd.encode_declet(*digits)
        seen = _resolved(dut.enc_declet)
        if seen != expected:
            mismatches.append((_bcd(*digits), expected, "X" if seen is None else f"{seen:#05x}"))
    _summary(dut, "encoder", mismatches, 1000)


@cocotb.test()
async def decode_encode_round_trip(dut):
    """Decoder output fed to the encoder gives the canonical declet."""
    mismatches = []
    for declet in range(1024):
        dut.dec_declet.value = declet
        await Timer(SETTLE_NS, unit="ns")
        digits = _resolved(dut.dec_digits)
        if digits is None:
            mismatches.append((declet, dpd.value_declet(dpd.declet_value(declet)), "X"))
            continue
        dut.enc_digits.value = digits
        await Timer(SETTLE_NS, unit="ns")
        expected = dpd.value_declet(dpd.declet_value(declet))
        seen = _resolved(dut.enc_declet)
        if seen != expected:
            mismatches.append((declet, expected, "X" if seen is None else f"{seen:#05x}"))
    _summary(dut, "round trip", mismatches, 1024)
