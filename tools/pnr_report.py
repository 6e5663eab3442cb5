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
    setup_log = os.path.join(home, "signoff_WC.log")
    hold_log = os.path.join(home, "signoff_BC.log")
    route_log = os.path.join(logs, "5_2_route.log")
    gds = os.path.join(results, "6_final.gds")

    rows = []
    try:
        for path, corner in ((setup_log, "WC"), (hold_log, "BC")):
            if section(path, "corner").strip() != corner:
                raise ReportError(f"{path}: not timed at {corner}")
        setup_wns = slack(setup_log, "setup wns", "wns")
        setup_tns = slack(setup_log, "setup tns", "tns")
        hold_wns = slack(hold_log, "hold wns", "wns")
        hold_tns = slack(hold_log, "hold tns", "tns")
        setup_worst = slack(setup_log, "setup worst slack", "worst slack")
        hold_worst = slack(hold_log, "hold worst slack", "worst slack")
        area = figure(setup_log, "design area",
                      rf"Design area {NUMBER} um\^2 {NUMBER}% utilization")
        macros = int(figure(setup_log, "macros", r"^macro count (\d+)$").group(1))
        violations = route_violations(route_log)
        gds_written = os.path.isfile(gds) and os.path.getsize(gds) > 0
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    rows = [
        ("Setup WNS at WC", f"{setup_wns:.2f} ps", setup_log),
        ("Setup TNS at WC", f"{setup_tns:.2f} ps", setup_log),
        ("Setup worst slack", f"{setup_worst:.2f} ps", setup_log),
        ("Hold WNS at BC", f"{hold_wns:.2f} ps", hold_log),
        ("Hold TNS at BC", f"{hold_tns:.2f} ps", hold_log),
        ("Hold worst slack", f"{hold_worst:.2f} ps", hold_log),
        ("Cell area", f"{float(area.group(1)):.1f} um2", setup_log),
        ("Core utilization", f"{float(area.group(2)):.1f} %", setup_log),
        ("Macros", str(macros), setup_log),
        ("Router DRC violations", str(violations), route_log),
        ("GDS written", "yes" if gds_written else "no", gds),
    ]
    print(f"Layout of {args.top}")
    print()
    for name, value, path in rows:
        print(f"{name:<22} {value:>14}  {path}")

    missed = []
    if setup_wns < 0:
        missed.append("setup at WC")
    if hold_wns < 0:
        missed.append("hold at BC")
    if violations > 0:
        missed.append("router DRC")
    if not gds_written:
        missed.append("GDS")
    print()
    print("Targets missed: " + (", ".join(missed) if missed else "none"))
    return 1 if args.check and missed else 0


if __name__ == "__main__":
    sys.exit(main())
