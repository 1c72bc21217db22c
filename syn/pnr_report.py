#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : one line per placed and routed unit
# ============================================================================
"""Print the figures of each layout run and fail on any miss.

A run passes when it finished, every net is routed, the router left no
violation, every clock has the period of the specification and no setup or
hold slack is negative at either corner. A run that stopped, a missing
summary, a missing figure, a line that does not parse and a corner where
no clock is defined or no path was timed fail the run.
"""

import argparse
import math
import pathlib
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
COUNTS = ("cells", "drc", "unrouted")
SLACKS = tuple(
    f"{kind}_wns_{corner}" for corner in CORNERS for kind in ("setup", "hold"))
# The timer gives a slack of about 1e42 ps where no path is timed.
UNTIMED_PS = 1e9
# 425 MHz
PERIOD_PS = 2353.0
FIGURES = ("area_um2",) + tuple(
    f"{kind}_{figure}_{corner}"
    for corner in CORNERS
    for kind in ("setup", "hold")
    for figure in ("wns", "tns")
)


def summary_path(build, run):
    return build / run / "reports" / PLATFORM / run / "base" / "rdq_summary.txt"


def finished(build, run):
    """Raise ValueError unless the run went to its end."""
    stopped = build / run / "stopped"
    if stopped.is_file():
        reason = " ".join(stopped.read_text().split()) or "no reason given"
        raise ValueError(f"stopped: {reason}")
    if not (build / run / "done").is_file():
        raise ValueError(f"no run finished in {build / run}")


def read_summary(path, run):
    """Return the figures of one summary, or raise ValueError."""
    if not path.is_file():
        raise ValueError(f"no summary at {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}:{number} does not parse: {line!r}")
        values[words[0]] = words[1]

    if "unit" not in values:
        raise ValueError(f"{path} has no unit")
    if values["unit"] != run:
        raise ValueError(f"{path} is the summary of {values['unit']}")

    figures = {}
    for name in COUNTS:
        if name not in values:
            raise ValueError(f"{path} has no {name}")
        try:
            figures[name] = int(values[name])
        except ValueError:
            raise ValueError(f"{path}: {name} is {values[name]!r}") from None
    for name in FIGURES:
        if name not in values:
            raise ValueError(f"{path} has no {name}")
        try:
            figures[name] = float(values[name])
        except ValueError:
            raise ValueError(f"{path}: {name} is {values[name]!r}") from None
        if not math.isfinite(figures[name]):
            raise ValueError(f"{path}: {name} is {values[name]!r}")
    for name in SLACKS:
        if figures[name] >= UNTIMED_PS:
            raise ValueError(f"{path}: no path was timed for {name}")

    for corner in CORNERS:
        periods = {name: value for name, value in values.items()
                   if name.startswith("period_") and name.endswith(f"_{corner}")}
        if not periods:
            raise ValueError(f"{path} has no clock at {corner}")
        for name, value in periods.items():
            try:
                period = float(value)
            except ValueError:
                raise ValueError(f"{path}: {name} is {value!r}") from None
            if abs(period - PERIOD_PS) > 0.05:
                raise ValueError(f"{path}: {name} is {value} ps, not {PERIOD_PS:.0f}")
    return figures


def synthesis_cells(build, run):
    """Cell count of the unit's synthesis, from its summary."""
    path = build / run / "synth" / "summary.txt"
    if not path.is_file():
        raise ValueError(f"no synthesis summary at {path}")
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "cells" and words[1].isdigit():
            return int(words[1])
    raise ValueError(f"{path} has no cells line")


def misses(figures):
    found = []
    if figures["unrouted"]:
        found.append("unrouted")
    if figures["drc"]:
        found.append("drc")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_wns_{corner}"] < 0:
                found.append(f"{kind} {corner}")
    return found


def seconds_of(build, run):
    path = build / run / "seconds"
    try:
        return int(path.read_text().split()[0])
    except (OSError, ValueError, IndexError):
        return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=pathlib.Path, required=True,
                        help="folder that holds one folder per run")
    parser.add_argument("runs", nargs="+", help="run names, such as rdq_add")
    args = parser.parse_args()

    header = (f"{'run':<14} {'synth':>7} {'cells':>7} {'area_um2':>10} "
              + " ".join(f"{kind + '_' + corner:>17}" for corner in CORNERS
                         for kind in ("setup", "hold"))
              + f" {'drc':>5} {'unrouted':>8} {'min':>5}  result")
    print(header)
    print(" " * 41 + "  ".join(["      wns/tns ps"] * 4))

    failed = 0
    for run in args.runs:
        try:
            finished(args.build, run)
            figures = read_summary(summary_path(args.build, run), run)
            figures["synth_cells"] = synthesis_cells(args.build, run)
        except ValueError as error:
            failed += 1
            print(f"{run:<14} FAIL: {error}")
            continue
        slacks = " ".join(
            f"{figures[f'{kind}_wns_{corner}']:>8.1f}/{figures[f'{kind}_tns_{corner}']:<8.1f}"
            for corner in CORNERS for kind in ("setup", "hold"))
        seconds = seconds_of(args.build, run)
        minutes = f"{seconds / 60:.0f}" if seconds is not None else "-"
        found = misses(figures)
        result = "pass" if not found else "FAIL: " + ", ".join(found)
        failed += bool(found)
        print(f"{run:<14} {figures['synth_cells']:>7} {figures['cells']:>7} "
              f"{figures['area_um2']:>10.1f} {slacks} "
              f"{figures['drc']:>5} {figures['unrouted']:>8} {minutes:>5}  {result}")

    print(f"{len(args.runs) - failed} of {len(args.runs)} runs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
