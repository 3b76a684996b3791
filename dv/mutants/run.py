#!/usr/bin/env python3
# ============================================================================
# run.py: apply each mutant to a copy and run its test
# ============================================================================
import argparse
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/mutants/mutants.csv")
WAIVERS = Path("dv/mutants/waivers.txt")
PROOFS = Path("dv/mutants/proofs")
RUNNER = "dv/scripts/run_tests.py"
COPY_IGNORED = shutil.ignore_patterns(".git", "build", "__pycache__", "obj_dir")


def read_rows(path):
    lines = [line for line in path.read_text(encoding="utf-8").splitlines()
             if line and not line.startswith("#")]
    return list(csv.DictReader(lines))


def read_waivers():
    waivers = {}
    if WAIVERS.is_file():
        for line in WAIVERS.read_text(encoding="utf-8").splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                sys.exit(f"run: waiver for {words[0]} has no reason")
            waivers[words[0]] = words[1]
    return waivers


def fresh_copy(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(".", destination, ignore=COPY_IGNORED, symlinks=True)


def apply_mutant(root, row):
    """Returns an empty string, or why the row no longer applies."""
    path = root / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text(encoding="utf-8").split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the drawn line may have moved with later edits: take the nearest copy
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return f"line {row['line']} no longer reads '{row['old']}'"
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines), encoding="utf-8")
    return ""


def run_test(root, test, options):
    """Status of one test in the copy at root: pass, fail, build, timeout or missing."""
    results = root / "build" / "mutant_result.txt"
    command = [sys.executable, RUNNER, "--sim", options.sim, "--make", options.make,
               "--jobs", "1", "--timeout", str(options.timeout), "--check-build",
               "--only", test, "--results", str(results.relative_to(root))]
    (root / "build").mkdir(parents=True, exist_ok=True)
    with open(root / "build" / "mutant.log", "w", encoding="utf-8") as log:
        subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL, check=False)
    if not results.is_file():
        return "missing"
    statuses = [line.split()[1] for line in results.read_text(encoding="utf-8").splitlines()
                if line.split()[:1] == [test]]
    return statuses[0] if len(statuses) == 1 else "missing"


BANK_MODEL = Path("dv/formal/agr_fv_bank_model.sv")


def run_proof(root, row, options):
    """Status of the equivalence proof of a survivor: proved, proof failed or None."""
    script = PROOFS / f"{row['id']}.sby"
    if not script.is_file():
        return None
    work = root / "build" / "proof"
    shutil.copytree(PROOFS, work, ignore=COPY_IGNORED)
    shutil.copytree("rtl", work / "gold")
    shutil.copytree(root / "rtl", work / "gate")
    # the proofs read register banks through their flip-flop model
    shutil.copy(BANK_MODEL, work / BANK_MODEL.name)

    # the mutant's modules take a prefix, so both copies elaborate side by side
    sources = sorted((work / "gate").glob("*.sv"))
    names = set()
    for path in sources:
        names |= set(re.findall(r"^\s*module\s+(\w+)", path.read_text(encoding="utf-8"), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    for path in sources:
        path.write_text(pattern.sub(r"gate_\1", path.read_text(encoding="utf-8")), encoding="utf-8")

    # and the mutant's banks get a model of their own under the prefix
    (work / "gate" / BANK_MODEL.name).write_text(
        pattern.sub(r"gate_\1", BANK_MODEL.read_text(encoding="utf-8")), encoding="utf-8")

    command = shlex.split(options.sby) + ["-f", script.name]
    with open(root / "build" / "proof.log", "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, check=False,
                                    timeout=options.timeout)
        except subprocess.TimeoutExpired:
            return "proof failed"
    return "proved" if result.returncode == 0 else "proof failed"


OUTCOME = {"pass": "survived", "fail": "killed", "build": "build error",
           "timeout": "timeout", "missing": "not run"}


def main():
    parser = argparse.ArgumentParser(description="Runs every mutant against its test.")
    parser.add_argument("--sim", default=os.environ.get("SIM", ""))
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--sby", default=os.environ.get("SBY", "sby"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--work", type=Path, default=Path("build/mutants"))
    parser.add_argument("--ids", nargs="+", help="run only these mutants")
    options = parser.parse_args()
    if not shlex.split(options.sim):
        sys.exit("run: no simulator command (--sim or SIM)")
    if not TABLE.is_file():
        sys.exit(f"run: {TABLE} is missing")

    rows = read_rows(TABLE)
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    waivers = read_waivers()
    if len(waivers) > 2:
        sys.exit(f"run: {len(waivers)} waivers in {WAIVERS}, at most two are allowed")
    if not rows:
        print("run: no mutant in the table")
        print("0 passed, 1 failed")
        return 1
    options.work.mkdir(parents=True, exist_ok=True)

    # each test must pass on the product before its mutants count
    def baseline(test):
        root = options.work / ("base_" + test.replace("/", "_"))
        fresh_copy(root)
        return test, run_test(root, test, options)

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        base = dict(pool.map(baseline, sorted({row["test"] for row in rows})))

    def mutate(row):
        if base[row["test"]] != "pass":
            return row, "test fails unmutated", base[row["test"]]
        root = options.work / row["id"]
        fresh_copy(root)
        gone = apply_mutant(root, row)
        if gone:
            return row, "line gone", gone
        outcome = OUTCOME[run_test(root, row["test"], options)]
        if outcome == "survived":
            outcome = run_proof(root, row, options) or outcome
        return row, outcome, ""

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        outcomes = list(pool.map(mutate, rows))

    killed = failed = 0
    with open(options.work / "results.csv", "w", encoding="utf-8", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "kind", "test", "outcome", "detail"])
        for row, outcome, detail in outcomes:
            writer.writerow([row["id"], row["unit"], row["kind"], row["test"], outcome, detail])
            note = ""
            if outcome in ("killed", "proved"):
                killed += 1
            elif outcome == "survived" and row["id"] in waivers:
                killed += 1
                note = f"  waived: {waivers[row['id']]}"
            else:
                failed += 1
            print(f"{row['id']:<6} {row['unit']:<14} {row['kind']:<8} {outcome:<20} "
                  f"{row['file']}:{row['line']} {detail}{note}")

    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
