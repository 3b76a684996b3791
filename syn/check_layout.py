#!/usr/bin/env python3
# ============================================================================
# check_layout.py: routed layout figures and pass check
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

DESIGN_KEYS = {
    "cells": int,
    "cell_area_um2": float,
    "core_area_um2": float,
    "utilization_percent": float,
    "unrouted_nets": int,
}
CORNER_KEYS = {
    "setup_slack_ps": float,
    "setup_tns_ps": float,
    "hold_slack_ps": float,
    "hold_tns_ps": float,
}
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox\s*=|comment:|layer:|type:)")


class ReportError(Exception):
    pass


def read_corners(path, corners):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = {}
    current = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if ended:
            raise ReportError(f"{path}:{number}: text after the end line")
        if words == ["end"]:
            ended = True
        elif words[0] == "section" and len(words) in (2, 3):
            current = " ".join(words[1:])
            if current in sections:
                raise ReportError(f"{path}:{number}: section {current} repeated")
            sections[current] = {}
        elif current is not None and len(words) == 2:
            keys = DESIGN_KEYS if current == "design" else CORNER_KEYS
            if words[0] not in keys:
                raise ReportError(f"{path}:{number}: unknown figure '{words[0]}'")
            try:
                sections[current][words[0]] = keys[words[0]](words[1])
            except ValueError:
                raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if not ended:
        raise ReportError(f"{path}: no end line, so the report was cut short")

    # every section and figure must be there
    wanted = {"design": DESIGN_KEYS}
    wanted.update({f"corner {corner}": CORNER_KEYS for corner in corners})
    for name, keys in wanted.items():
        if name not in sections:
            raise ReportError(f"{path}: section {name} is missing")
        for key in keys:
            if key not in sections[name]:
                raise ReportError(f"{path}: {key} is missing from section {name}")
    return sections


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        if line.lstrip().startswith("violation type:"):
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    try:
        sections = read_corners(args.reports / "6_corners.rpt", args.corners)
        drc = count_drc(args.reports / "5_route_drc.rpt")
    except ReportError as error:
        print(f"check_layout: {error}")
        return 1

    design = sections["design"]
    failures = []
    print(f"{'Cells':<34}{design['cells']:>8}")
    print(f"{'Cell area (um2)':<34}{design['cell_area_um2']:>8.1f}")
    print(f"{'Core area (um2)':<34}{design['core_area_um2']:>8.1f}")
    print(f"{'Utilization (%)':<34}{design['utilization_percent']:>8.1f}")
    print(f"{'Router DRC violations':<34}{drc:>8}")
    print(f"{'Unrouted nets':<34}{design['unrouted_nets']:>8}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if design["unrouted_nets"]:
        failures.append(f"{design['unrouted_nets']} unrouted nets")

    for corner in args.corners:
        figures = sections[f"corner {corner}"]
        for kind in ("setup", "hold"):
            worst = figures[f"{kind}_slack_ps"]
            total = figures[f"{kind}_tns_ps"]
            label = f"Worst {kind} slack {corner} (ps)"
            print(f"{label:<34}{worst:>8.2f}")
            label = f"Total negative {kind} {corner} (ps)"
            print(f"{label:<34}{total:>8.2f}")
            if worst < 0 or total < 0:
                failures.append(f"{kind} slack {worst:.2f} ps (total {total:.2f} ps) at {corner}")

    if failures:
        print("check_layout: FAIL: " + ", ".join(failures))
        return 1
    print("check_layout: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
