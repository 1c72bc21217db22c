#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults for the mutant table
# ============================================================================

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# ----------------------------------------------------------------------------
# Units, their files, their share of the faults and their catching test
# ----------------------------------------------------------------------------
# Shares follow the expected size of each unit's logic. The test is the one
# module that should catch a fault in that unit: the unit's own testbench
# where it has one, else the top-level module that drives it hardest.
UNITS = {
    "iss":  (("rdq_iss*.v",), 6, "top/test_top_ordering"),
    "rf":   (("rdq_rf*.v",), 2, "units/rf/test_rf_random"),
    "unp":  (("rdq_unp*.v",), 2, "units/unp/test_unp"),
    "aln":  (("rdq_aln*.v",), 3, "units/pipe/test_pipe"),
    "add":  (("rdq_add*.v", "rdq_pfx.v"), 3, "units/rnd/test_rnd"),
    "rnd":  (("rdq_rnd*.v",), 3, "units/rnd/test_rnd"),
    "pak":  (("rdq_pak*.v",), 2, "units/pipe/test_pipe"),
    "bmul": (("rdq_bmul*.v",), 3, "units/bmul/test_bmul_fma"),
    "dmul": (("rdq_dmul*.v",), 2, "units/dmul/test_dmul"),
    "ddiv": (("rdq_ddiv*.v",), 2, "units/ddiv/test_ddiv"),
    "bdiv": (("rdq_bdiv*.v", "rdq_div.v", "rdq_div_*.v"), 2, "units/bdiv/test_bdiv"),
    # Radix conversions, drawn after the first 30. The generated table is
    # left out, because its lines are constants that a generator writes.
    "xcv":  (("rdq_bmul_xcv*.v", "rdq_bmul_xsm.v", "rdq_bmul_xd2b.v", "rdq_bmul_xb2d.v"), 8,
             "units/xcv/test_xcv_random"),
    # Decimal FMA and square root, drawn after the radix conversions on the
    # lines that changed since release 1.1 (see SINCE)
    "dfma":  (("rdq_dmul*.v",), 4, "units/dmul/test_dmul"),
    "dsqrt": (("rdq_ddiv*.v",), 4, "units/ddiv/test_ddiv"),
    # Error detection, drawn after the decimal FMA and square root on the
    # lines that changed since release 1.2. Each unit takes the residue or
    # parity files and the changed lines of the units that feed them, and its
    # test is a fault module that injects into that logic.
    "iss_err":  (("rdq_iss*.v",), 2, "top/test_top_iss_errors"),
    "rf_err":   (("rdq_rf*.v",), 2, "units/rf/test_rf_fault"),
    "res":      (("rdq_res.v", "rdq_res_mul.v"), 1, "units/res/test_res"),
    "add_res":  (("rdq_add_res.v", "rdq_add.v", "rdq_add_e4.v"), 1, "units/add/test_add"),
    "bmul_res": (("rdq_bmul_res.v", "rdq_bmul_fres.v", "rdq_bmul_cres.v", "rdq_bmul.v",
                  "rdq_bmul_fma.v", "rdq_bmul_cvt.v"), 1, "units/bmul/test_bmul_res"),
    "xcv_res":  (("rdq_bmul_xres.v", "rdq_bmul_xcres.v", "rdq_bmul_xcv*.v", "rdq_bmul_xsm.v"), 1,
                 "units/xcv/test_xcv_res"),
    "dmul_res": (("rdq_dmul_res.v", "rdq_dmul.v", "rdq_dmul_fold.v"), 1, "units/dmul/test_dmul"),
    "div_res":  (("rdq_ddiv_res.v", "rdq_bdiv_res.v", "rdq_ddiv.v", "rdq_bdiv.v", "rdq_div.v"), 1,
                 "units/bdiv/test_div_fault"),
}

# Units drawn only on the lines added or changed since a commit, so that
# the faults land in new logic. A file that the commit lacks counts whole.
RELEASE_1_1 = "ba0b4b6"
RELEASE_1_2 = "dd44fbe"
SINCE = {"dfma": RELEASE_1_1, "dsqrt": RELEASE_1_1}
SINCE.update({unit: RELEASE_1_2 for unit in (
    "iss_err", "rf_err", "res", "add_res", "bmul_res", "xcv_res", "dmul_res", "div_res")})

# Files whose faults another module exercises better than the unit default
FILE_TESTS = {
    "rdq_iss_div.v":   "top/test_top_div",
    "rdq_iss_slot.v":  "top/test_top_mul",
    "rdq_iss_dec.v":   "top/test_top_ops",
    "rdq_bmul_arr.v":  "units/bmul/test_bmul_chain",
    "rdq_bmul_csa.v":  "units/bmul/test_bmul_chain",
    "rdq_bmul_cvt.v":  "units/bmul/test_bmul_cvt",
    "rdq_div_ec.v":    "units/bdiv/test_div_ec",
}

# Units whose share has an odd count give their extra fault to control logic
# when named here and to datapath logic otherwise, so that 15 of the first 30
# and 5 of the 10 error detection faults are control faults.
ODD_CONTROL_FIRST = ("aln", "rnd", "add_res", "bmul_res", "dmul_res")

CONTROL_WORDS = re.compile(
    r"(valid|ready|busy|full|empty|flush|pending|done|trap|commit|alloc|head|tail|"
    r"state|count|hold|fire|wen|stall|issue|ack|cancel|clear|reserve|hit|early|"
    r"discard|accept|start|iter|phase|slot|spec|special|sel)", re.IGNORECASE)

SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule\b|input\b|output\b|inout\b|localparam\b|parameter\b|"
    r"integer\b|genvar\b|function\b|endfunction\b|generate\b|endgenerate\b|begin\b|end\b|"
    r"else\s*begin\s*$|endcase\b|default\s*:\s*begin\s*$|\)\s*;|\.\w+\s*\()")

DECLARATION = re.compile(r"^\s*(wire|reg)\b[^=]*;\s*$")
NONBLOCKING = re.compile(r"^\s*[\w\[\]:+\-\.\s]+?\s<=\s")


# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------
def balanced_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = balanced_end(code, start)
    if end < 0:
        return None
    return code[:start] + "(!" + code[start:end + 1] + ")" + code[end + 1:]


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def swap_select(code):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", code)
    if not match or match.group(1).strip() == match.group(2).strip():
        return None
    if not (balanced(match.group(1)) and balanced(match.group(2))):
        return None
    return (code[:match.start()] + "? " + match.group(2).strip() + " : " +
            match.group(1).strip() + ";" + code[match.end():])


def flip_equality(code):
    match = re.search(r"==|!=", code)
    if not match:
        return None
    new = "!=" if match.group(0) == "==" else "=="
    return code[:match.start()] + new + code[match.end():]


def shift_relation(code):
    body = code
    offset = 0
    nonblocking = NONBLOCKING.match(code)
    if nonblocking:
        offset = nonblocking.end()
        body = code[offset:]
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", body)
    if not match:
        return None
    new = {"<=": "<", ">=": ">", "<": "<=", ">": ">="}[match.group(0)]
    start = offset + match.start()
    return code[:start] + new + code[start + len(match.group(0)):]


def swap_logic(code):
    match = re.search(r"&&|\|\||(?<=\s)[&|](?=\s)", code)
    if not match:
        return None
    new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
    return code[:match.start()] + new + code[match.end():]


def bump_constant(code):
    match = re.search(r"(\d+)'([bdh])([0-9a-fA-F_]+)", code)
    if match:
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
        limit = 1 << int(width)
        value = (value + 1) % limit if base != "b" or int(width) > 1 else 1 - value
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
    match = re.search(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", code)
    if not match:
        return None
    return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]


def drop_negation(code):
    match = re.search(r"(?<![!=<>])([!~])(?!=)", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def swap_arithmetic(code):
    match = re.search(r"(?<=\s)([+-])(?=\s)", code)
    if not match:
        return None
    new = "-" if match.group(1) == "+" else "+"
    return code[:match.start()] + new + code[match.end():]


OPERATORS = (
    ("invert-condition", invert_condition),
    ("swap-select", swap_select),
    ("flip-equality", flip_equality),
    ("shift-relation", shift_relation),
    ("swap-logic", swap_logic),
    ("bump-constant", bump_constant),
    ("drop-negation", drop_negation),
    ("swap-arithmetic", swap_arithmetic),
)


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def changed_lines(path, base):
    """Line numbers of path added or changed since the commit base."""
    result = subprocess.run(["git", "diff", "-U0", base, "--", str(path.relative_to(ROOT))],
                            cwd=ROOT, capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(path, base=None):
    rows = []
    keep = changed_lines(path, base) if base else None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if keep is not None and number not in keep:
            continue
        code, _ = split_comment(text)
        if not code.strip() or SKIP.match(code) or DECLARATION.match(code):
            continue
        if not re.search(r"[=?]|\bif\b|\bcase\b", code):
            continue
        faults = []
        for name, operator in OPERATORS:
            new = operator(code)
            if new is not None and new != code:
                faults.append((name, new.rstrip()))
        if faults:
            control = bool(re.search(r"\bif\b|\bcase\b", code) or CONTROL_WORDS.search(code))
            rows.append((path, number, text.strip(), faults, control))
    return rows


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def random_source(name):
    data = b""
    counter = 0
    while len(data) < 1 << 16:
        data += hashlib.sha256(f"{name}:{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(data)
    handle.close()
    return handle.name


def shuf(lines, count, name):
    if count <= 0 or not lines:
        return []
    source = random_source(name)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    Path(source).unlink()
    return result.stdout.splitlines()


def control_quota(unit, share):
    if share % 2 == 0:
        return share // 2
    return share // 2 + (1 if unit in ODD_CONTROL_FIRST else 0)


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text and not text.startswith("#"):
                rows.append(text.split("\t"))
    return rows


HEADER = """\
# ============================================================================
# mutants.tsv : deliberate test bugs for the mutant run
# ============================================================================
# Every row is a deliberate one-line fault (a test bug, never a design
# change). make mutants applies each one to a copy of the RTL and runs the
# named test module against that copy, which must fail. Rows were drawn by
# dv/mutants/draw.py (lines picked with shuf, the fault from its fixed list of
# operators) and are kept as drawn. A row is removed only when it does not
# build or its line is gone, and later draws only add rows (a unit whose row
# did not build gets one replacement of the same kind, drawn the same way).
# Columns: id, unit, kind, file, line, operator, old text, new text, test.
"""


def table_header():
    if not TABLE.exists():
        return ""
    return "".join(line for line in TABLE.read_text().splitlines(keepends=True)
                   if line.startswith("#"))


def removed_lines():
    """Lines of rows that left the table, as its header notes them
    (file.v:line), so that a replacement is never drawn on them again."""
    return {f"rtl/{name}:{line}"
            for name, line in re.findall(r"(rdq_\w+\.v):(\d+)", table_header())}


def next_row_id(rows):
    """One past the highest id in the rows and in the header's notes of
    removed rows, so that no id is used twice."""
    ids = [int(row[0][1:]) for row in rows] + \
        [int(number) for number in re.findall(r"\bM(\d+)\b", table_header())]
    return 1 + max(ids, default=0)


def replace_row(rows, unit, kind):
    """One more row of a kind for a unit whose row left the table because it
    did not build, drawn from lines that no row names yet."""
    patterns, _, test = UNITS[unit]
    files = sorted({path for pattern in patterns for path in (ROOT / "rtl").glob(pattern)})
    taken = {f"{row[3]}:{row[4]}" for row in rows} | removed_lines()
    pool = [row for path in files for row in candidates(path, SINCE.get(unit))]
    by_key = {f"{row[0].relative_to(ROOT)}:{row[1]}": row for row in pool}
    keys = sorted(key for key, row in by_key.items()
                  if key not in taken and row[4] == (kind == "control"))
    draws = sum(1 for row in rows if row[1] == unit)
    key = shuf(keys, 1, f"{unit}-{kind}-replacement-{draws}")[0]
    path, number, old, faults, _ = by_key[key]
    digest = hashlib.sha256(key.encode()).digest()[0]
    operator, new = faults[digest % len(faults)]
    next_id = next_row_id(rows)
    return [f"M{next_id:02d}", unit, kind, str(path.relative_to(ROOT)), str(number), operator,
            old, new.strip(), FILE_TESTS.get(path.name, test)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    parser.add_argument("--replace", choices=("control", "data"),
                        help="draw one more row of this kind for the one unit given")
    args = parser.parse_args()

    rows = read_table()
    if args.replace:
        if len(args.units) != 1:
            sys.exit("--replace takes exactly one unit")
        row = replace_row(rows, args.units[0], args.replace)
        with TABLE.open("a") as handle:
            handle.write("\t".join(row) + "\n")
        print(f"row {row[0]} added to {TABLE.relative_to(ROOT)}")
        return

    drawn = {row[1] for row in rows}
    again = sorted(set(args.units) & drawn)
    if again:
        sys.exit(f"already drawn: {' '.join(again)} (later draws only add units)")

    next_id = next_row_id(rows)
    added = []
    for unit in args.units:
        patterns, share, test = UNITS[unit]
        files = sorted({path for pattern in patterns for path in (ROOT / "rtl").glob(pattern)})
        if not files:
            sys.exit(f"{unit}: no RTL file matches {' '.join(patterns)}")
        pool = [row for path in files for row in candidates(path, SINCE.get(unit))]
        by_key = {f"{row[0].relative_to(ROOT)}:{row[1]}": row for row in pool}
        control = sorted(key for key, row in by_key.items() if row[4])
        data = sorted(key for key, row in by_key.items() if not row[4])
        want_control = min(control_quota(unit, share), len(control))
        want_data = min(share - want_control, len(data))
        want_control = min(share - want_data, len(control))
        picks = [(key, "control") for key in shuf(control, want_control, f"{unit}-control")]
        picks += [(key, "data") for key in shuf(data, want_data, f"{unit}-data")]
        for key, kind in picks:
            path, number, old, faults, _ = by_key[key]
            digest = hashlib.sha256(key.encode()).digest()[0]
            operator, new = faults[digest % len(faults)]
            added.append([f"M{next_id:02d}", unit, kind, str(path.relative_to(ROOT)),
                          str(number), operator, old, new.strip(),
                          FILE_TESTS.get(path.name, test)])
            next_id += 1

    # An existing table keeps its own header, which may note removed rows.
    header = HEADER
    if TABLE.exists():
        lines = TABLE.read_text().splitlines(keepends=True)
        header = "".join(line for line in lines if line.startswith("#"))
    with TABLE.open("w") as handle:
        handle.write(header)
        for row in rows + added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
