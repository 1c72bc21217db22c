#!/usr/bin/env python3
# ============================================================================
# sweep_summary.py : per-seed figures of the seed sweep
# ============================================================================

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

RUNNING    = re.compile(r"running (\S+)\.(test_\w+) \(\d+/\d+\)")
SEED       = re.compile(r"SEED test=(\S+) run=(\d+) from=(\S+)")
LATENCY    = re.compile(r"LATENCY class=(\S+) min=(\d+) max=(\d+) n=(\d+)")
SCOREBOARD = re.compile(r"SCOREBOARD seed=\S+ accepted=(\d+) reports=(\d+) discarded=(\d+) "
                        r"traps=(\d+) mismatches=(\d+) errors=(\d+) cycles=(\d+)")


# ----------------------------------------------------------------------------
# One run folder
# ----------------------------------------------------------------------------
def read_cases(path):
    """Return {test: failure message or None} from a cocotb results file."""
    tree = ElementTree.parse(path)
    cases = {}
    for case in tree.iter("testcase"):
        bad = case.find("failure")
        if bad is None:
            bad = case.find("error")
        message = None
        if bad is not None:
            message = (bad.get("message") or bad.text or "failed").strip().splitlines()[0]
        cases[case.get("name")] = message
    return cases


def split_log(text):
    """Log lines of each test, keyed by test name."""
    blocks = {}
    current = None
    for line in text.splitlines():
        match = RUNNING.search(line)
        if match:
            current = match.group(2)
            blocks[current] = []
        elif current is not None:
            blocks[current].append(line)
    return blocks


def read_run(folder, seed, problems):
    """Figures of one module run: a list of per-test records."""
    results = folder / "results.xml"
    log = folder / "sim.log"
    status = folder / "exit_status"
    where = f"seed {seed} {folder.name}"

    if status.exists() and status.read_text().strip() != "0":
        problems.append(f"{where}: simulator exit code {status.read_text().strip() or '(empty)'}")
    if not results.exists() or results.stat().st_size == 0:
        problems.append(f"{where}: results.xml is missing or empty")
        return []
    if not log.exists():
        problems.append(f"{where}: sim.log is missing")
        return []
    try:
        cases = read_cases(results)
    except ElementTree.ParseError as error:
        problems.append(f"{where}: results.xml cannot be read ({error})")
        return []
    if not cases:
        problems.append(f"{where}: results.xml holds no test")
        return []

    blocks = split_log(log.read_text(errors="replace"))
    records = []
    for test, failure in cases.items():
        lines = blocks.get(test)
        label = f"{where} {test}"
        if lines is None:
            problems.append(f"{label}: no log block")
            continue
        record = {"test": test, "failure": failure, "latency": {}, "board": None}

        seeds = [SEED.search(line) for line in lines]
        seeds = [match for match in seeds if match]
        if not seeds:
            problems.append(f"{label}: no SEED line")
        elif any(int(match.group(2)) != seed for match in seeds):
            problems.append(f"{label}: SEED line names run {seeds[0].group(2)}, expected {seed}")

        # A test that fails before its end carries the scoreboard line in
        # its assertion text only, so the last one in the block is used.
        boards = [SCOREBOARD.search(line) for line in lines]
        boards = [match for match in boards if match]
        if boards:
            record["board"] = [int(value) for value in boards[-1].groups()]
        else:
            problems.append(f"{label}: no SCOREBOARD line")

        for line in lines:
            match = LATENCY.search(line)
            if match:
                low, high, count = (int(value) for value in match.groups()[1:])
                record["latency"][match.group(1)] = (low, high, count)
            elif "LATENCY" in line and "class=" in line:
                problems.append(f"{label}: LATENCY line cannot be read: {line.strip()}")
        if failure is None and not record["latency"]:
            problems.append(f"{label}: passed without LATENCY lines")

        if failure is not None:
            problems.append(f"{label}: FAILED {failure}")
        records.append(record)
    return records


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
def merge(spread, latency):
    for label, (low, high, count) in latency.items():
        old = spread.get(label)
        if old is None:
            spread[label] = (low, high, count)
        else:
            spread[label] = (min(old[0], low), max(old[1], high), old[2] + count)


def spread_text(spread):
    return " ".join(f"{label}={low}" if low == high else f"{label}={low}..{high}"
                    for label, (low, high, _) in sorted(spread.items()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--seeds", nargs="+", type=int, required=True)
    parser.add_argument("--modules", nargs="+", required=True)
    args = parser.parse_args()

    problems = []
    total = {"operations": 0, "mismatches": 0, "errors": 0, "tests": 0, "failed": 0}
    overall = {}

    print(f"{'seed':>6} {'tests':>6} {'failed':>7} {'operations':>11} {'mismatches':>11} "
          f"{'errors':>7}  latency (cycles)")
    for seed in args.seeds:
        records = []
        for module in args.modules:
            records += read_run(args.build / f"seed{seed}" / module, seed, problems)
        operations = sum(record["board"][0] for record in records if record["board"])
        mismatches = sum(record["board"][4] for record in records if record["board"])
        errors = sum(record["board"][5] for record in records if record["board"])
        failed = sum(record["failure"] is not None for record in records)
        spread = {}
        for record in records:
            merge(spread, record["latency"])
        merge(overall, spread)
        print(f"{seed:>6} {len(records):>6} {failed:>7} {operations:>11} {mismatches:>11} "
              f"{errors:>7}  {spread_text(spread)}")
        total["operations"] += operations
        total["mismatches"] += mismatches
        total["errors"] += errors
        total["tests"] += len(records)
        total["failed"] += failed

    print()
    print(f"seeds={len(args.seeds)} tests={total['tests']} failed={total['failed']} "
          f"operations={total['operations']} mismatches={total['mismatches']} "
          f"errors={total['errors']}")
    print(f"{'class':<10} {'min':>5} {'max':>5} {'count':>9}")
    for label, (low, high, count) in sorted(overall.items()):
        print(f"{label:<10} {low:>5} {high:>5} {count:>9}")

    if problems:
        print()
        for problem in problems:
            print(f"PROBLEM  {problem}")
        print(f"{len(problems)} problem(s), so the sweep fails")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
