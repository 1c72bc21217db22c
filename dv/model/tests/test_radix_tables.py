# =============================================================================
# test_radix_tables.py : model against MPFR on the conversion case tables
# =============================================================================
import pathlib

import pytest

from radix_reference import (ALL_RM, BINARIES, DECIMALS, RM_NAMES, TO_BINARY_OP,
                             TO_DECIMAL_OP, binary_class, decimal_mismatch, to_binary_reference,
                             to_decimal_reference)
from rdq_model.decfmt import FINITE, decode
from rdq_model.ops import execute

CASE_DIR = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
FORMATS = {fmt.name: fmt for fmt in BINARIES + DECIMALS}


def table_lines(file_name):
    path = CASE_DIR / file_name
    assert path.is_file(), f"{path.name} is missing from dv/tests/cases"
    lines = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        assert len(words) >= 4 and words[0] in FORMATS and words[1] in FORMATS, \
            f"{path.name}:{number}: cannot read {line!r}"
        lines.append((FORMATS[words[0]], FORMATS[words[1]], int(words[2], 16), number))
    assert lines, f"{path.name} holds no case"
    return lines


def check(source, target, rm, word):
    if target in DECIMALS:
        outcome = execute(TO_DECIMAL_OP[target], source.code, rm, word)
        assert binary_class(source, word) == "finite"
        expect = to_decimal_reference(target, word, source, rm)
        return decimal_mismatch(target, outcome.result, expect, outcome.flags)
    outcome = execute(TO_BINARY_OP[target], source.code, rm, word)
    record = decode(source.model, word)
    assert record.kind == FINITE and record.coefficient
    expected = to_binary_reference(target, record.sign, record.coefficient, record.exponent, rm)
    got = (outcome.result, outcome.flags)
    if got != expected:
        return f"got ({got[0]:#x}, {got[1]:#x}), expected ({expected[0]:#x}, {expected[1]:#x})"
    return None


@pytest.mark.parametrize("file_name", ["xcv_hard.txt", "xcv_exact.txt"])
def test_case_table(file_name):
    """Every line in every attribute and with both signs, as the table asks."""
    failures = []
    for source, target, word, number in table_lines(file_name):
        for signed in (word, word ^ (1 << (source.bits - 1))):
            for rm in ALL_RM:
                problem = check(source, target, rm, signed)
                if problem:
                    failures.append(f"{file_name}:{number} {source.name} {signed:#x} to "
                                    f"{target.name} {RM_NAMES[rm]}: {problem}")
    assert not failures, f"{len(failures)} differ\n" + "\n".join(failures[:10])
