#!/usr/bin/env python3
# ============================================================================
# campaign.py : plan and summary of the fault campaign
# ============================================================================

import argparse
import json
import random
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

CLASSES = ("masked", "detected", "silent", "timing", "hang", "other", "not run")


# ----------------------------------------------------------------------------
# Flop table
# ----------------------------------------------------------------------------
def read_rules(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        if len(fields) < 4 or fields[0] not in ("covered", "uncovered"):
            sys.exit(f"{path}:{number}: expected class, unit, pattern and source")
        kind, unit, pattern = fields[:3]
        text = "".join(".*" if char == "*" else "." if char == "?" else re.escape(char)
                       for char in pattern)
        rules.append((kind, unit, re.compile(text), pattern, " ".join(fields[3:])))
    return rules


def read_flops(path):
    flops = []
    for line in Path(path).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        name, low, high, count = line.split()
        flops.append((name, int(low), int(high), int(count)))
    return flops


def classify(flops, rules):
    table = []
    for name, low, high, count in flops:
        match = next((rule for rule in rules if rule[2].fullmatch(name)), None)
        kind, unit = (match[0], match[1]) if match else ("unlisted", name.split(".")[0])
        table.append((kind, unit, name, low, high, count))
    return table


# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------
def draw(table, kind, total, rng):
    """Flips spread evenly over the units of one class, and within a unit
    over its flop bits."""
    by_unit = defaultdict(list)
    for row in table:
        if row[0] == kind:
            by_unit[row[1]].append(row)
    units = sorted(by_unit)
    flips = []
    for index in range(total):
        unit = units[index % len(units)]
        rows = by_unit[unit]
        weights = [row[5] for row in rows]
        _, _, name, low, high, _ = rng.choices(rows, weights)[0]
        flips.append({"kind": kind, "unit": unit, "flop": name,
                      "bit": rng.randint(0, high - low), "seed": rng.getrandbits(32)})
    return flips


def plan(args):
    rules = read_rules(args.covered)
    table = classify(read_flops(args.flops), rules)
    rng = random.Random(args.seed)
    flips = draw(table, "covered", args.covered_flips, rng)
    flips += draw(table, "uncovered", args.uncovered_flips, rng)
    rng.shuffle(flips)
    for number, flip in enumerate(flips):
        flip["id"] = number
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for job in range(args.jobs):
        (out / f"job{job}.json").write_text(json.dumps(flips[job::args.jobs], indent=0))
    bits = Counter()
    for kind, unit, _, _, _, count in table:
        bits[(kind, unit)] += count
    with open(out / "flops.txt", "w") as listing:
        for (kind, unit), count in sorted(bits.items()):
            listing.write(f"{kind:10} {unit:6} {count:6} bits\n")
    print(f"{len(flips)} flips in {args.jobs} jobs under {out}")
    for (kind, unit), count in sorted(bits.items()):
        if kind == "unlisted":
            print(f"unlisted: {unit} {count} flop bits, never flipped")


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def summary(args):
    planned = {}
    for path in sorted(Path(args.plan).glob("job*.json")):
        for flip in json.loads(path.read_text()):
            planned[flip["id"]] = flip
    if not planned:
        sys.exit(f"no plan in {args.plan}")
    verdicts = {}
    for path in sorted(Path(args.results).glob("run*/flips.jsonl")):
        for line in path.read_text().splitlines():
            record = json.loads(line)
            verdicts[record["id"]] = record
    counts = defaultdict(Counter)
    for number, flip in planned.items():
        record = verdicts.get(number)
        verdict = record["class"] if record else "not run"
        counts[(flip["kind"], flip["unit"])][verdict] += 1

    lines = [f"{'class':10} {'unit':6} {'flips':>6} " + " ".join(f"{name:>9}" for name in CLASSES)]
    totals = defaultdict(Counter)
    for key in sorted(counts):
        row = counts[key]
        totals[key[0]].update(row)
        lines.append(f"{key[0]:10} {key[1]:6} {sum(row.values()):6} "
                     + " ".join(f"{row[name]:9}" for name in CLASSES))
    for kind in sorted(totals):
        row = totals[kind]
        lines.append(f"{kind:10} {'all':6} {sum(row.values()):6} "
                     + " ".join(f"{row[name]:9}" for name in CLASSES))
    held = defaultdict(Counter)
    for number, record in verdicts.items():
        if "held" in record:
            held[planned[number]["unit"]][record["held"]] += 1
    if held:
        lines.append("")
        for unit in sorted(held):
            lines.append(f"{unit}: {held[unit][1]} of {sum(held[unit].values())} flips "
                         f"made while the flop held load or store data")
    for title, verdict, kind in (("silent corruption from covered flops", "silent", "covered"),
                                 ("other ends from covered flops", "other", "covered"),
                                 ("silent corruption from uncovered flops", "silent", "uncovered")):
        chosen = [verdicts[number] for number in sorted(verdicts)
                  if verdicts[number]["class"] == verdict and planned[number]["kind"] == kind]
        lines.append("")
        lines.append(f"{title}: {len(chosen)}")
        for record in chosen[:40]:
            lines.append(f"  flip {record['id']}: {record['flop']}[{record['bit']}] cycle "
                         f"{record.get('cycle')}: {record.get('first', '')[:160]}")
            if record.get("detail"):
                lines.append(f"    {record['detail'][:400]}")
            if record.get("note"):
                lines.append(f"    after timing note {record['note'][:150]}")
    text = "\n".join(lines) + "\n"
    Path(args.output).write_text(text)
    print(text, end="")
    missing = sum(row["not run"] for row in totals.values())
    status = 0
    for path in sorted(Path(args.results).glob("run*/exit_status")):
        code = path.read_text().strip()
        if code != "0":
            print(f"FAULTS {path.parent.name}: simulator exit code {code}, see "
                  f"{path.parent / 'sim.log'}")
            status = 1
    if missing:
        print(f"FAULTS {missing} planned flips have no result")
        status = 1
    if any(verdicts[number]["class"] == "silent" and planned[number]["kind"] == "covered"
           for number in verdicts):
        status = 1
    print(f"FAULTS summary in {args.output}")
    return status


# ----------------------------------------------------------------------------
# Replay
# ----------------------------------------------------------------------------
def pick(args):
    """Copy chosen flips of a plan into a new plan, to be run again alone.
    Flips are chosen by id, or by unit and outcome from earlier results."""
    planned = []
    for path in sorted(Path(args.plan).glob("job*.json")):
        planned += json.loads(path.read_text())
    if not planned:
        sys.exit(f"no plan in {args.plan}")
    chosen = {flip["id"]: flip for flip in planned}
    if args.ids:
        missing = [number for number in args.ids if number not in chosen]
        if missing:
            sys.exit(f"flips {missing} are not in {args.plan}")
        chosen = {number: chosen[number] for number in args.ids}
    if args.units:
        chosen = {number: flip for number, flip in chosen.items() if flip["unit"] in args.units}
    if args.kind:
        chosen = {number: flip for number, flip in chosen.items() if flip["kind"] == args.kind}
    if args.outcomes:
        if not args.results:
            sys.exit("--outcome needs --results")
        seen = {}
        for path in sorted(Path(args.results).glob("run*/flips.jsonl")):
            for line in path.read_text().splitlines():
                record = json.loads(line)
                seen[record["id"]] = record["class"]
        chosen = {number: flip for number, flip in chosen.items()
                  if seen.get(number) in args.outcomes}
    if not chosen:
        sys.exit("no flip chosen")
    flips = [chosen[number] for number in sorted(chosen)]
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for path in out.glob("job*.json"):
        path.unlink()
    jobs = min(args.jobs, len(flips))
    for job in range(jobs):
        (out / f"job{job}.json").write_text(json.dumps(flips[job::jobs], indent=0))
    print(f"{len(flips)} flips in {jobs} jobs under {out}")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    planner = commands.add_parser("plan")
    planner.add_argument("--flops", required=True)
    planner.add_argument("--covered", required=True)
    planner.add_argument("--covered-flips", type=int, default=2000)
    planner.add_argument("--uncovered-flips", type=int, default=500)
    planner.add_argument("--jobs", type=int, default=8)
    planner.add_argument("--seed", type=int, default=1)
    planner.add_argument("--out", required=True)
    picker = commands.add_parser("pick")
    picker.add_argument("--plan", required=True)
    picker.add_argument("--results")
    picker.add_argument("--ids", type=int, nargs="*")
    picker.add_argument("--unit", dest="units", action="append")
    picker.add_argument("--kind", choices=("covered", "uncovered"))
    picker.add_argument("--outcome", dest="outcomes", action="append")
    picker.add_argument("--jobs", type=int, default=1)
    picker.add_argument("--out", required=True)
    summarizer = commands.add_parser("summary")
    summarizer.add_argument("--plan", required=True)
    summarizer.add_argument("--results", required=True)
    summarizer.add_argument("--output", required=True)
    args = parser.parse_args()
    if args.command == "plan":
        plan(args)
        return 0
    if args.command == "pick":
        pick(args)
        return 0
    return summary(args)


if __name__ == "__main__":
    sys.exit(main())
