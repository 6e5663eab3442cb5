#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# coverage_report.py  Merged Verilator coverage against the targets
# ---------------------------------------------------------------------------

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

# ---------------------------------------------------------------------------
# Coverage data
# ---------------------------------------------------------------------------
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
OFF = re.compile(r"//\s*verilator\s+coverage_off\b\s*(.*)$")
ON = re.compile(r"//\s*verilator\s+coverage_on\b")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = POINT.match(line)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        if low:
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "."


def ranges(numbers):
    numbers = sorted(numbers)
    text = []
    start = previous = None
    for number in numbers + [None]:
        if start is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            text.append(str(start) if start == previous else f"{start}-{previous}")
        start = previous = number
    return ",".join(text)


# ---------------------------------------------------------------------------
# Exclusion markers
# ---------------------------------------------------------------------------
def read_exclusions(root):
    regions = []
    problems = []
    for path in sorted(glob.glob(os.path.join(root, "**", "*.sv"), recursive=True)):
        name = os.path.relpath(path)
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = handle.read().splitlines()
        start = None
        reason = ""
        for number, line in enumerate(text, 1):
            off = OFF.search(line)
            if off:
                if start is not None:
                    problems.append(f"{name}:{number}: coverage_off inside another")
                start = number
                reason = off.group(1).strip()
                if not reason and number > 1:
                    reason = text[number - 2].strip().lstrip("/ ").strip()
                if not reason:
                    problems.append(f"{name}:{number}: coverage_off without a reason")
            elif ON.search(line):
                if start is None:
                    problems.append(f"{name}:{number}: coverage_on without coverage_off")
                    continue
                regions.append((name, start, number, number - start - 1, reason))
                start = None
        if start is not None:
            problems.append(f"{name}:{start}: coverage_off never closed")
    return regions, problems


# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--merge", default="verilator_coverage")
    parser.add_argument("--line-total", type=float, required=True)
    parser.add_argument("--branch-total", type=float, required=True)
    parser.add_argument("--unit-min", type=float, required=True)
    parser.add_argument("runs", nargs="*")
    args = parser.parse_args()

    out_dir = os.path.join(args.build, "coverage")
    os.makedirs(out_dir, exist_ok=True)
    report = []

    def say(text=""):
        report.append(text)
        print(text)

    failed = []

    # Runs and their data
    files = []
    missing = []
    for run in args.runs:
        run_dir = os.path.join(args.build, "test", run)
        status_path = os.path.join(run_dir, "status")
        data_path = os.path.join(run_dir, "coverage.dat")
        if not os.path.isfile(status_path):
            missing.append(f"{run}: no status, the run did not happen")
        elif not os.path.isfile(data_path) or os.path.getsize(data_path) == 0:
            with open(status_path) as handle:
                status = handle.read().strip()
            missing.append(f"{run}: {status}, no coverage data")
        else:
            files.append(data_path)
    if not args.runs:
        failed.append("no run given")
    if missing:
        say(f"coverage: {len(missing)} of {len(args.runs)} runs wrote no data")
        for text in missing:
            say(f"  {text}")
        failed.append("runs without data")
    if not files:
        say("coverage: FAIL, no coverage data")
        return 1

    merged = os.path.join(out_dir, "merged.dat")
    command = [args.merge, "--write", merged] + files
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        say(result.stdout + result.stderr)
        say("coverage: FAIL, the merge failed")
        return 1

    # Points of the shipped RTL, summed over instances and runs
    code = collections.defaultdict(int)
    spans = {}
    groups = collections.defaultdict(int)
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind == "covergroup":
            groups[fields.get("h", "")] += count
            continue
        path = os.path.normpath(fields.get("f", ""))
        if kind not in ("line", "branch") or not path.startswith(args.rtl + "/"):
            continue
        key = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))
        code[key] += count
        if kind == "line":
            spans[key] = span_lines(fields.get("S"), key[1])

    line_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    for key, count in code.items():
        path, line, _, kind, comment = key
        if kind == "line":
            for number in spans[key]:
                line_hit[path][number] = line_hit[path].get(number, False) or count > 0
        if kind == "branch" or comment not in ("block", ""):
            branches[path].append((line, comment, count > 0))

    # Per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, lines in line_hit.items():
        figures = units[unit_of(path)]
        figures[0] += sum(lines.values())
        figures[1] += len(lines)
    for path, items in branches.items():
        figures = units[unit_of(path)]
        figures[2] += sum(1 for item in items if item[2])
        figures[3] += len(items)
    total = [sum(figures[i] for figures in units.values()) for i in range(4)]

    say()
    say(f"{'Unit':<12} {'Lines':>13} {'Line %':>7} {'Branches':>13} {'Branch %':>8}")
    low_units = []
    for unit in sorted(units):
        line_h, line_n, branch_h, branch_n = units[unit]
        line_p = percent(line_h, line_n)
        branch_p = percent(branch_h, branch_n)
        mark = ""
        if line_p < args.unit_min or branch_p < args.unit_min:
            mark = "  below target"
            low_units.append(unit)
        say(f"{unit:<12} {line_h:>6}/{line_n:<6} {line_p:>7.1f} "
            f"{branch_h:>6}/{branch_n:<6} {branch_p:>8.1f}{mark}")
    line_p = percent(total[0], total[1])
    branch_p = percent(total[2], total[3])
    say(f"{'total':<12} {total[0]:>6}/{total[1]:<6} {line_p:>7.1f} "
        f"{total[2]:>6}/{total[3]:<6} {branch_p:>8.1f}")
    say(f"targets: lines {args.line_total:g} % and branches {args.branch_total:g} % in total, "
        f"every unit {args.unit_min:g} % of both")
    say(f"runs merged: {len(files)}")

    # Exclusions
    regions, problems = read_exclusions(args.rtl)
    say()
    say(f"Exclusions: {len(regions)} regions, {sum(r[3] for r in regions)} lines")
    for name, start, end, lines, reason in regions:
        say(f"  {name}:{start}-{end}  {lines} lines  {reason}")
    for text in problems:
        say(f"  {text}")
    if problems:
        failed.append("malformed exclusion markers")

    # Holes
    missed_total = line_p < args.line_total or branch_p < args.branch_total
    if missed_total:
        failed.append("total below target")
    if low_units:
        failed.append("units below target: " + " ".join(low_units))
    hole_units = set(units) if missed_total else set(low_units)
    if hole_units:
        say()
        say("Holes (lines never run, branches never taken)")
        for path in sorted(set(line_hit) | set(branches)):
            if unit_of(path) not in hole_units:
                continue
            lines = [n for n, hit in line_hit.get(path, {}).items() if not hit]
            arms = sorted((line, comment) for line, comment, hit in branches.get(path, []) if not hit)
            if not lines and not arms:
                continue
            say(f"  {path}")
            if lines:
                say(f"    lines    {ranges(lines)}")
            if arms:
                say("    branches " + " ".join(f"{line}:{comment}" for line, comment in arms))

    # Covergroups
    say()
    holes = []
    if groups:
        say("Covergroup bins")
        for name, count in sorted(groups.items()):
            say(f"  {name:<64} {count:>10}")
            if count == 0:
                holes.append(name)
        say()
        say(f"Covergroup holes: {len(holes)} of {len(groups)} bins")
        for name in holes:
            say(f"  {name}")
        if holes:
            failed.append(f"{len(holes)} covergroup bins unhit")
    else:
        say("Covergroup bins: none in the data")
        failed.append("no covergroup data")

    with open(os.path.join(out_dir, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    print()
    if failed:
        print("coverage: FAIL, " + "; ".join(failed))
        return 1
    print(f"coverage: PASS, lines {line_p:.1f} %, branches {branch_p:.1f} %, "
          f"{len(groups)} covergroup bins hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
