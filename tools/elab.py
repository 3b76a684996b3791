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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, help="synthesis command")
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--param", action="append", default=[])
    args = parser.parse_args()

    command = shlex.split(args.synth)
    if shutil.which(command[0]) is None:
        fail(f"{command[0]} is not on PATH")
    if not Path(args.file_list).is_file():
        fail(f"{args.file_list} is missing")

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    record = out / "record.json"
    prefix = out / "list_"
    for stale in [record, *out.glob("list_*")]:
        stale.unlink(missing_ok=True)

    # Latches, loops, undriven and multiply driven nets are refused.
    run = command + ["--run-record", str(record), "lint", "--top", args.top,
                     "--rules", "chip", "--no-latches", "--lists", str(prefix),
                     "-f", args.file_list]
    for param in args.param:
        run += ["-G", param]
    log = out / "elab.log"
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(run, stdout=handle, stderr=subprocess.STDOUT, check=False)
    text = log.read_text(encoding="utf-8")
    if result.returncode != 0:
        print(text, end="")
        fail(f"exit code {result.returncode}")

    # The run record must show that the rules ran and passed.
    if not record.is_file():
        fail(f"no run record {record}")
    try:
        data = json.loads(record.read_text(encoding="utf-8"))
    except json.JSONDecodeError as error:
        fail(f"run record unreadable: {error}")
    if data.get("step") != "lint" or data.get("end") != "pass":
        fail(f"run record ends '{data.get('end')}' at step '{data.get('step')}'")
    checks = {check.get("name"): check.get("state") for check in data.get("checks", [])}
    if checks.get("lint_rules") != "pass":
        fail(f"rule check state is '{checks.get('lint_rules')}'")
    if data.get("counts", {}).get("errors", 1) != 0:
        fail("run record counts errors")

    # Lists: no latch, and a design with registers.
    latch_list = Path(f"{prefix}latch.txt")
    register_list = Path(f"{prefix}seq.txt")
    for path in (latch_list, register_list):
        if not path.is_file():
            fail(f"{path} was not written")
    latches = [line for line in latch_list.read_text(encoding="utf-8").splitlines() if line.strip()]
    if latches:
        fail("latches: " + ", ".join(latches[:10]))
    registers = count_objects(register_list)
    if registers == 0:
        fail("the design holds no register")

    warnings = data.get("counts", {}).get("warnings", 0)
    for line in text.splitlines():
        if line.startswith("Warning:"):
            print(line)
    print(f"elab: {args.top} passed ({registers} register words, {warnings} warnings, log {log})")


if __name__ == "__main__":
    main()
