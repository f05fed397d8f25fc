#!/usr/bin/env python3
"""Proves a drawn smo_seq mutant equivalent to the design with eqy, or reports that it is not."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import run_mutants  # noqa: E402

# smo_seq and what it instantiates; the bound checkers are left out
SOURCES = ["smo_pkg.sv", "smo_cmac_pkg.sv", "smo_seq_pkg.sv", "smo_fifo.sv", "smo_ram_1r1w.sv",
           "smo_seq_out.sv", "smo_seq_gram.sv", "smo_seq_prec.sv", "smo_seq_eng.sv", "smo_seq_issue.sv",
           "smo_seq.sv"]

# One partition per matched signal (all of its bits), so that every register
# of the design is a cut point and each cone is proved on its own. Left to
# itself eqy makes one partition per bit, some 28,000 of them.
CONFIG = """[gold]
read_slang --top smo_seq {gold}
prep -top smo_seq
memory_map
async2sync

[gate]
read_slang --top smo_seq {gate}
prep -top smo_seq
memory_map
async2sync

[partition *]
merge * \\1

[strategy sat]
use sat
depth {depth}
"""


def prove(mutant, depth, jobs):
    """True when eqy proves the mutated copy equivalent, False when it does not, None when it cannot run."""
    rows = [r for r in run_mutants.read_table(run_mutants.TABLE, run_mutants.COLUMNS) if r["id"] == mutant]
    if len(rows) != 1 or rows[0]["unit"] != "seq":
        print(f"equivalence: {mutant} is not a row of smo_seq in the mutant table")
        return None

    work = ROOT / "build" / "seq" / "equiv" / mutant
    if work.exists():
        shutil.rmtree(work)
    (work / "rtl").mkdir(parents=True)
    for name in SOURCES:
        shutil.copy(ROOT / "rtl" / name, work / "rtl" / name)
    problem = run_mutants.apply(dict(rows[0], file="rtl/" + Path(rows[0]["file"]).name), work)
    if problem:
        print(f"equivalence: {mutant} not applied, {problem}")
        return None

    gold = " ".join(str(ROOT / "rtl" / name) for name in SOURCES)
    gate = " ".join(str(work / "rtl" / name) for name in SOURCES)
    config = work / f"{mutant}.eqy"
    config.write_text(CONFIG.format(gold=gold, gate=gate, depth=depth))
    log = work / "eqy.log"
    with open(log, "w") as out:
        subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)],
                       cwd=work, stdout=out, stderr=subprocess.STDOUT)

    text = log.read_text()
    proved = "DONE (PASS" in text and "Successfully proved designs equivalent" in text
    refuted = "DONE (FAIL" in text and "Failed to prove equivalence of partition " in text
    print(f"equivalence {mutant}: {'proved' if proved else 'not proved'} (log {log.relative_to(ROOT)})")
    for line in text.splitlines():
        if "Failed to prove equivalence of partition " in line:
            print(f"  not proved: {line.split('partition ', 1)[1]}")
    if not proved and not refuted:
        print(f"equivalence: eqy did not finish on {mutant}")
        return None
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="row id in dv/mutants/mutants.tsv")
    parser.add_argument("--control", action="append", default=[],
                        help="a row that is not equivalent, which the same flow must fail to prove")
    parser.add_argument("--depth", type=int, default=2, help="induction depth of each partition")
    parser.add_argument("-j", "--jobs", type=int, default=8)
    args = parser.parse_args()

    for tool in ("eqy", "yosys"):
        if not shutil.which(tool):
            print(f"equivalence: {tool} is missing")
            return 1

    ok = prove(args.mutant, args.depth, args.jobs) is True
    for control in args.control:
        if prove(control, args.depth, args.jobs) is not False:
            print(f"equivalence: control {control} was not refuted")
            ok = False
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
