#!/usr/bin/env python3
# ============================================================================
# flops.py : list every flop of rdq_top by hierarchical name
# ============================================================================
"""Elaborate rdq_top with Yosys (read_slang, proc) and write one line per
flop register: its hierarchical name below rdq_top, its lowest and highest
bit and its number of flop bits."""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

FLOP_TYPES = ("$dff", "$adff", "$aldff", "$sdff", "$dffe", "$adffe", "$aldffe", "$sdffe",
              "$sdffce", "$dffsr", "$dffsre")
DRIVER = "$driver$"
SLICE = re.compile(r"(.*)\[(\d+):(\d+)\]")


def elaborate(top_list, include, top, json_path):
    script = (f"read_slang -I {include} -f {top_list} --top {top}; "
              f"proc; opt_clean; write_json {json_path}")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"yosys failed:\n{result.stdout[-2000:]}{result.stderr[-2000:]}")


def flop_bits(module):
    """Register bits keyed by hierarchical name. read_slang flattens the
    design and leaves every alias of a bit named (the register, the ports it
    reaches, the wires of the parents), but it names each flop cell after
    the register it drives, as $driver$NAME or $driver$NAME[HIGH:LOW]."""
    flops = defaultdict(set)
    for cell_name, cell in module["cells"].items():
        if cell["type"] not in FLOP_TYPES:
            if "ff" in cell["type"] or "latch" in cell["type"]:
                sys.exit(f"state cell {cell_name} of type {cell['type']} is not listed")
            continue
        if not cell_name.startswith(DRIVER):
            sys.exit(f"flop cell {cell_name} is not named after its register")
        name = cell_name[len(DRIVER):]
        low = 0
        piece = SLICE.fullmatch(name)
        if piece:
            name, low = piece.group(1), int(piece.group(3))
        net = module["netnames"].get(name)
        q_bits = cell["connections"]["Q"]
        if net is None:
            flops[name].update(range(low, low + len(q_bits)))
            continue
        offset = net.get("offset", 0)
        position = {bit: index + offset for index, bit in enumerate(net["bits"])}
        for bit in q_bits:
            flops[name].add(position[bit] if bit in position else low)
            low += 1
    return flops


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="rdq_top")
    parser.add_argument("--list", default="rtl/rdq_top.f")
    parser.add_argument("--include", default="rtl/include")
    parser.add_argument("--work", default="build/faults")
    parser.add_argument("-o", "--output", default="build/faults/flops.txt")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    json_path = work / "top.json"
    elaborate(args.list, args.include, args.top, json_path)
    modules = json.loads(json_path.read_text())["modules"]
    rows = sorted((name, min(bits), max(bits), len(bits))
                  for name, bits in flop_bits(modules[args.top]).items())
    with open(args.output, "w") as out:
        out.write(f"# flops of {args.top}, written by dv/faults/flops.py from {args.list}\n")
        out.write("# name low high bits\n")
        for name, low, high, count in rows:
            out.write(f"{name} {low} {high} {count}\n")
    print(f"{len(rows)} registers, {sum(row[3] for row in rows)} flop bits in {args.output}")


if __name__ == "__main__":
    main()
