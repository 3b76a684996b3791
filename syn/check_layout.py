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
CROSSING_KEYS = {
    "gray_bits": int,
    "gray_slack_ps": float,
    "gray_hold_slack_ps": float,
    "gray_arrival_min_ps": float,
    "gray_arrival_max_ps": float,
    "gray_skew_ps": float,
    "core_latency_min_ps": float,
    "core_latency_max_ps": float,
    "rx_latency_min_ps": float,
    "rx_latency_max_ps": float,
    "residual_min_ps": float,
    "residual_max_ps": float,
    "snapshot_paths": int,
    "snapshot_slack_ps": float,
    "entry_paths": int,
    "entry_slack_ps": float,
    "settings_paths": int,
    "settings_slack_ps": float,
    "sync_paths": int,
    "sync_slack_ps": float,
    "event_paths": int,
    "event_slack_ps": float,
    "unlisted_endpoints": int,
    "crossing_hold_slack_ps": float,
}
SECTION_KEYS = {"design": DESIGN_KEYS, "corner": CORNER_KEYS, "crossing": CROSSING_KEYS}

# Gray bus of the one follower of the NUM_PORTS=1 layout, and its skew
# bound, the constraints' gray_max - gray_min
GRAY_BITS = 12
GRAY_SKEW_LIMIT_PS = 150.0

# The Gray delay plus the core-minus-receive clock latency goes one for one
# into every ingress timestamp. The follower testbench meets the accuracy
# limits with 250 ps on every Gray bit, so a larger residual is unchecked.
RESIDUAL_LIMIT_PS = 250.0

# groups with a slack and a path count
CROSSING_GROUPS = ("snapshot", "entry", "settings", "sync", "event")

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
        elif words[0] == "section" and len(words) in (2, 3) and words[1] in SECTION_KEYS:
            current = " ".join(words[1:])
            if current in sections:
                raise ReportError(f"{path}:{number}: section {current} repeated")
            sections[current] = {}
        elif current is not None and len(words) == 2:
            keys = SECTION_KEYS[current.split()[0]]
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
    wanted.update({f"crossing {corner}": CROSSING_KEYS for corner in corners})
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


def check_crossings(corner, figures):
    failures = []
    rows = [
        ("Gray bits", "gray_bits", "d"),
        ("Gray max-delay slack", "gray_slack_ps", ".2f"),
        ("Gray min-delay slack", "gray_hold_slack_ps", ".2f"),
        ("Gray data arrival min", "gray_arrival_min_ps", ".2f"),
        ("Gray data arrival max", "gray_arrival_max_ps", ".2f"),
        ("Gray skew", "gray_skew_ps", ".2f"),
        ("Core clock latency min", "core_latency_min_ps", ".2f"),
        ("Core clock latency max", "core_latency_max_ps", ".2f"),
        ("Receive clock latency min", "rx_latency_min_ps", ".2f"),
        ("Receive clock latency max", "rx_latency_max_ps", ".2f"),
        ("Residual min", "residual_min_ps", ".2f"),
        ("Residual max", "residual_max_ps", ".2f"),
    ]
    rows += [(f"{group.capitalize()} slack", f"{group}_slack_ps", ".2f") for group in CROSSING_GROUPS]
    rows += [
        ("Unlisted crossing endpoints", "unlisted_endpoints", "d"),
        ("Crossing min-delay slack", "crossing_hold_slack_ps", ".2f"),
    ]
    for label, key, form in rows:
        unit = "" if form == "d" else " (ps)"
        print(f"{label + ' ' + corner + unit:<34}{figures[key]:>8{form}}")

    if figures["gray_bits"] != GRAY_BITS:
        failures.append(f"{figures['gray_bits']} Gray bits timed at {corner}, not {GRAY_BITS}")
    for key in ("gray_slack_ps", "gray_hold_slack_ps", "crossing_hold_slack_ps"):
        if figures[key] < 0:
            failures.append(f"{key} {figures[key]:.2f} at {corner}")
    if figures["gray_skew_ps"] > GRAY_SKEW_LIMIT_PS:
        failures.append(f"Gray skew {figures['gray_skew_ps']:.2f} ps at {corner}")
    residual = max(abs(figures["residual_min_ps"]), abs(figures["residual_max_ps"]))
    if residual >= RESIDUAL_LIMIT_PS:
        failures.append(f"Gray residual {residual:.2f} ps at {corner}")
    for group in CROSSING_GROUPS:
        if figures[f"{group}_paths"] == 0:
            failures.append(f"no {group} paths timed at {corner}")
        elif figures[f"{group}_slack_ps"] < 0:
            failures.append(f"{group} slack {figures[f'{group}_slack_ps']:.2f} ps at {corner}")
    if figures["unlisted_endpoints"]:
        failures.append(f"{figures['unlisted_endpoints']} crossing endpoints in no group at {corner}")
    return failures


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

    for corner in args.corners:
        failures += check_crossings(corner, sections[f"crossing {corner}"])

    if failures:
        print("check_layout: FAIL: " + ", ".join(failures))
        return 1
    print("check_layout: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
