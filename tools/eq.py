#!/usr/bin/env python3
"""Equivalence check of one make synth netlist against its RTL, run by make eq."""

import argparse
import gzip
import re
import shutil
import subprocess
import sys
from pathlib import Path

# Checker exit codes
VERDICTS = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "the netlist is refused",
    4: "the job, a library or the reference is refused",
    5: "the checker could not run",
}

# Findings of the reference after which an x of the RTL may take any value
X_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def read_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#") or line.startswith("//"):
            continue
        if line.startswith("-") or line.startswith("+"):
            raise SystemExit(f"eq: {path} holds '{line}', which this script does not take")
        files.append(line)
    return files


def run(command, log):
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode


def needed_keys(hints_file):
    """Keys that the synthesis hints ask of the job, as written in their first comment lines."""
    keys = {}
    for line in hints_file.read_text(errors="replace").splitlines():
        if not line.startswith("#"):
            break
        match = re.match(r"#\s*the job needs (\w+):\s*(.+)$", line)
        if match:
            keys[match.group(1)] = Raw(match.group(2).strip())
    return keys


class Raw(str):
    """A value that goes into the job file as written."""


def yaml_value(value):
    if isinstance(value, Raw):
        return str(value)
    if isinstance(value, list):
        return "[" + ", ".join(yaml_value(item) for item in value) + "]"
    if isinstance(value, dict):
        return "{" + ", ".join(f"{key}: {yaml_value(item)}" for key, item in value.items()) + "}"
    if isinstance(value, int) or value in ("true", "false"):
        return str(value)
    return "'" + str(value).replace("'", "''") + "'"


def yaml_line(key, value):
    if key == "input_paths":
        return f"{key}:\n" + "".join(f"  - {yaml_value(item)}\n" for item in value)
    return f"{key}: {yaml_value(value)}\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--synth", required=True, help="folder of make synth")
    parser.add_argument("--netlist", help="netlist to check, if not that of make synth (a routed one)")
    parser.add_argument("--out", required=True, help="working folder of the check")
    parser.add_argument("--libs", required=True)
    parser.add_argument("--macros", default="")
    parser.add_argument("--params", default="")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--mode", choices=("replace", "reset"),
                        help="replace unless the hints hold moves, which need reset")
    parser.add_argument("--reset-cycles", type=int,
                        help="clock ticks for which the reset is held, in mode reset")
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=3)
    args = parser.parse_args()
    if args.reset_cycles is not None and args.mode != "reset":
        parser.error("--reset-cycles goes with --mode reset")
    if args.reset_cycles is not None and args.reset_cycles < 1:
        parser.error("--reset-cycles must be 1 or more")

    synth = Path(args.synth)
    netlist = Path(args.netlist) if args.netlist else synth / "netlist.v"
    stages = synth / "stages"
    hints = synth / "hints"
    for needed in (netlist, stages / "ladder.txt"):
        if not needed.exists():
            print(f"eq: {needed} is missing; run make synth (and make pnr) first", file=sys.stderr)
            return 5

    # The RTL must not be newer than the netlist
    sources = read_list(args.list)
    stale = [name for name in sources if Path(name).stat().st_mtime > netlist.stat().st_mtime]
    if stale:
        print(f"eq: {stale[0]} is newer than {netlist}; run make synth again", file=sys.stderr)
        return 5

    # The checker refuses linked paths and inputs in its own folder, so the
    # inputs go one folder below a fresh, fully resolved working folder.
    work = Path(args.out).resolve()
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copy(netlist, inputs / "net.v")
    shutil.copytree(stages, inputs / "stages")
    if hints.is_dir():
        shutil.copytree(hints, inputs / "hints")
    uses_moves = (hints / "moves").is_dir()

    # Libraries go in unpacked, beside the other inputs
    libs = []
    (inputs / "libs").mkdir()
    for lib in args.libs.split():
        source = Path(lib)
        name = source.name[:-3] if source.name.endswith(".gz") else source.name
        data = source.read_bytes()
        if data[:2] == b"\x1f\x8b":
            data = gzip.decompress(data)
        (inputs / "libs" / name).write_bytes(data)
        libs.append(f"in/libs/{name}")
    macros = args.macros.split()
    reference = [
        "gatesyn", "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
        "--findings", str(work / "findings.txt"), "--threads", str(args.threads),
    ]
    for lib in libs:
        reference += ["--lib", str(work / lib)]
    for macro in macros:
        reference += ["--blackbox", macro]
    for param in args.params.split():
        reference += ["-G", param]
    reference += [str(Path(name).resolve()) for name in sources]
    status = run(reference, work / "ref.log")
    if status != 0:
        print(f"eq: the reference could not be written (exit {status}), see {work / 'ref.log'}",
              file=sys.stderr)
        return 5

    findings = (work / "findings.txt").read_text(errors="replace").split("\n")
    kinds = {line.split()[0] for line in findings if line.strip() and not line.startswith("#")}
    if "stop" in kinds:
        print(f"eq: the reference stopped, see {work / 'findings.txt'}", file=sys.stderr)
        return 5

    job = {
        "input_paths": [["in/ref.v", "in/ref.v.boxes"], ["in/net.v", "in/ref.v.boxes"]],
        "verilog_design1_top": args.top,
        "verilog_design2_top": args.top,
        "liberty_files": libs,
        "mode": "replace",
        "golden_x": "dont_care" if kinds & X_KINDS else "free",
        "coarse_cells": "true",
        "clock": [args.clock],
        "hints": ["in/hints" if hints.is_dir() else "in/stages"],
        "report_json": "report.json",
        "log_file": "eq.log",
        "budget_wall_s": args.budget,
        "threads": args.threads,
    }
    if uses_moves:
        job["mode"] = "reset"
        job["reset"] = {args.reset: 0}
    hints_file = inputs / ("hints" if hints.is_dir() else "stages") / "hints.lec"
    for key, value in needed_keys(hints_file).items():
        job[key] = value

    # A mode named on the command line wins over the hints
    if args.mode:
        job["mode"] = args.mode
    if args.mode == "reset":
        job["reset"] = {args.reset: 0}
        if args.reset_cycles is not None:
            job["reset_cycles"] = args.reset_cycles
        if "reset_cycles" not in job:
            print("eq: mode reset needs --reset-cycles", file=sys.stderr)
            return 5
    (work / "job.yaml").write_text(
        "".join(yaml_line(key, value) for key, value in job.items()))

    checker = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (work / "eqcheck.out").write_text(checker.stdout)
    tail = [line for line in checker.stdout.splitlines() if line.strip()][-3:]
    for line in tail:
        print(line)
    verdict = VERDICTS.get(checker.returncode, "an unknown exit code")
    held = ""
    if "reset_cycles" in job:
        cycles = str(job["reset_cycles"])
        held = f", {args.reset} held {cycles} cycle{'' if cycles == '1' else 's'}"
    print(f"eq {args.top}: mode {job['mode']}{held}, exit {checker.returncode}, {verdict} "
          f"(log {work / 'eqcheck.out'})")
    return 0 if checker.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
