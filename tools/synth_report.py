#!/usr/bin/env python3
# ============================================================================
# synth_report.py: cells, flip-flops and latches per block
# ============================================================================
import argparse
import re
import sys
from collections import defaultdict

SECTION = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
TOTAL_LINE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+cells$")
SUBMODULE_LINE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
FLIP_FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")
# gate cells are set as don't-use, so the report has no column for them
CLOCK_GATE = re.compile(r"^ICG")


def parse(path):
    modules = {}
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = SECTION.match(line)
            if match:
                name = match.group(1)
                modules[name] = {"cells": 0, "area": 0.0, "flops": 0, "latches": 0,
                                 "children": {}}
                continue
            if name is None or name == "design hierarchy":
                continue
            module = modules[name]
            match = TOTAL_LINE.match(line)
            if match:
                module["cells"] = int(match.group(1))
                module["area"] = float(match.group(2))
                continue
            match = CELL_LINE.match(line)
            if match:
                cell = match.group(3)
                if FLIP_FLOP.match(cell):
                    module["flops"] += int(match.group(1))
                elif LATCH.match(cell):
                    module["latches"] += int(match.group(1))
                elif CLOCK_GATE.match(cell):
                    sys.exit(f"synth_report: {name} holds the gate cell {cell}, which is not counted")
                continue
            match = SUBMODULE_LINE.match(line)
            if match and match.group(2) not in ("submodules", "ports", "port", "cells"):
                module["children"][match.group(2)] = int(match.group(1))
    modules.pop("design hierarchy", None)
    return modules


def base_name(name):
    return re.sub(r"(__[0-9a-f]+)?(\$\w+)?$", "", name.lstrip("\\"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cells")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    modules = parse(args.cells)
    if args.top not in modules:
        sys.exit(f"synth_report: no section for {args.top} in {args.cells}")

    # instance counts from the top down
    instances = defaultdict(int)

    def walk(name, count):
        instances[name] += count
        for child, number in modules[name]["children"].items():
            if child not in modules:
                sys.exit(f"synth_report: {name} holds unknown module {child}")
            walk(child, count * number)

    walk(args.top, 1)

    blocks = defaultdict(lambda: [0, 0, 0, 0, 0.0])
    for name, count in instances.items():
        row = blocks[base_name(name)]
        row[0] += count
        row[1] += count * modules[name]["cells"]
        row[2] += count * modules[name]["flops"]
        row[3] += count * modules[name]["latches"]
        row[4] += count * modules[name]["area"]

    print(f"{'Block':<20} {'Instances':>9} {'Cells':>9} {'Flip-flops':>10} {'Latches':>8} "
          f"{'Area (um2)':>11}")
    total = [0, 0, 0, 0.0]
    for name in sorted(blocks, key=lambda key: -blocks[key][1]):
        count, cells, flops, latches, area = blocks[name]
        total[0] += cells
        total[1] += flops
        total[2] += latches
        total[3] += area
        print(f"{name:<20} {count:>9} {cells:>9} {flops:>10} {latches:>8} {area:>11.1f}")
    print(f"{'Total':<20} {'':>9} {total[0]:>9} {total[1]:>10} {total[2]:>8} {total[3]:>11.1f}")


if __name__ == "__main__":
    main()
