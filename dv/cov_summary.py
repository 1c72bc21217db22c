#!/usr/bin/env python3
# ============================================================================
# cov_summary.py : line, branch, toggle and cover point figures
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

TARGET = 90.0


# ----------------------------------------------------------------------------
# RTL files
# ----------------------------------------------------------------------------
def read_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        text = line.strip()
        if text and not text.startswith(("//", "+", "-")):
            files.append(text)
    return files


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
# A point of a .dat file is one line: C '<key>' <count>. The key holds fields
# as \x01 name \x02 value. Instances of one module are folded together, so a
# line or branch arm counts once per file. A line is reached when any point on
# it (field l) or spanning it (field S) was reached, as in the annotated
# report, so the condition line of an if is reached by either arm. A branch arm
# (if, else, case item, either arm of ?:) is one branch point, told apart by
# line, column and kind.
POINT = re.compile(r"^C '([^']*)' (\d+)$")


def read_dat(path):
    lines, arms, toggles, points = {}, {}, {}, {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            sys.exit(f"{path}:{number}: unexpected line '{text[:60]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        name, kind = fields.get("f"), fields.get("t")

        # Cover points: covergroup bins and cover properties, by name
        if kind in ("covergroup", "user"):
            label = fields.get("h", "")
            if kind == "user":
                label = f"{label} ({fields.get('o', '')})"
            points[label] = points.get(label, 0) + count
            continue

        # Toggles: one point per bit and direction, folded per file like lines
        if kind == "toggle":
            if not name:
                sys.exit(f"{path}:{number}: toggle point without a file")
            place = (fields.get("l"), fields.get("n"), fields.get("o"))
            file_toggles = toggles.setdefault(name, {})
            file_toggles[place] = file_toggles.get(place, 0) + count
            continue

        if not name or kind not in ("line", "branch"):
            continue

        file_lines = lines.setdefault(name, {})
        spanned = {int(fields["l"])}
        for span in filter(None, fields.get("S", "").split(",")):
            first, _, last = span.partition("-")
            spanned.update(range(int(first), int(last or first) + 1))
        for line in spanned:
            file_lines[line] = max(file_lines.get(line, 0), count)

        if kind == "branch":
            place = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            file_arms = arms.setdefault(name, {})
            file_arms[place] = file_arms.get(place, 0) + count
    return lines, arms, toggles, points


def figures(points):
    hit = sum(1 for count in points.values() if count > 0)
    return hit, len(points)


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     - "


def verdict(line_figure, branch_figure):
    measured = [hit / total for hit, total in (line_figure, branch_figure) if total]
    if not measured:
        return "no points"
    return "meets 90%" if min(measured) * 100.0 >= TARGET else "below 90%"


def report(label, dat, rtl):
    lines, branches, _, _ = read_dat(dat)

    missing = [name for name in lines if name not in rtl]
    out = [f"{label}: {dat}", "",
           f"{'File':<24} {'Lines':>15} {'Branches':>15}  Verdict",
           f"{'-' * 24} {'-' * 15} {'-' * 15}  {'-' * 10}"]
    holes = [f"{label}: lines and branch arms never reached", ""]
    totals = [0, 0, 0, 0]
    for name in rtl:
        line_figure = figures(lines.get(name, {}))
        branch_figure = figures(branches.get(name, {}))
        totals = [a + b for a, b in zip(totals, line_figure + branch_figure)]
        out.append(f"{Path(name).name:<24} "
                   f"{line_figure[0]:4}/{line_figure[1]:<4}{percent(*line_figure)} "
                   f"{branch_figure[0]:4}/{branch_figure[1]:<4}{percent(*branch_figure)}  "
                   f"{verdict(line_figure, branch_figure)}")

        dead_lines = [line for line, count in lines.get(name, {}).items() if count == 0]
        dead_arms = sorted((line, arm) for (line, _, arm), count
                           in branches.get(name, {}).items() if count == 0)
        if dead_lines or dead_arms:
            holes.append(f"{name}")
            if dead_lines:
                holes.append(f"  lines    {ranges(dead_lines)}")
            if dead_arms:
                holes.append("  branches " + ", ".join(f"{line} {arm}"
                                                       for line, arm in dead_arms))
    out.append(f"{'-' * 24} {'-' * 15} {'-' * 15}  {'-' * 10}")
    out.append(f"{'All RTL':<24} "
               f"{totals[0]:4}/{totals[1]:<4}{percent(totals[0], totals[1])} "
               f"{totals[2]:4}/{totals[3]:<4}{percent(totals[2], totals[3])}  "
               f"{verdict(totals[:2], totals[2:])}")
    if missing:
        out.append("")
        out.append("Left out of the figures, not shipped RTL: " + ", ".join(sorted(missing)))
    return out, holes, totals


# ----------------------------------------------------------------------------
# Toggles
# ----------------------------------------------------------------------------
def toggle_report(dat, rtl):
    _, _, toggles, _ = read_dat(dat)
    out = ["Toggle coverage of the top-level runs, per RTL file, without a target", "",
           f"{'File':<24} {'Toggles':>19}",
           f"{'-' * 24} {'-' * 19}"]
    total = [0, 0]
    for name in rtl:
        hit, count = figures(toggles.get(name, {}))
        total = [total[0] + hit, total[1] + count]
        out.append(f"{Path(name).name:<24} {hit:6}/{count:<6}{percent(hit, count)}")
    out.append(f"{'-' * 24} {'-' * 19}")
    out.append(f"{'All RTL':<24} {total[0]:6}/{total[1]:<6}{percent(*total)}")
    return out, total


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
# An exclusion line is a point name and its reason. A point that cannot
# apply is not created in the checker, so this list is normally empty.
def read_exclusions(path):
    exclusions = {}
    if path is None:
        return exclusions
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: exclusion of {name} gives no reason")
        exclusions[name] = reason.strip()
    return exclusions


def cover_report(dat, exclusions):
    _, _, _, points = read_dat(dat)
    out = ["Cover points of the top-level runs (bin, hits)", ""]
    zero = []
    width = max((len(name) for name in points), default=10)
    for name in sorted(points):
        count = points[name]
        note = ""
        if name in exclusions:
            note = f"  excluded: {exclusions[name]}"
        elif count == 0:
            note = "  NOT HIT"
            zero.append(name)
        out.append(f"{name:<{width}} {count:9}{note}")
    stale = sorted(set(exclusions) - set(points))
    hit = sum(1 for name, count in points.items() if count > 0)
    out += ["", f"Cover points: {len(points)}, hit {hit}, not hit {len(zero)}, "
            f"excluded {len(set(exclusions) & set(points))}"]
    return out, points, zero, stale


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl-list", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--points", type=Path,
                        help="data file whose cover points and toggles are reported")
    parser.add_argument("--exclusions", type=Path)
    parser.add_argument("--toggles", action="store_true",
                        help="report the toggles of --points, which must hold some")
    parser.add_argument("data", nargs="+", help="LABEL=FILE.dat")
    args = parser.parse_args()

    rtl = read_list(args.rtl_list)
    if not rtl:
        sys.exit(f"{args.rtl_list} names no RTL file")
    args.out.mkdir(parents=True, exist_ok=True)

    summary = [f"Line and branch coverage of the files in {args.rtl_list}, "
               f"target {TARGET:.0f}% of each", ""]
    holes = []
    failures = []
    totals = None
    for item in args.data:
        label, _, dat = item.partition("=")
        if not Path(dat).is_file():
            sys.exit(f"{dat} is missing, so the coverage summary cannot be written")
        table, gaps, totals = report(label, Path(dat), rtl)
        summary += table + [""]
        holes += gaps + [""]

    # The last data file is the merged one, and its totals are the figure.
    line_hit, line_all, arm_hit, arm_all = totals
    for what, hit, count in (("lines", line_hit, line_all), ("branches", arm_hit, arm_all)):
        if not count or 100.0 * hit / count < TARGET:
            failures.append(f"{what} of all RTL below {TARGET:.0f}%")

    if args.points:
        if not args.points.is_file():
            sys.exit(f"{args.points} is missing, so toggles and cover points cannot be reported")
        if args.toggles:
            toggle_lines, toggle_total = toggle_report(args.points, rtl)
            if not toggle_total[1]:
                failures.append("no toggle point in the top-level data")
            (args.out / "toggles.txt").write_text("\n".join(toggle_lines) + "\n")
        else:
            toggle_lines = ["Toggle coverage was not collected in this run "
                            "(make coverage-toggle collects it)"]
        exclusions = read_exclusions(args.exclusions)
        cover_lines, points, zero, stale = cover_report(args.points, exclusions)
        if not points:
            failures.append("no cover point in the top-level data")
        if zero:
            failures.append(f"{len(zero)} cover points not hit")
        if stale:
            failures.append("exclusions name no cover point: " + ", ".join(stale))
        (args.out / "cover_points.txt").write_text("\n".join(cover_lines) + "\n")
        summary += toggle_lines + [""] + cover_lines + [""]

    summary += [f"FAIL: {text}" for text in failures] or ["PASS"]
    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    (args.out / "holes.txt").write_text("\n".join(holes))
    print("\n".join(summary))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
