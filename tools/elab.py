#!/usr/bin/env python3
# ============================================================================
# elab.py: structural check of the whole design
# ============================================================================
import argparse
import json
import shlex
import shutil
import subprocess
import sys
from pathlib import Path


def fail(message):
    print(f"elab: FAILED: {message}")
    sys.exit(1)


def count_objects(path):
    # first line reads "N objects."
    first = path.read_text(encoding="utf-8").splitlines()[:1]
    if not first or not first[0].endswith("objects."):
        fail(f"{path} does not start with an object count")
    return int(first[0].split()[0])


def read_list(path):
    if not path.is_file():
        fail(f"{path} was not written")
    return [line for line in path.read_text(encoding="utf-8").splitlines() if line.strip()]


def lint(args, command, out, name, options):
    """One lint run that must pass its rules; returns its log text."""
    record = out / f"{name}_record.json"
    prefix = out / f"{name}_list_"
    log = out / f"{name}.log"
    for stale in [record, log, *out.glob(f"{name}_list_*")]:
        stale.unlink(missing_ok=True)

    run = command + ["--run-record", str(record), "lint", "--top", args.top,
                     "--rules", "chip", *options, "--lists", str(prefix),
                     "-f", args.file_list]
    for param in args.param:
        run += ["-G", param]
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(run, stdout=handle, stderr=subprocess.STDOUT, check=False)
    text = log.read_text(encoding="utf-8")
    if result.returncode != 0:
        print(text, end="")
        fail(f"{name} run: exit code {result.returncode} (log {log})")

    # The run record must show that the rules ran and passed.
    if not record.is_file():
        fail(f"{name} run: no run record {record}")
    try:
        data = json.loads(record.read_text(encoding="utf-8"))
    except json.JSONDecodeError as error:
        fail(f"{name} run: run record unreadable: {error}")
    if data.get("step") != "lint" or data.get("end") != "pass":
        fail(f"{name} run: run record ends '{data.get('end')}' at step '{data.get('step')}'")
    checks = {check.get("name"): check.get("state") for check in data.get("checks", [])}
    if checks.get("lint_rules") != "pass":
        fail(f"{name} run: rule check state is '{checks.get('lint_rules')}'")
    if data.get("counts", {}).get("errors", 1) != 0:
        fail(f"{name} run: run record counts errors")
    return prefix, text, data.get("counts", {}).get("warnings", 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, help="synthesis command")
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--latch-module", action="append", default=[],
                        help="module whose latches are intended")
    args = parser.parse_args()

    command = shlex.split(args.synth)
    if shutil.which(command[0]) is None:
        fail(f"{command[0]} is not on PATH")
    if not Path(args.file_list).is_file():
        fail(f"{args.file_list} is missing")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Outside the latch modules, which stand as black boxes here, latches,
    # loops, undriven and multiply driven nets are refused.
    boxes = []
    for module in args.latch_module:
        boxes += ["--blackbox", module]
    prefix, text, warnings = lint(args, command, out, "outside", ["--no-latches", *boxes])
    latches = read_list(Path(f"{prefix}latch.txt"))
    if latches:
        fail("latches outside " + (", ".join(args.latch_module) or "the design")
             + ": " + ", ".join(latches[:10]))
    registers = count_objects(Path(f"{prefix}seq.txt"))
    if registers == 0:
        fail("the design holds no register")

    # The whole design, latch modules included, under the same rules but
    # for latches.
    latch_count = 0
    if args.latch_module:
        prefix, whole_text, whole_warnings = lint(args, command, out, "whole", [])
        latch_count = len(read_list(Path(f"{prefix}latch.txt")))
        text += whole_text
        warnings += whole_warnings

    for line in text.splitlines():
        if line.startswith("Warning:"):
            print(line)
    print(f"elab: {args.top} passed ({registers} register words outside the latch modules, "
          f"{latch_count} latch bits in {', '.join(args.latch_module) or 'no module'}, "
          f"{warnings} warnings, logs in {out})")


if __name__ == "__main__":
    main()
