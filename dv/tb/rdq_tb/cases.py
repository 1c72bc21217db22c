# ============================================================================
# cases.py : reader of the radix conversion case tables
# ============================================================================

import re
from dataclasses import dataclass, field
from pathlib import Path

from .encodings import FMT, FORMATS, RADIX_CONVERSIONS

CASE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases"
BOUND = re.compile(r"2\^-([0-9.]+)")
OPCODE_OF = {destination: opcode for opcode, destination in RADIX_CONVERSIONS.items()}


@dataclass
class TableCase:
    fmt:     int
    opcode:  int
    source:  int
    tag:     str
    fields:  dict = field(default_factory=dict)
    line:    int = 0

    @property
    def exact(self):
        return self.tag == "exact"

    @property
    def bound_bits(self):
        """Distance to the nearest rounding boundary as 2^-bits, 0 when the
        line gives none."""
        match = BOUND.fullmatch(self.fields.get("bound", ""))
        return float(match.group(1)) if match else 0.0

    @property
    def name(self):
        details = " ".join(f"{key}={value}" for key, value in self.fields.items())
        return f"{self.tag} {details}".strip()


def read_cases(file_name, directory=CASE_DIR):
    """Cases of one table, one a line as <source format> <destination
    format> <source hex> <tag> followed by key=value notes. A line that
    cannot be read is an error, so a changed table cannot be skipped."""
    path = Path(directory) / file_name
    cases = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split()
        where = f"{path.name}:{number}"
        if len(words) < 4:
            raise ValueError(f"{where}: expected source, destination, hex and tag: {line!r}")
        source_name, destination_name, word, tag = words[:4]
        if source_name not in FORMATS or destination_name not in FORMATS:
            raise ValueError(f"{where}: unknown format in {line!r}")
        fmt, destination = FORMATS[source_name], FORMATS[destination_name]
        if destination not in OPCODE_OF:
            raise ValueError(f"{where}: {destination_name} is no conversion destination")
        notes = {}
        for note in words[4:]:
            key, equals, value = note.partition("=")
            if not equals:
                raise ValueError(f"{where}: note {note!r} is not key=value")
            notes[key] = value
        cases.append(TableCase(fmt, OPCODE_OF[destination], int(word, 16), tag, notes, number))
    if not cases:
        raise ValueError(f"{path} holds no case")
    return cases


def closest_cases(cases, per_pair):
    """The per_pair cases of each pair with the smallest distance bound,
    in-range ones first."""
    chosen = []
    pairs = sorted({(case.opcode, case.fmt) for case in cases})
    for pair in pairs:
        group = [case for case in cases if (case.opcode, case.fmt) == pair]
        group.sort(key=lambda case: (case.tag != "hard", -case.bound_bits, case.line))
        chosen += group[:per_pair]
    return chosen


def sign_bit(fmt):
    return {FMT.D32: 31, FMT.D64: 63, FMT.B64: 63}.get(fmt, 127)
