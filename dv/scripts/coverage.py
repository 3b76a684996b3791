#!/usr/bin/env python3
# ============================================================================
# coverage.py: line and branch coverage of the RTL
# ============================================================================
import argparse
import os
import re
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

EXCLUSIONS = Path("dv/coverage_exclusions.txt")
KNOWN_FAILURES = Path("dv/known_failures.txt")
RTL_FILE = re.compile(r"(^|/)rtl/[\w.]+\.sv$")


# ============================================================================
# Runs
# ============================================================================
def run(command, log, env=None, timeout=1800):
    """Runs a command into a log; returns True when it exits 0."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w", encoding="utf-8") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        try:
            code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, env=env, timeout=timeout,
                                  check=False).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"ran past {timeout} s\n")
            return False
    return code == 0


def unit_jobs(options):
    """One job per unit testbench: a coverage build and a run at seed 1."""
    jobs = []
    for bench in sorted(Path("dv/unit").glob("*/tb_*.sv")):
        top = bench.stem
        files = bench.parent / "files.f"
        folder = options.build / "unit" / top
        folder.mkdir(parents=True, exist_ok=True)
        data = folder / "coverage.dat"
        build = options.verilator + ["--binary", "--timing", "--assert", "-Wno-fatal",
                                     "--coverage-line", "-j", "2", "-f", str(files),
                                     "--top-module", top, "-Mdir", str(folder)]
        command = [str(folder / f"V{top}"), "+seed=1", f"+verilator+coverage+file+{data}"]
        jobs.append((top, build, command, data, None))
    return jobs


def make_value(options, name):
    result = subprocess.run(options.make + ["--no-print-directory", "-s", f"print-{name}"],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"coverage: cannot read {name} from make: {result.stderr.strip()}")
    return result.stdout.split()


def top_jobs(options):
    """Every top-level test on the coverage build of the harness."""
    harness = options.build / "harness"
    variables = [f"TOP_BUILD={harness}", "TOP_COVERAGE=--coverage-line"]
    jobs = []
    for name in make_value(options, "TOP_TESTS"):
        data = options.build / "top" / f"{name}.dat"
        cover = options.build / "cover" / f"{name}.txt"
        cover.parent.mkdir(parents=True, exist_ok=True)
        if cover.exists():
            cover.unlink()
        env = dict(os.environ, AGR_COVERAGE_FILE=str(data.resolve()),
                   AGR_COVER_FILE=str(cover.resolve()))
        command = options.make + ["--no-print-directory", "-s", f"top-verilator-{name}"] + variables
        jobs.append((f"top.{name}", None, command, data, env))
    return jobs, variables


def run_job(job, options):
    name, build, command, data, env = job
    logs = options.build / "logs"
    if build and not run(build, logs / f"{name}.build.log"):
        return name, "build"
    data.parent.mkdir(parents=True, exist_ok=True)
    if data.exists():
        data.unlink()
    passed = run(command, logs / f"{name}.log", env=env)
    if not data.is_file():
        return name, "no coverage data"
    return name, "pass" if passed else "fail"


# ============================================================================
# Report
# ============================================================================
def read_exclusions():
    """Lines excluded from the figures, each with its reason."""
    excluded = {}
    if not EXCLUSIONS.is_file():
        return excluded
    for number, line in enumerate(EXCLUSIONS.read_text(encoding="utf-8").splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if not match:
            sys.exit(f"{EXCLUSIONS}:{number}: expected 'rtl/FILE.sv:LINE[-LINE] reason'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        for index in range(first, last + 1):
            excluded[(match.group(1), index)] = match.group(4)
    return excluded


def parse_info(path):
    """Line and branch hits per RTL file from an lcov file."""
    files = {}
    current = None
    for line in path.read_text(encoding="utf-8").splitlines():
        if line.startswith("SF:"):
            name = line[3:]
            match = RTL_FILE.search(name)
            current = files.setdefault("rtl/" + Path(name).name, {"lines": {}, "branches": {}}) \
                if match else None
        elif current is None:
            continue
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            lines = current["lines"]
            lines[int(number)] = max(lines.get(int(number), 0), int(count))
        elif line.startswith("BRDA:"):
            number, block, branch, count = line[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            branches = current["branches"]
            branches[key] = max(branches.get(key, 0), hits)
    return files


def cover_points(options, names):
    """Hits of every cover point, summed over the top-level tests."""
    hits = {}
    missing = []
    for name in names:
        path = options.build / "cover" / f"{name}.txt"
        if not path.is_file():
            missing.append(name)
            continue
        for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
            words = line.split()
            if len(words) != 2 or not words[1].isdigit():
                sys.exit(f"coverage: {path}:{number}: cannot read '{line}'")
            hits[words[0]] = hits.get(words[0], 0) + int(words[1])
    return hits, missing


def cover_report(hits, options):
    lines = [f"{'Cover point':44} {'Hits':>10}"]
    lines += [f"{name:44} {hits[name]:10}" for name in sorted(hits)]
    never = [name for name in sorted(hits) if hits[name] == 0]
    lines.append(f"cover points: {len(hits) - len(never)} of {len(hits)} hit")
    text = "\n".join(lines) + "\n"
    (options.build / "cover_points.txt").write_text(text, encoding="utf-8")
    print(text, end="")
    return never


def known_misses():
    if not KNOWN_FAILURES.is_file():
        return set()
    words = (line.split(None, 1) for line in KNOWN_FAILURES.read_text(encoding="utf-8").splitlines())
    return {pair[0] for pair in words if len(pair) == 2 and not pair[0].startswith("#")}


def report(files, excluded, options):
    totals = {"lines": [0, 0], "branches": [0, 0]}
    rows = []
    missed = []
    for name in sorted(files):
        counts = {}
        for kind in ("lines", "branches"):
            hit = total = 0
            for key, count in files[name][kind].items():
                number = key if kind == "lines" else key[0]
                if (name, number) in excluded:
                    continue
                total += 1
                hit += count > 0
                if count == 0 and kind == "lines":
                    missed.append(f"{name}:{number}")
            counts[kind] = (hit, total)
            totals[kind][0] += hit
            totals[kind][1] += total
        rows.append((name, counts))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    lines = [f"{'File':32} {'Lines':>16} {'Branches':>16}"]
    for name, counts in rows:
        line_hit, line_total = counts["lines"]
        branch_hit, branch_total = counts["branches"]
        lines.append(f"{name:32} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}%"
                     f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%")
    line_rate = percent(*totals["lines"])
    branch_rate = percent(*totals["branches"])
    lines.append(f"{'total':32} {totals['lines'][0]:6}/{totals['lines'][1]:<6} {line_rate:5.1f}%"
                 f" {totals['branches'][0]:6}/{totals['branches'][1]:<6} {branch_rate:5.1f}%")
    lines.append(f"excluded lines: {len(excluded)} (reasons in {EXCLUSIONS})")
    text = "\n".join(lines) + "\n"
    (options.build / "report.txt").write_text(text, encoding="utf-8")
    (options.build / "missed_lines.txt").write_text("\n".join(missed) + "\n", encoding="utf-8")
    print(text, end="")
    return line_rate, branch_rate, totals


# ============================================================================
# Main
# ============================================================================
def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--make", default="make")
    parser.add_argument("--build", type=Path, default=Path("build/coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--threshold", type=float, default=90.0)
    options = parser.parse_args(argv)
    options.verilator = shlex.split(options.verilator)
    options.make = shlex.split(options.make)
    options.build.mkdir(parents=True, exist_ok=True)

    excluded = read_exclusions()
    jobs = unit_jobs(options)
    top, variables = top_jobs(options)

    # one harness build, then every test against it
    if not run(options.make + ["--no-print-directory", "-s", "top-build-verilator",
                               "top-build-verilator-vlan0", "top-build-verilator-tsq8",
                               "top-build-verilator-tsq64"] + variables,
               options.build / "logs" / "harness.build.log", timeout=3600):
        print(f"coverage: harness build failed, see {options.build}/logs/harness.build.log")
        return 1
    jobs += top
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        results = list(pool.map(lambda job: run_job(job, options), jobs))

    broken = [(name, status) for name, status in results if status in ("build", "no coverage data")]
    failed = [name for name, status in results if status == "fail"]
    for name, status in broken:
        print(f"coverage: {name}: {status}")
    if failed:
        print("coverage: failing runs still counted: " + " ".join(failed))
    if broken:
        return 1

    data = sorted(str(path) for path in options.build.rglob("*.dat"))
    info = options.build / "coverage.info"
    if not run(["verilator_coverage", "--write-info", str(info)] + data,
               options.build / "logs" / "merge.log") or not info.is_file():
        print(f"coverage: merge failed, see {options.build}/logs/merge.log")
        return 1

    # A file without procedural blocks (the package, the top's wiring) has no
    # line coverage points; any other file without data was never run.
    files = parse_info(info)
    rtl = {f"rtl/{path.name}" for path in Path("rtl").glob("*.sv")}
    absent = sorted(rtl - set(files))
    procedural = re.compile(r"^\s*always(_ff|_comb|_latch)?\b", re.M)
    pointless = [name for name in absent if not procedural.search(Path(name).read_text(encoding="utf-8"))]
    absent = [name for name in absent if name not in pointless]
    if pointless:
        print("coverage: no coverage points in " + " ".join(pointless))
    if absent:
        print("coverage: no data for " + " ".join(absent))
        return 1

    line_rate, branch_rate, _ = report(files, excluded, options)
    known = known_misses()
    status = 0

    # cover points of the test plan, written by every top-level test
    hits, missing = cover_points(options, make_value(options, "TOP_TESTS"))
    if missing:
        print("coverage: no cover point file from " + " ".join(missing))
        status = 1
    if not hits:
        print("coverage: no cover points were reported")
        status = 1
    for name in cover_report(hits, options):
        point = f"cover.{name}"
        if point in known:
            print(f"KNOWN  {point}: never hit (listed in {KNOWN_FAILURES})")
        else:
            print(f"FAIL   {point}: never hit")
            status = 1
    for kind, rate in (("line", line_rate), ("branch", branch_rate)):
        if rate >= options.threshold:
            continue
        name = f"coverage.{kind}"
        if name in known:
            print(f"KNOWN  {name}: {rate:.1f}% against {options.threshold:.0f}% "
                  f"(listed in {KNOWN_FAILURES})")
        else:
            print(f"FAIL   {name}: {rate:.1f}% against {options.threshold:.0f}%")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
