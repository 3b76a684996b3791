#!/usr/bin/env python3
# ============================================================================
# run_tests.py: regression runner for unit and top-level tests
# ============================================================================
import argparse
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

PASS_LINE = re.compile(r"^TEST PASSED \S+\s*$", re.MULTILINE)
KNOWN_FAILURES = Path("dv/known_failures.txt")
HEADER_CHECK = Path("dv/scripts/check_header.py")
FCS_TABLE = Path("dv/unit/agr_fcs/advance_table.py")
MODEL_MAKEFILE = Path("dv/top/model/model.mk")
TOP_MAKEFILE = Path("dv/top/top.mk")


# ============================================================================
# Test records
# ============================================================================
@dataclass
class Test:
    name: str
    command: list
    build: list = field(default_factory=list)  # shared by several tests, or a check
    setup: list = field(default_factory=list)  # this test's own build, always run
    folder: Path = None  # made before the test's own build
    missing: str = ""


@dataclass
class Result:
    name: str
    status: str  # pass, fail, build, timeout, missing
    seconds: float = 0.0
    detail: str = ""
    log: Path = None


# ============================================================================
# Discovery
# ============================================================================
def unit_seeds(folder):
    seeds_file = folder / "seeds.txt"
    if not seeds_file.is_file():
        return [1]
    text = re.sub(r"#.*", "", seeds_file.read_text(encoding="utf-8"))
    return [int(word) for word in text.split()] or [1]


def design_modules(files):
    """Modules declared in the RTL sources of a file list (not the testbench)."""
    modules = []
    if not files.is_file():
        return modules
    for word in re.sub(r"//.*", "", files.read_text(encoding="utf-8")).split():
        path = Path(word)
        if word.startswith(("-", "+")) or not word.startswith("rtl/") or not path.is_file():
            continue
        text = re.sub(r"//.*", "", path.read_text(encoding="utf-8", errors="replace"))
        modules += re.findall(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", text, re.M)
    return modules


def random_init(options, seed, modules):
    """Simulator options that draw the design's start state from the seed."""
    if not options.random_init:
        return []
    words = [word.replace("{seed}", str(seed)) for word in options.random_init]
    for module in modules:
        words += [word.replace("{module}", module) for word in options.random_module]
    return words


def unit_tests(options):
    tests = []
    for bench in sorted(Path("dv/unit").glob("*/tb_*.sv")):
        folder = bench.parent
        files = folder / "files.f"
        top = bench.stem
        modules = design_modules(files)
        for seed in unit_seeds(folder):
            test = Test(
                name=f"{top}.seed{seed}",
                command=options.sim + ["-f", str(files), "--top", top, f"+seed={seed}"]
                + random_init(options, seed, modules),
                build=options.sim + ["--lint-only", "-f", str(files), "--top", top],
            )
            if not files.is_file():
                test.missing = f"{files} is missing"
            elif options.random_init and not modules:
                test.missing = f"no design module found in the RTL of {files}"
            tests.append(test)

        # plain Verilator, which measures coverage, must run every testbench too
        objects = options.build / "verilator" / top
        test = Test(
            name=f"{top}.verilator",
            command=[str(objects / f"V{top}"), "+seed=1"],
            folder=objects,
            setup=options.verilator + ["--binary", "--timing", "--assert", "-Wno-fatal",
                                       "-j", str(max(1, options.jobs)), "-f", str(files),
                                       "--top-module", top, "-Mdir", str(objects)],
        )
        if not files.is_file():
            test.missing = f"{files} is missing"
        tests.append(test)
    return tests


def make_words(options, *goals):
    return options.make + ["--no-print-directory", "-s", *goals]


def top_tests(options):
    tests = [Test(name="check_header", command=[sys.executable, str(HEADER_CHECK)])]
    if not HEADER_CHECK.is_file():
        tests[-1].missing = f"{HEADER_CHECK} is missing"

    tests.append(Test(name="fcs_table", command=[sys.executable, str(FCS_TABLE), "--check"]))
    if not FCS_TABLE.is_file():
        tests[-1].missing = f"{FCS_TABLE} is missing"

    tests.append(Test(name="model_selftest", command=make_words(options, "model-selftest")))
    if not MODEL_MAKEFILE.is_file():
        tests[-1].missing = f"{MODEL_MAKEFILE} is missing"

    if not TOP_MAKEFILE.is_file():
        tests.append(Test(name="top", command=[], missing=f"{TOP_MAKEFILE} is missing"))
        return tests

    # top.mk lists its tests in TOP_TESTS, builds once by top-build and runs
    # each test by top-test-NAME
    listing = subprocess.run(make_words(options, "print-TOP_TESTS"), capture_output=True,
                             text=True, check=False)
    names = listing.stdout.split()
    if listing.returncode != 0 or not names:
        tests.append(Test(name="top", command=[],
                          missing=f"no TOP_TESTS from {TOP_MAKEFILE}: {listing.stderr.strip()}"))
        return tests
    for name in names:
        tests.append(Test(name=f"top.{name}", command=make_words(options, f"top-test-{name}"),
                          build=make_words(options, "top-build")))

    # and a few of them, by top-verilator-NAME, under plain Verilator
    listing = subprocess.run(make_words(options, "print-TOP_VERILATOR_TESTS"),
                             capture_output=True, text=True, check=False)
    names = listing.stdout.split()
    if listing.returncode != 0 or not names:
        tests.append(Test(name="top.verilator", command=[],
                          missing=f"no TOP_VERILATOR_TESTS from {TOP_MAKEFILE}: "
                          f"{listing.stderr.strip()}"))
        return tests
    for name in names:
        tests.append(Test(name=f"top.verilator.{name}",
                          command=make_words(options, f"top-verilator-{name}"),
                          build=make_words(options, "top-build-verilator")))
    return tests


def read_known_failures():
    known = {}
    if not KNOWN_FAILURES.is_file():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text(encoding="utf-8").splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            sys.exit(f"{KNOWN_FAILURES}:{number}: {words[0]} has no reason")
        known[words[0]] = words[1]
    return known


# ============================================================================
# Running
# ============================================================================
def run_logged(command, log, timeout):
    """Returns the exit code, or None after a time-out."""
    with open(log, "w", encoding="utf-8") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        try:
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            handle.write(f"{error}\n")
            return 127
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # make and the simulators start children of their own
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_test(test, options, check_build=False, builds=None):
    log = options.logs / f"{test.name}.log"
    start = time.monotonic()

    def result(status, detail=""):
        return Result(test.name, status, time.monotonic() - start, detail, log)

    if test.missing:
        return result("missing", test.missing)

    # a shared build runs once for all the tests that wait on it
    shared = builds.get(tuple(test.build)) if builds else None
    if shared is not None:
        failure = shared.result()
        if failure:
            return Result(test.name, "build", time.monotonic() - start, failure[0], failure[1])

    if test.folder is not None:
        test.folder.mkdir(parents=True, exist_ok=True)
    own_build = test.setup or (test.build if check_build and shared is None else [])
    if own_build:
        build_log = options.logs / f"{test.name}.build.log"
        code = run_logged(own_build, build_log, options.build_timeout)
        if code is None:
            return result("timeout", f"build ran past {options.build_timeout} s")
        if code != 0:
            return Result(test.name, "build", time.monotonic() - start,
                          f"build exit code {code}", build_log)

    code = run_logged(test.command, log, options.timeout)
    if code is None:
        return result("timeout", f"ran past {options.timeout} s")
    if code != 0:
        return result("fail", f"exit code {code}")
    if not PASS_LINE.search(log.read_text(encoding="utf-8", errors="replace")):
        return result("fail", "no TEST PASSED line")
    return result("pass")


def shared_build(build, options):
    """Returns None, or the reason and log of a failed build."""
    log = options.logs / ("build_" + re.sub(r"\W+", "_", build[-1]) + ".log")
    code = run_logged(list(build), log, options.build_timeout)
    if code == 0:
        return None
    return (f"build step '{build[-1]}' "
            + ("timed out" if code is None else f"exit code {code}"), log)


def start_builds(tests, options, pool):
    """Starts each shared build step once; the tests that need one wait on it."""
    builds = {}
    for build in sorted({tuple(test.build) for test in tests if test.build and not test.missing}):
        if build[:len(options.sim)] == tuple(options.sim):
            continue
        builds[build] = pool.submit(shared_build, build, options)
    return builds


def tail(path, lines=15):
    if path is None or not path.is_file():
        return ""
    text = path.read_text(encoding="utf-8", errors="replace").splitlines()
    return "\n".join("    " + line for line in text[-lines:])


# ============================================================================
# Main
# ============================================================================
def parse_arguments(argv=None):
    parser = argparse.ArgumentParser(description="Runs the unit and top-level tests.")
    parser.add_argument("--sim", default=os.environ.get("SIM", ""),
                        help="simulator command for the unit testbenches")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"),
                        help="plain Verilator, which also runs every unit testbench")
    parser.add_argument("--random-init", default="",
                        help="simulator options for a random start state of the design, "
                        "with {seed} for the seed of the run")
    parser.add_argument("--random-module", default="",
                        help="simulator options naming one design module of that start "
                        "state, with {module} for its name")
    parser.add_argument("--build", type=Path, default=Path("build"),
                        help="folder of the runner's own builds")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build step")
    parser.add_argument("--logs", type=Path, default=Path("build/tests"))
    parser.add_argument("--only", action="append", default=[],
                        help="run only the tests whose names match this pattern (repeatable)")
    parser.add_argument("--check-build", action="store_true",
                        help="build each unit testbench apart first, so that a build error "
                        "is told from a failure")
    parser.add_argument("--results", type=Path, help="also write 'name status' lines here")
    parser.add_argument("--list", action="store_true", help="print the test names and stop")
    options = parser.parse_args(argv)
    options.sim = shlex.split(options.sim)
    options.make = shlex.split(options.make)
    options.verilator = shlex.split(options.verilator)
    options.random_init = shlex.split(options.random_init)
    options.random_module = shlex.split(options.random_module)
    return options


def collect(options):
    tests = unit_tests(options) + top_tests(options)
    if options.only:
        tests = [test for test in tests
                 if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in options.only)]
    return tests


def main(argv=None):
    options = parse_arguments(argv)
    if not options.sim:
        sys.exit("run_tests: no simulator command (--sim or SIM)")
    options.logs.mkdir(parents=True, exist_ok=True)

    known = read_known_failures()
    tests = collect(options)
    if options.list:
        print("\n".join(test.name for test in tests))
        return 0
    if not tests:
        print("run_tests: no test found")
        print("0 passed, 1 failed")
        return 1

    # tools the tests cannot run without
    for command in (options.sim, options.make, options.verilator):
        if command and shutil.which(command[0]) is None:
            for test in tests:
                if command in (test.command[:len(command)], test.setup[:len(command)]):
                    test.missing = f"{command[0]} is not on PATH"

    # Own builds start first, as they are the longest. The tests that wait on
    # a shared build come last, so their wait holds few workers.
    tests.sort(key=lambda test: (not test.setup, bool(test.build) and
                                 test.build[:len(options.sim)] != options.sim))
    with ThreadPoolExecutor(max_workers=4) as build_pool, \
            ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        builds = start_builds(tests, options, build_pool)
        results = list(pool.map(
            lambda test: run_test(test, options, options.check_build, builds), tests))
    if options.results:
        options.results.write_text("".join(f"{result.name} {result.status}\n"
                                           for result in results), encoding="utf-8")

    passed = failed = known_count = 0
    for result in sorted(results, key=lambda item: item.name):
        if result.status == "pass":
            passed += 1
            note = "  (listed as known failure)" if result.name in known else ""
            print(f"PASS   {result.name:<40} {result.seconds:7.1f} s{note}")
            continue
        if result.name in known:
            known_count += 1
            print(f"KNOWN  {result.name:<40} {result.detail}: {known[result.name]}")
            continue
        failed += 1
        if result.status == "missing":
            print(f"FAIL   {result.name:<40} cannot run: {result.detail}")
            continue
        print(f"FAIL   {result.name:<40} {result.status}: {result.detail} ({result.log})")
        print(tail(result.log))

    if known_count:
        print(f"{known_count} known failures, listed in {KNOWN_FAILURES}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
