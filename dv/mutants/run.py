#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
COPIED = ("rtl", "dv", "tools", "sw", "Makefile")
MAX_WAIVERS = 2

# A run that ends on the wall-clock limit is no kill.
TIMEOUT_CODES = {"124", "137"}


# ----------------------------------------------------------------------------
# Table and waivers
# ----------------------------------------------------------------------------
def read_table(table):
    rows = []
    for number, text in enumerate(table.read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 9:
            sys.exit(f"{table}:{number}: expected 9 columns, found {len(fields)}")
        rows.append(dict(zip(("id", "unit", "kind", "file", "line", "operator", "old", "new",
                              "test"), fields)))
    return rows


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for text in WAIVERS.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                fields = text.split(None, 1)
                if len(fields) < 2:
                    sys.exit(f"{WAIVERS}: '{text}' has no reason")
                waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{WAIVERS}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


# ----------------------------------------------------------------------------
# Test of a row
# ----------------------------------------------------------------------------
# The test column names a module (top/MODULE or units/UNIT/MODULE), and can
# name one cocotb test of it after a colon (top/MODULE:TEST).
def split_test(text):
    module, _, test = text.partition(":")
    kind, _, name = module.partition("/")
    return kind, name, test


def module_of(text):
    return split_test(text)[1].split("/")[-1]


# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name,
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, target / name)


def apply(tree, row):
    path = tree / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it. The row follows its text when that
        # text is on exactly one line of the file.
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return f"{row['file']}:{number} no longer reads '{row['old']}'"
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def unit_sources(tree, unit_dir):
    """The unit's UNIT_TOP and UNIT_SRCS as the Makefile expands them."""
    script = (f"print-unit-sources: ; @echo $({unit_dir}_TOP) $({unit_dir}_SRCS)")
    result = subprocess.run(["make", "-s", "--no-print-directory", "--eval", script,
                             "print-unit-sources"], cwd=tree, capture_output=True, text=True)
    words = result.stdout.split()
    if result.returncode != 0 or len(words) < 2:
        return None, None
    return words[0], words[1:]


def builds(tree, row, log):
    kind, name, _ = split_test(row["test"])
    keywords = ["--map-keyword-version", f"1364-2005+{tree}/rtl/*.v,{tree}/rtl/include/*.vh"]
    if kind == "top":
        command = ["slang", "--top", "rdq_top", "-Irtl/include", "-f", "rtl/rdq_top.f"]
    else:
        top, files = unit_sources(tree, name.split("/")[0])
        if top is None:
            log.write(f"cannot read the sources of {row['test']}\n")
            return False
        command = ["slang", "--top", top, "-Irtl/include"] + files
    command += ["-f", "rtl/lint/slang.f"] + keywords
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log.write(result.stdout + result.stderr)
    return result.returncode == 0


def run_one(row, work, python, timeout):
    tree = work / row["id"]
    log_path = work / f"{row['id']}.log"
    with log_path.open("w") as log:
        copy_tree(tree)
        problem = apply(tree, row)
        if problem:
            log.write(problem + "\n")
            return "line gone", problem
        if not builds(tree, row, log):
            return "does not build", f"see {log_path.relative_to(ROOT)}"

        kind, name, test = split_test(row["test"])
        results = f"build/{kind}/{name.split('/')[-1]}/results.xml" if kind == "top" else \
            f"build/units/{name}/results.xml"
        # One failed test kills the mutant, so the module stops there. A row
        # that names a test runs that test alone.
        make = ["make", "--no-print-directory", "BUILD=build", f"PYTHON={python}",
                f"SIM_TIMEOUT={timeout}", results]
        environment = dict(os.environ, COCOTB_MAX_FAILURES="1")
        environment.pop("COCOTB_TEST_FILTER", None)
        if test:
            environment["COCOTB_TEST_FILTER"] = rf"\.{test}$"
        subprocess.run(make, cwd=tree, stdout=log, stderr=subprocess.STDOUT, env=environment)
        status_file = tree / Path(results).parent / "exit_status"
        status = status_file.read_text().strip() if status_file.exists() else ""
        if status in TIMEOUT_CODES:
            return "timed out", "wall-clock limit, no kill"
        if not (tree / results).is_file():
            return "no result", f"{results} was not written, see {log_path.relative_to(ROOT)}"
        check = subprocess.run([python, "dv/check_results.py", results], cwd=tree,
                               capture_output=True, text=True)
        log.write(check.stdout + check.stderr)
        lines = check.stdout.strip().splitlines()
        verdict = lines[-1] if lines else ""
        failures = [line.split()[1] for line in lines if line.startswith("FAIL ")]
        known = [line.split()[2] for line in lines if line.startswith("KNOWN FAILURE ")]
        ran = ran_tests(tree / results)
    shutil.rmtree(tree)
    # A filter that matches no test of the module is no kill.
    if test and not any(name.endswith(f".{test}") for name in ran):
        return "test not run", f"{test} is not in {results}"
    if check.returncode != 0:
        # The tests after the first failure are recorded as failed without
        # running, so only the first one is named.
        if failures and test:
            return "killed", f"{failures[0]} failed"
        return "killed", f"{failures[0]} failed, the module stopped there" if failures else verdict
    # A failure listed in dv/known_failures.txt passes the results check, so
    # it is no kill, and it is named apart from a survivor because the test
    # may pass on the clean tree.
    if known:
        return "known failure", f"{known[0]} failed and is listed as a known failure, no kill"
    return "survived", verdict


def ran_tests(results):
    try:
        tree = ElementTree.parse(results)
    except ElementTree.ParseError:
        return []
    return [f"{case.get('classname', '')}.{case.get('name', '')}"
            for case in tree.iter("testcase")]


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------
# make runs each row as a job of its own and reads the verdicts afterwards,
# so the rows share the job slots of the whole build.
def selected_rows(args):
    table = read_table(args.table)
    rows = [row for row in table if row["unit"] in args.units]
    missing = sorted(set(args.units) - {row["unit"] for row in table})
    if missing:
        sys.exit(f"no mutant drawn for: {' '.join(missing)}")
    return rows


def list_rows(args):
    """Rows whose test module is named in --first come ahead, in its order."""
    rank = {name: index for index, name in enumerate(args.first)}
    rows = selected_rows(args)
    rows.sort(key=lambda row: rank.get(module_of(row["test"]), len(rank)))
    for row in rows:
        print(row["id"])
    return 0


def run_row(args):
    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"{args.table} has {len(rows)} rows named {args.id}")
    args.work.mkdir(parents=True, exist_ok=True)
    verdict_file = args.work / f"{args.id}.verdict"
    verdict_file.unlink(missing_ok=True)
    verdict, detail = run_one(rows[0], args.work, args.python, args.timeout)
    verdict_file.write_text(f"{verdict}\t{detail}\n")
    return 0


def known_failures():
    path = ROOT / "dv" / "known_failures.txt"
    if not path.exists():
        return set()
    return {text.split()[0] for text in path.read_text().splitlines()
            if text.strip() and not text.startswith("#")}


def candidates(row, times):
    """Tests that may kill a row, cheapest first by the times of a clean run.

    A top row takes every top-level test. A unit row takes the tests of its
    own module and of every unit bench whose sources hold the mutated file.
    A test listed in dv/known_failures.txt is left out, because its failure
    passes the results check.
    """
    known = known_failures()
    kind, name, _ = split_test(row["test"])
    folders = [times / "top"] if kind == "top" else \
        [times / "units" / unit for unit in sorted(os.listdir(times / "units"))
         if unit == name.split("/")[0] or row["file"] in " ".join(
             unit_sources(ROOT, unit)[1] or [])]
    found = []
    for folder in folders:
        for results in sorted(folder.glob("*/results.xml")):
            tree = ElementTree.parse(results)
            for case in tree.iter("testcase"):
                module = results.parent.name
                if f"{module}.{case.get('name')}" in known:
                    continue
                if case.find("failure") is None and case.find("error") is None:
                    label = f"top/{module}" if kind == "top" else \
                        f"units/{folder.name}/{module}"
                    found.append((float(case.get("time", 0)),
                                  f"{label}:{case.get('name')}"))
    return sorted(found)


def pick(args):
    """Run the row with one test at a time, cheapest first, to the first kill."""
    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"{args.table} has {len(rows)} rows named {args.id}")
    work = args.work / "pick" / args.id
    work.mkdir(parents=True, exist_ok=True)
    for seconds, test in candidates(rows[0], args.times)[:args.limit]:
        row = dict(rows[0], test=test)
        verdict, detail = run_one(row, work, args.python, args.timeout)
        print(f"{args.id}\t{test}\t{seconds:.1f}\t{verdict}\t{detail}", flush=True)
        if verdict == "killed":
            return 0
    return 1


def summary(args):
    rows = selected_rows(args)
    waivers = read_waivers()
    counts = {}
    failed = False
    for row in rows:
        verdict_file = args.work / f"{row['id']}.verdict"
        if verdict_file.exists():
            verdict, detail = verdict_file.read_text().rstrip("\n").split("\t", 1)
        else:
            verdict, detail = "not run", f"no verdict in {verdict_file}"
        if verdict == "survived" and row["id"] in waivers:
            verdict, detail = "waived", waivers[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        failed |= verdict not in ("killed", "waived")
        print(f"{row['id']}  {row['unit']:8} {row['kind']:8} {verdict:15} "
              f"{row['file']}:{row['line']}  {row['test']}  {detail}")

    text = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"MUTANTS {counts.get('killed', 0)} killed of {len(rows)} ({text})")
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    list_command = commands.add_parser("list", help="ids of the rows of the units")
    list_command.add_argument("--units", nargs="+", required=True)
    list_command.add_argument("--first", nargs="*", default=[])

    run_command = commands.add_parser("run", help="apply one row and write its verdict")
    run_command.add_argument("id")
    run_command.add_argument("--timeout", type=int, default=300)
    run_command.add_argument("--python", default=sys.executable)

    pick_command = commands.add_parser("pick", help="cheapest single test that kills a row")
    pick_command.add_argument("id")
    pick_command.add_argument("--times", type=Path, required=True,
                              help="build folder of a clean run with results.xml per module")
    pick_command.add_argument("--limit", type=int, default=40)
    pick_command.add_argument("--timeout", type=int, default=600)
    pick_command.add_argument("--python", default=sys.executable)

    summary_command = commands.add_parser("summary", help="table of the verdicts")
    summary_command.add_argument("--units", nargs="+", required=True)

    args = parser.parse_args()
    command = {"list": list_rows, "run": run_row, "pick": pick,
               "summary": summary}[args.command]
    return command(args)


if __name__ == "__main__":
    sys.exit(main())
