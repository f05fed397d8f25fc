#!/usr/bin/env python3
"""Runs the proof of every row of proved_equivalent.tsv; a proof that fails, times out or cannot run fails the lot."""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

LOGS = ROOT / "build" / "formal"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these rows")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds allowed to each proof")
    args = parser.parse_args()

    try:
        rows = run_mutants.read_table(run_mutants.PROVED, run_mutants.PROOF_COLUMNS)
    except (OSError, ValueError) as error:
        print(f"equivalence proofs: {error}")
        print("0 passed, 1 failed")
        return 1
    if args.ids:
        missing = sorted(set(args.ids) - {row["id"] for row in rows})
        if missing:
            print(f"equivalence proofs: {' '.join(missing)} not in {run_mutants.PROVED.name}")
            print("0 passed, 1 failed")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]

    LOGS.mkdir(parents=True, exist_ok=True)
    # Controls that several rows share run once in this batch (prove_survivor.shared_control)
    controls = LOGS / "equivalence" / "controls"
    shutil.rmtree(controls, ignore_errors=True)
    os.environ["SMO_CONTROL_CACHE"] = str(controls)

    def prove(row):
        command = shlex.split(row["proof"])
        log = LOGS / f"equivalence_{row['id']}.log"
        start = time.monotonic()
        if not command:
            verdict = "no proof given"
        else:
            try:
                with open(log, "w") as out:
                    code = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                          timeout=args.timeout).returncode
                verdict = "PASS" if code == 0 else f"exit code {code}"
            except subprocess.TimeoutExpired:
                verdict = f"timed out after {args.timeout} s"
            except OSError as error:
                verdict = f"not run: {error}"
        return verdict, time.monotonic() - start, log

    # The proofs are independent and each runs on one core, so they run side by side
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(rows))) as pool:
        outcomes = list(pool.map(prove, rows))
    for row, (verdict, seconds, log) in zip(rows, outcomes):
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
        print(f"proved equivalent {row['id']}: {verdict} in {seconds:.0f} s ({row['proof']}, "
              f"log {log.relative_to(ROOT)})", flush=True)
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                if line.startswith(("mutant ", "control ")):
                    print(f"    {line}")
    if not rows:
        print("equivalence proofs: no row listed")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
