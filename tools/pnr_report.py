#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# pnr_report.py  Sign-off figures of one laypnr layout
# ---------------------------------------------------------------------------

import argparse
import os
import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def section(path, title):
    text = read(path)
    match = re.search(rf"^=== {re.escape(title)}\n(.*?)(?=^=== )", text, re.M | re.S)
    if not match:
        raise ReportError(f"{path}: no section '{title}'")
    return match.group(1)


def figure(path, title, pattern):
    body = section(path, title)
    match = re.search(pattern, body, re.M)
    if not match:
        raise ReportError(f"{path}: section '{title}' has no line matching {pattern}")
    return match


def slack(path, title, word):
    return float(figure(path, title, rf"^{word}\s+(?:max|min)?\s*{NUMBER}\s*$").group(1))


def route_violations(path):
    counts = re.findall(r"[Nn]umber of violations\s*=\s*(\d+)", read(path))
    if not counts:
        raise ReportError(f"{path}: no count of violations")
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser(description="Prints the sign-off figures of a layout.")
    parser.add_argument("--check", action="store_true", help="exit 1 when a target is missed")
    parser.add_argument("work_home")
    parser.add_argument("top")
    args = parser.parse_args()

    home = os.path.relpath(args.work_home)
    results = os.path.join(home, "results", "asap7", args.top, "base")
    logs = os.path.join(home, "logs", "asap7", args.top, "base")
    route_log = os.path.join(logs, "5_2_route.log")
    gds = os.path.join(results, "6_final.gds")

    # Setup and hold are judged at both corners.
    corners = {}
    try:
        for corner in ("WC", "BC"):
            path = os.path.join(home, f"signoff_{corner}.log")
            if section(path, "corner").strip() != corner:
                raise ReportError(f"{path}: not timed at {corner}")
            corners[corner] = {
                "path": path,
                "setup wns": slack(path, "setup wns", "wns"),
                "setup tns": slack(path, "setup tns", "tns"),
                "hold wns": slack(path, "hold wns", "wns"),
                "hold tns": slack(path, "hold tns", "tns"),
                "setup worst": slack(path, "setup worst slack", "worst slack"),
                "hold worst": slack(path, "hold worst slack", "worst slack"),
            }
        setup_log = corners["WC"]["path"]
        area = figure(setup_log, "design area",
                      rf"Design area {NUMBER} um\^2 {NUMBER}% utilization")
        macros = int(figure(setup_log, "macros", r"^macro count (\d+)$").group(1))
        violations = route_violations(route_log)
        gds_written = os.path.isfile(gds) and os.path.getsize(gds) > 0
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    rows = []
    for corner, figures in corners.items():
        for check in ("setup", "hold"):
            for figure_name, label in (("wns", "WNS"), ("tns", "TNS"), ("worst", "worst slack")):
                rows.append((f"{check.capitalize()} {label} at {corner}",
                             f"{figures[f'{check} {figure_name}']:.2f} ps", figures["path"]))
    rows += [
        ("Cell area", f"{float(area.group(1)):.1f} um2", setup_log),
        ("Core utilization", f"{float(area.group(2)):.1f} %", setup_log),
        ("Macros", str(macros), setup_log),
        ("Router DRC violations", str(violations), route_log),
        ("GDS written", "yes" if gds_written else "no", gds),
    ]
    print(f"Layout of {args.top}")
    print()
    for name, value, path in rows:
        print(f"{name:<26} {value:>14}  {path}")

    missed = []
    for corner, figures in corners.items():
        for check in ("setup", "hold"):
            if min(figures[f"{check} wns"], figures[f"{check} worst"]) < 0:
                missed.append(f"{check} at {corner}")
    if violations > 0:
        missed.append("router DRC")
    if not gds_written:
        missed.append("GDS")
    print()
    print("Targets missed: " + (", ".join(missed) if missed else "none"))
    return 1 if args.check and missed else 0


if __name__ == "__main__":
    sys.exit(main())
