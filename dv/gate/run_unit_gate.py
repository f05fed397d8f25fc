#!/usr/bin/env python3
"""Run unit tests on a routed netlist from unknown values, each beside its RTL run."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

PHYSICAL_ONLY = re.compile(r"^\s*(TAPCELL|FILLER|DECAP)\w*\s+\S+", re.MULTILINE)
MACRO = re.compile(r"^\s*(fakeram7|fakeregfile)_\w+\s+\S+", re.MULTILINE)
CELL = re.compile(r"^\s*\w+_ASAP7_75t_[RLS]\w*\s+\S+", re.MULTILINE)
FINISHED = re.compile(r"^finished at cycle (\d+)$", re.MULTILINE)
CHECKED = re.compile(r"^gate: control outputs checked in (\d+) cycles, (\d+) of them in reset$", re.MULTILINE)
TOOL_LINE = re.compile(r"warning|^#|^gate:", re.IGNORECASE)


def prepare_netlist(unit, source, target):
    if not source.is_file():
        raise RuntimeError(f"{source} is missing; run make pnr UNIT={unit} first")
    text = source.read_text()
    modules = re.findall(r"^module\s+(\S+?)\s*\(", text, re.MULTILINE)
    if modules != [unit]:
        raise RuntimeError(f"{source} holds the modules {modules}, want only {unit}")
    text = re.sub(rf"^module\s+{unit}\s*\(", f"module {unit}_netlist (", text, count=1, flags=re.MULTILINE)
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(text)
    return {
        "cells": len(CELL.findall(text)),
        "macros": len(MACRO.findall(text)),
        "physical": len(PHYSICAL_ONLY.findall(text)),
    }


def run(command, log_path, timeout):
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"# {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = None
    text = log_path.read_text(errors="replace").split("\n", 1)[1]
    return code, text, time.monotonic() - start


def verdict(code, text, timeout):
    if code is None:
        return f"timed out after {timeout} s"
    if code != 0:
        return f"exit code {code}"
    return run_tests.judge(text)


def testbench_lines(text):
    return [line for line in text.splitlines() if line.strip() and not TOOL_LINE.search(line)]


def gate_command(test, files, cells, netlist, precoder):
    template = os.environ.get("GATE_SIM_CMD")
    if not template:
        raise RuntimeError("GATE_SIM_CMD is not set (run make gate-unit)")
    return template.format(
        files=shlex.quote(files),
        cells=" ".join(shlex.quote(cell) for cell in cells),
        netlist=shlex.quote(str(netlist)),
        top=test.fields["top"],
        seed=test.fields.get("seed", "1"),
        params=run_tests.format_pairs(test.fields.get("params", ""), "SIM_PARAM"),
        defines=run_tests.format_pairs(f"SMO_GATE_PRECODER={precoder}", "SIM_DEFINE"),
        plusargs=test.fields.get("plusargs", ""),
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--precoder", required=True, choices=("0", "1"))
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--files", required=True, help="file list of the testbench around the netlist")
    parser.add_argument("--cells", required=True, help="cell model files, space-separated")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one gate run, s")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    cells = args.cells.split()
    missing = [cell for cell in cells if not Path(cell).is_file()]
    if not cells or missing:
        print(f"gate-unit: cell models missing: {' '.join(missing) or 'none given'}")
        return 1
    if not (ROOT / args.files).is_file():
        print(f"gate-unit: file list {args.files} is missing")
        return 1

    netlist = args.out / "netlist.v"
    try:
        counts = prepare_netlist(args.unit, args.netlist, netlist)
    except RuntimeError as error:
        print(f"gate-unit: {error}")
        return 1
    print(f"gate-unit {args.unit} ({args.build}): {counts['cells']} cells, {counts['macros']} macros on "
          f"their RTL models, {counts['physical']} tap, fill or decap cells")

    listed = {}
    for path in sorted((ROOT / "dv").glob("**/tests.list")):
        for test in run_tests.parse_list(path):
            listed.setdefault(test.name, test)

    status = 0
    summary = []
    for name in args.tests:
        test = listed.get(name)
        problem = None
        if test is None:
            problem = "not in any tests.list"
        elif test.problem or test.kind != "sim":
            problem = f"not a usable simulation entry ({test.origin})"
        elif test.fields.get("random_init"):
            problem = "takes a random start state, which a run from unknown values cannot honour"
        if problem:
            line = f"gate-unit {args.unit} {name}: failed, {problem}"
            print(line, flush=True)
            summary.append(line)
            status = 1
            continue

        workdir = args.out / name
        workdir.mkdir(parents=True, exist_ok=True)
        try:
            rtl_command = run_tests.sim_command(test, workdir, None)
            netlist_command = gate_command(test, args.files, cells, netlist, args.precoder)
        except RuntimeError as error:
            print(f"gate-unit: {error}")
            return 1

        rtl_code, rtl_text, rtl_seconds = run(rtl_command, args.out / f"{name}.rtl.log", 900)
        code, text, seconds = run(netlist_command, args.out / f"{name}.log", args.timeout)

        problems = []
        reason = verdict(code, text, args.timeout)
        if reason:
            problems.append(f"gate run: {reason}")
        rtl_reason = verdict(rtl_code, rtl_text, 900)
        if rtl_reason:
            problems.append(f"RTL run: {rtl_reason}")
        finished = FINISHED.search(text)
        rtl_finished = FINISHED.search(rtl_text)
        checked = CHECKED.search(text)
        if not finished:
            problems.append("no closing cycle in the gate log")
        if not checked or int(checked.group(1)) == 0:
            problems.append("no cycles checked for unknown outputs")
        if not rtl_reason and not reason and testbench_lines(text) != testbench_lines(rtl_text):
            problems.append("the testbench's lines differ from the RTL run's")

        cycles = finished.group(1) if finished else "?"
        rtl_cycles = rtl_finished.group(1) if rtl_finished else "?"
        figures = (f"{cycles} cycles (RTL {rtl_cycles}), {seconds:.0f} s (RTL {rtl_seconds:.1f} s), "
                   f"outputs checked in {checked.group(1) if checked else '?'} cycles, "
                   f"{checked.group(2) if checked else '?'} in reset")
        if problems:
            status = 1
            line = f"gate-unit {args.unit} {name}: failed, {'; '.join(problems)}; {figures}"
        else:
            line = f"gate-unit {args.unit} {name}: passed, {figures}"
        print(line, flush=True)
        summary.append(line)

    (args.out / "summary.txt").write_text("\n".join(summary) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
