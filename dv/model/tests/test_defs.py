# =============================================================================
# test_defs.py : model encodings against the RTL and C headers
# =============================================================================
import pathlib
import re

from rdq_model import binfmt, defs, ops

ROOT = pathlib.Path(__file__).resolve().parents[3]
VERILOG_HEADER = ROOT / "rtl" / "include" / "rdq_defs.vh"
C_HEADER = ROOT / "sw" / "rdq_regs.h"

GROUPS = ("OP_", "FMT_", "RM_", "FLAG_", "CAUSE_", "CR_", "CMP_", "CLS_",
          "MSIZE_", "LAT_", "II_")


def _number(text):
    text = text.strip().rstrip("uUlL").replace("_", "")
    sized = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    return int(text, 0)


def verilog_constants():
    pattern = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?RDQ_(\w+)\s*=\s*([^;]+);")
    return {name: _number(value)
            for name, value in pattern.findall(VERILOG_HEADER.read_text())}


def c_constants():
    pattern = re.compile(r"#define\s+RDQ_(\w+)\s+(?:UINT\d+_C\(\s*)?(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\)?\s*$",
                         re.MULTILINE)
    return {name: _number(value)
            for name, value in pattern.findall(C_HEADER.read_text())}


def model_constants():
    return {name: value for name, value in vars(defs).items()
            if name.isupper() and isinstance(value, int)}


def test_verilog_header_matches():
    verilog = verilog_constants()
    model = model_constants()
    assert len(verilog) > 100
    for name, value in verilog.items():
        if name.startswith(GROUPS):
            assert name in model, f"RDQ_{name} has no model constant"
            assert model[name] == value, name
    shared = set(verilog) & set(model)
    for name in shared:
        assert model[name] == verilog[name], name
    assert len(shared) > 90


C_GROUPS = ("OP_", "FMT_", "RM_", "FLAG_", "CAUSE_", "CMP_", "CLS_", "MSIZE_")


def test_c_header_matches():
    assert C_HEADER.exists(), "sw/rdq_regs.h is missing"
    header = c_constants()
    model = model_constants()
    for name in model:
        if name.startswith(C_GROUPS) and not name.endswith("_W"):
            assert name in header, f"RDQ_{name} missing from the C header"
            assert header[name] == model[name], name


def test_c_header_fields_and_masks():
    header = c_constants()
    for field in ("EN", "FL", "RM"):
        low = getattr(defs, f"CR_{field}_LO")
        high = getattr(defs, f"CR_{field}_HI")
        assert header[f"CR_{field}_SHIFT"] == low
        assert header[f"CR_{field}_MASK"] == ((1 << (high - low + 1)) - 1) << low
    for flag in ("NX", "UF", "OF", "DZ", "NV"):
        assert header[f"FLAG_{flag}_MASK"] == getattr(defs, flag)
    assert header["FLAG_ALL_MASK"] == 0x1F


def test_c_header_conversion_limits():
    header = c_constants()
    top = ops.execute(defs.OP_CVTFS, defs.FMT_B128, 0, binfmt.BIN128.default_nan)
    bottom = ops.execute(defs.OP_CVTFS, defs.FMT_B128, 0, 0xFFFF << 112)
    assert header["CVTFS_NAN_POS"] == top.host
    assert header["CVTFS_NEG"] == bottom.host
    top = ops.execute(defs.OP_CVTFU, defs.FMT_B128, 0, binfmt.BIN128.default_nan)
    bottom = ops.execute(defs.OP_CVTFU, defs.FMT_B128, 0, 0xFFFF << 112)
    assert header["CVTFU_NAN_POS"] == top.host
    assert header["CVTFU_NEG"] == bottom.host
