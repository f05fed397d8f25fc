#!/usr/bin/env python3
"""Proves a one-line change of smo_jobq_gen equivalent at the module's ports, or shows the miter can fail."""

import argparse
import importlib.util
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
HERE = Path(__file__).resolve().parent
WORK = ROOT / "build" / "jobq" / "formal"
GEN = "rtl/smo_jobq_gen.sv"
TASKS = ("uplink", "precoder")

# Changes that are not equivalent: the miter must find a trace for each
MITER_CHECKS = [
    {"id": "check_first_cmd", "file": GEN, "line": "0",
     "old": "first_cmd_q   <= 1'b1;", "new": "first_cmd_q   <= 1'b0;"},
    {"id": "check_active_reset", "file": GEN, "line": "0",
     "old": "active_q      <= 1'b0;", "new": "active_q      <= 1'b1;"},
]


def load_runner():
    spec = importlib.util.spec_from_file_location("run_mutants", ROOT / "dv" / "mutants" / "run_mutants.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def prove(row, runner, work):
    """Runs the miter for one change; returns the status word of the run."""
    folder = work / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "rtl").mkdir(parents=True)
    shutil.copy(ROOT / GEN, folder / GEN)
    problem = runner.apply(row, folder)
    if problem:
        print(f"{row['id']}: {problem}")
        return "ERROR"
    changed = (folder / GEN).read_text()
    if changed == (ROOT / GEN).read_text():
        print(f"{row['id']}: the change left the file as it was")
        return "ERROR"
    renamed = changed.replace("module smo_jobq_gen\n", "module smo_jobq_gen_changed\n", 1)
    if renamed == changed:
        print(f"{row['id']}: module header not found")
        return "ERROR"
    (folder / "smo_jobq_gen_changed.sv").write_text(renamed)
    for source in ("rtl/smo_pkg.sv", "rtl/smo_jobq_pkg.sv", GEN):
        shutil.copy(ROOT / source, folder)
    shutil.copy(HERE / "smo_jobq_gen_miter.sv", folder)
    shutil.copy(HERE / "smo_jobq_gen_miter.sby", folder)

    with open(folder / "sby.log", "w") as log:
        result = subprocess.run(["sby", "-f", "smo_jobq_gen_miter.sby"], cwd=folder, stdout=log,
                                stderr=subprocess.STDOUT)
    # One task per build; the change gets a status only when both tasks agree
    statuses = []
    for task in TASKS:
        status_file = folder / f"smo_jobq_gen_miter_{task}" / "status"
        statuses.append(status_file.read_text().split()[0] if status_file.exists() else "ERROR")
    status = statuses[0] if len(set(statuses)) == 1 else "MIXED"
    if status == "PASS" and result.returncode != 0:
        status = "ERROR"
    detail = ", ".join(f"{task} {task_status}" for task, task_status in zip(TASKS, statuses))
    print(f"{row['id']}: {status} ({detail}; sby exit {result.returncode}, "
          f"log {(folder / 'sby.log').relative_to(ROOT)})")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows of dv/mutants/mutants.tsv to prove equivalent")
    parser.add_argument("--check", action="store_true", help="also run the changes the miter must refute")
    args = parser.parse_args()

    runner = load_runner()
    rows = {row["id"]: row for row in runner.read_table(runner.TABLE, runner.COLUMNS)}
    # Waiver proofs run side by side in make formal, and each would run the same refuted changes, so every
    # call keeps its miters in a folder named after its rows
    work = WORK / ("_".join(args.ids) or "check")
    failed = 0
    for row_id in args.ids:
        row = rows.get(row_id)
        if row is None or row["file"] != GEN:
            print(f"{row_id}: not a row on {GEN}")
            failed += 1
        elif prove(row, runner, work) != "PASS":
            failed += 1
    if args.check:
        for row in MITER_CHECKS:
            if prove(row, runner, work) != "FAIL":
                print(f"{row['id']}: the miter did not refute a change that is not equivalent")
                failed += 1
    if not args.ids and not args.check:
        print("nothing to run")
        failed += 1
    print("equivalence: " + ("all as expected" if failed == 0 else f"{failed} not as expected"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
