#!/usr/bin/env python3
"""Table of the layout reports of each unit, failing on any fault or unread line."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SUMMARY_KEYS = {
    "design": str,
    "cells": int,
    "macros": int,
    "physical_cells": int,
    "cell_area_um2": float,
    "die_area_um2": float,
    "signal_nets": int,
    "unrouted_nets": int,
}
# Recovery and removal are the checks of the reset release.
CHECKS = ("setup", "hold", "recovery", "removal")
for corner in CORNERS:
    for check in CHECKS:
        SUMMARY_KEYS[f"{check}_{corner}_slack_ps"] = float

# Lines of the router's DRC report: a violation starts with its type and is
# followed by indented detail lines.
DRC_START = re.compile(r"^violation type:\s*\S")
DRC_DETAIL = re.compile(r"^\s+(srcs:|congestion information:|bbox\s*=|comment:)")

EQUIV_LINE = re.compile(r"^equivalence (\S+) exit (\d+) (.+)$")


class ReportError(Exception):
    pass


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"missing layout summary {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in SUMMARY_KEYS:
            raise ReportError(f"{path}:{number}: cannot read: {line}")
        key, text = words
        if key in figures:
            raise ReportError(f"{path}:{number}: {key} given twice")
        try:
            figures[key] = SUMMARY_KEYS[key](text)
        except ValueError:
            raise ReportError(f"{path}:{number}: {key} is not a number: {text}") from None
    missing = [key for key in SUMMARY_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing router DRC report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_START.match(line):
            count += 1
        elif not DRC_DETAIL.match(line) or count == 0:
            raise ReportError(f"{path}:{number}: cannot read: {line}")
    return count


def read_equivalence(path, unit):
    if not path.is_file():
        raise ReportError(f"missing equivalence result {path}")
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line, found {len(lines)}")
    match = EQUIV_LINE.match(lines[0])
    if not match or match.group(1) != unit:
        raise ReportError(f"{path}: cannot read: {lines[0]}")
    return int(match.group(2))


def unit_row(unit_dir, flow_reports):
    unit = unit_dir.name
    reports = unit_dir / flow_reports.replace("results", "reports", 1) / unit / "base"
    figures = read_summary(reports / "layout_summary.txt")
    if figures["design"] != unit:
        raise ReportError(f"{reports}: summary of {figures['design']}, expected {unit}")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures["equiv_exit"] = read_equivalence(unit_dir / "equiv" / "result.txt", unit)

    faults = []
    if figures["unrouted_nets"]:
        faults.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["drc"]:
        faults.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures[f"{check}_{corner}_slack_ps"]
            if slack < 0:
                faults.append(f"{check} {corner} {slack:.1f} ps")
    if figures["equiv_exit"] != 0:
        faults.append(f"equivalence exit {figures['equiv_exit']}")
    figures["faults"] = faults
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("units", nargs="+", type=Path, help="layout folder of each unit")
    parser.add_argument("--flow-reports", default="results/asap7",
                        help="results folder of the flow below each unit folder")
    parser.add_argument("-o", "--output", type=Path, help="also write the table here")
    args = parser.parse_args()

    header = (f"{'unit':<12} {'cells':>7} {'macros':>6} {'area um2':>9} {'die um2':>9} "
              f"{'nets':>7} {'open':>4} {'drc':>4} "
              + " ".join(f"{c + ' ' + check:>{len(check) + 4}}" for c in CORNERS for check in CHECKS)
              + f" {'equiv':>5}  result")
    lines = ["LAYOUT", header]
    failed = 0
    for unit_dir in args.units:
        unit = unit_dir.name
        try:
            row = unit_row(unit_dir, args.flow_reports)
        except ReportError as error:
            failed += 1
            lines.append(f"{unit:<12} FAIL: {error}")
            continue
        slacks = " ".join(f"{row[f'{check}_{c}_slack_ps']:>{len(check) + 4}.1f}"
                          for c in CORNERS for check in CHECKS)
        result = "pass" if not row["faults"] else "FAIL: " + ", ".join(row["faults"])
        failed += bool(row["faults"])
        lines.append(f"{unit:<12} {row['cells']:>7} {row['macros']:>6} {row['cell_area_um2']:>9.1f} "
                     f"{row['die_area_um2']:>9.1f} {row['signal_nets']:>7} {row['unrouted_nets']:>4} "
                     f"{row['drc']:>4} {slacks} {row['equiv_exit']:>5}  {result}")
    lines.append(f"{len(args.units) - failed} of {len(args.units)} units pass")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.output:
        args.output.parent.mkdir(parents=True, exist_ok=True)
        args.output.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
