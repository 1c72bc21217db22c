#!/usr/bin/env python3
# ============================================================================
# check_results.py : verdict over cocotb and pytest results
# ============================================================================

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


# ----------------------------------------------------------------------------
# Known failures
# ----------------------------------------------------------------------------
def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: an entry needs a test name and a reason")
        known[fields[0]] = fields[1]
    return known


def match_known(name, known):
    for key, reason in known.items():
        if name == key or name.endswith("." + key):
            return key, reason
    return None, None


# ----------------------------------------------------------------------------
# Results files
# ----------------------------------------------------------------------------
def read_results(path):
    """Return (cases, problem): cases as (name, failed, skipped, message)."""
    run = path.parent.name
    problems = []

    status_file = path.parent / "exit_status"
    if status_file.exists():
        status = status_file.read_text().strip()
        if status != "0":
            problems.append(f"run ended with exit code {status or '(empty)'}")

    cases = []
    if not path.exists():
        problems.append(f"{path} is missing")
    elif path.stat().st_size == 0:
        problems.append(f"{path} is empty")
    else:
        try:
            tree = ElementTree.parse(path)
        except ElementTree.ParseError as error:
            problems.append(f"{path} cannot be read ({error})")
            tree = None
        if tree is not None:
            for case in tree.iter("testcase"):
                name = f"{case.get('classname', '')}.{case.get('name', '')}"
                bad = case.find("failure")
                if bad is None:
                    bad = case.find("error")
                skipped = case.find("skipped") is not None
                message = ""
                if bad is not None:
                    message = (bad.get("message") or bad.text or "").strip()
                    message = message.splitlines()[0] if message else ""
                cases.append((name, bad is not None, skipped, message))
            if not cases:
                problems.append(f"{path} holds no test")

    if problems:
        cases.append((f"{run}.run", True, False, "; ".join(problems)))
    return cases


# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", nargs="*", type=Path)
    parser.add_argument("--known", type=Path, default=Path("dv/known_failures.txt"))
    args = parser.parse_args()

    known = read_known(args.known)
    passed = failed = skipped = expected = 0

    for path in args.results:
        for name, bad, skip, message in read_results(path):
            key, reason = match_known(name, known)
            if skip:
                skipped += 1
            elif bad and key:
                expected += 1
                print(f"KNOWN FAILURE  {name}  ({reason})")
            elif bad:
                failed += 1
                print(f"FAIL  {name}  {message}")
            else:
                passed += 1
                if key:
                    print(f"NOW PASSING  {name}  (listed as {key} in {args.known})")

    if expected:
        plural = "s" if expected != 1 else ""
        print(f"{expected} known failure{plural}, listed in {args.known}")
    if passed + failed + expected == 0:
        print("no test ran")
        failed_run = True
    else:
        failed_run = failed > 0

    closing = f"{passed} passed, {failed} failed"
    if skipped:
        closing += f", {skipped} skipped"
    print(closing)
    return 1 if failed_run else 0


if __name__ == "__main__":
    sys.exit(main())
