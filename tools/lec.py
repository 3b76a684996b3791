#!/usr/bin/env python3
# ============================================================================
# lec.py: eqcheck of a netlist against its RTL
# ============================================================================
import argparse
import json
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

# Findings of the reference that make an X of the RTL a don't-care value.
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def expect_differ(work, status, points_file):
    # A planted fault passes only as a refutation that names its point.
    points = {line.strip() for line in points_file.read_text().splitlines() if line.strip()}
    if status != 1:
        meaning = {0: "equivalent", 2: "no answer"}.get(status, "refused or could not run")
        print(f"lec: FAIL, eqcheck exit {status} ({meaning}) where a difference was planted")
        return 1
    try:
        report = json.loads((work / "report.json").read_text())
        verdict = report["verdict"]
        differences = report["comparison"]["differences"]
        seconds = report["resources"]["wall_s"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"lec: FAIL, report.json not read ({error})")
        return 1
    named = {item.get("golden") for item in differences} | {item.get("candidate")
                                                           for item in differences}
    for item in differences:
        print(f"lec: differs at {item.get('golden')} in frame {item.get('frames')}")
    if verdict != "NOT-EQUIVALENT" or not differences:
        print(f"lec: FAIL, verdict {verdict} with {len(differences)} differences")
        return 1
    if points and not points & named:
        print(f"lec: FAIL, the planted point {', '.join(sorted(points))} is not among them")
        return 1
    print(f"lec: pass, the faulted netlist was refuted in {seconds:.0f} s")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", default="gatesyn")
    parser.add_argument("--check", default="eqcheck")
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--stages", type=Path)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--expect-differ", type=Path,
                        help="file of compare points, one of which must be refuted")
    args = parser.parse_args()

    for command in (args.synth, args.check):
        if shutil.which(command) is None:
            print(f"lec: {command} is not on PATH")
            return 1
    if not args.netlist.is_file():
        print(f"lec: netlist {args.netlist} is missing")
        return 1

    # eqcheck refuses links and inputs in its own folder, so it runs in the
    # resolved work folder with every input one folder below.
    work = args.work.resolve()
    inputs = work / "in"
    if work.exists():
        shutil.rmtree(work)
    inputs.mkdir(parents=True)
    shutil.copy(args.netlist, inputs / "net.v")
    hints = []
    if args.stages is not None:
        if not args.stages.is_dir():
            print(f"lec: stages folder {args.stages} is missing")
            return 1
        shutil.copytree(args.stages, inputs / "stages")
        hints = ["in/stages"]

    # reference
    reference = [args.synth, "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
                 "--findings", str(inputs / "findings.txt"), "-f", args.file_list]
    for lib in args.lib:
        reference += ["--lib", lib]
    for param in args.param:
        reference += ["-G", param]
    with open(work / "ref.log", "w") as log:
        status = subprocess.run(reference, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not (inputs / "ref.v").is_file():
        print(f"lec: the reference was not written (exit {status}), see {work / 'ref.log'}")
        return 1

    findings = (inputs / "findings.txt").read_text().split("\n")
    kinds = {line.split()[0] for line in findings if line.strip()}
    if "stop" in kinds:
        print(f"lec: the reference stopped, see {inputs / 'findings.txt'}")
        return 1
    golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"

    # job
    # With several clocks the control rule is off, so glitches on clocks and
    # clears and the clock crossings are not checked.
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
        f"control_rule: {'off' if len(args.clock) > 1 else 'on'}",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        "report_json: report.json",
        "log_file: check.log",
    ]
    if hints:
        job.append(f"hints: {quoted(hints)}")
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    # The budget stops the search from inside. eqcheck runs in its own process
    # group, which is killed where it overruns the budget by far or the run is
    # interrupted.
    with open(work / "eqcheck.out", "w") as log:
        process = subprocess.Popen([args.check, "--config", "job.yaml"], cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=args.wall + 300)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            print(f"lec: FAIL, eqcheck was stopped after {args.wall + 300} s")
            return 1
        except KeyboardInterrupt:
            os.killpg(process.pid, signal.SIGKILL)
            raise
    lines = (work / "eqcheck.out").read_text().splitlines()
    print("\n".join(lines[-12:]))
    print(f"lec: golden_x {golden_x}, findings {', '.join(sorted(kinds)) or 'none'}")
    if args.expect_differ is not None:
        return expect_differ(work, status, args.expect_differ)
    if status != 0:
        meaning = {1: "not equivalent", 2: "no answer"}.get(status, "refused or could not run")
        print(f"lec: FAIL, eqcheck exit {status} ({meaning})")
        return 1
    print("lec: pass, the netlist is equivalent to the RTL")
    return 0


if __name__ == "__main__":
    sys.exit(main())
