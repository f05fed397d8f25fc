#!/usr/bin/env python3
"""Deliberate test bugs in a copy of smo_idft: the bounded proof of its read fences must fail on each."""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
JOB = ROOT / "dv" / "formal" / "idft" / "idft.sby"
WORK = ROOT / "build" / "formal" / "idft_bugs"

# name, text in rtl/smo_idft.sv, its replacement
BUGS = [
    ("pass 2 reads ahead of the acknowledgements", "return $signed(count - mark) >= 0;", "return 1'b1;"),
    ("pass 2 reads with the last intermediate beat unacknowledged",
     "return $signed(count - mark) >= 0;", "return $signed(count - mark) >= -1;"),
    ("pass 1 reads without waiting for wr_idft_p1_done",
     "if (wr_idft_p1_done[slot_q] && tile_idft_idle && op_ready_q) begin",
     "if (tile_idft_idle && op_ready_q) begin"),
]


def main():
    original = (ROOT / "rtl" / "smo_idft.sv").read_text()
    job = JOB.read_text()
    failed_as_expected = 0
    for number, (name, text, bug) in enumerate(BUGS, start=1):
        folder = WORK / f"bug{number}"
        folder.mkdir(parents=True, exist_ok=True)
        if original.count(text) != 1:
            print(f"NOT APPLIED  {name}: the text is not in the RTL once")
            continue
        copy = folder / "smo_idft.sv"
        copy.write_text(original.replace(text, bug))
        # The job reads the copy in place of rtl/smo_idft.sv, everything else as committed
        text_job = re.sub(r"^rtl/smo_idft\.sv$", f"smo_idft.sv {copy}", job, flags=re.M)
        if text_job == job:
            sys.exit("planted_bugs.py: the job does not list rtl/smo_idft.sv")
        (folder / "idft.sby").write_text(text_job)
        run = subprocess.run(["sby", "-f", "--prefix", str(folder / "run"), str(folder / "idft.sby"), "fences_bmc"],
                             cwd=ROOT, capture_output=True, text=True)
        log = run.stdout + run.stderr
        (folder / "sby.log").write_text(log)
        done = re.search(r"DONE \((\w+)", log)
        verdict = done.group(1) if done else "no verdict"
        failed = re.findall(r"Assert failed in \S+: (\S+)", log)
        if verdict == "FAIL" and failed:
            failed_as_expected += 1
            print(f"caught       {name}: {', '.join(sorted(set(failed)))}")
        else:
            print(f"NOT CAUGHT   {name}: {verdict}")
    print("TEST PASSED" if failed_as_expected == len(BUGS) else
          f"TEST FAILED: {len(BUGS) - failed_as_expected} not caught")
    return 0 if failed_as_expected == len(BUGS) else 1


if __name__ == "__main__":
    sys.exit(main())
