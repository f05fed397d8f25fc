#!/usr/bin/env python3
"""Proves a drawn smo_seq mutant equivalent to the design with a SymbiYosys miter, or reports that it is not."""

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

# Both copies are flattened apart, so that a changed submodule cannot stand in for the design's own. The
# miter asserts every output equal for every input sequence, reset included, from equal initial registers.
# ABC first merges the registers that latch correspondence shows equal, which for an equivalent change is
# nearly all of them, and PDR proves what is left. A constant select out of range is an error in the
# frontend, so the changed copy alone is read with it lowered to a warning (m51 widens a part-select by one).
CONFIG = """[options]
mode prove
timeout {timeout}

[engines]
abc lcorr; pdr

[script]
read_slang --top smo_seq {gold}
prep -flatten -top smo_seq
memory_map
opt -fast
rename smo_seq gold
design -stash gold
read_slang --top smo_seq -Wno-error=range-oob {gate}
prep -flatten -top smo_seq
memory_map
opt -fast
rename smo_seq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
"""


def prove(mutant, timeout, folder):
    """True when the miter proves the mutated copy equivalent, False when it finds a trace, None otherwise."""
    rows = [r for r in run_mutants.read_table(run_mutants.TABLE, run_mutants.COLUMNS) if r["id"] == mutant]
    if len(rows) != 1 or rows[0]["unit"] != "seq":
        print(f"equivalence: {mutant} is not a row of smo_seq in the mutant table")
        return None

    work = folder / mutant
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        (work / side).mkdir(parents=True)
        for name in SOURCES:
            shutil.copy(ROOT / "rtl" / name, work / side / name)
    # The row names its file under rtl/; here the changed copy lives under gate/
    problem = run_mutants.apply(dict(rows[0], file="gate/" + Path(rows[0]["file"]).name), work)
    if problem:
        print(f"equivalence: {mutant} not applied, {problem}")
        return None

    config = work / f"{mutant}.sby"
    config.write_text(CONFIG.format(timeout=timeout,
                                    gold=" ".join(f"gold/{name}" for name in SOURCES),
                                    gate=" ".join(f"gate/{name}" for name in SOURCES)))
    log = work / "sby.log"
    with open(log, "w") as out:
        subprocess.run(["sby", "-f", config.name], cwd=work, stdout=out, stderr=subprocess.STDOUT)

    status_file = work / mutant / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    print(f"equivalence {mutant}: {status} (log {log.relative_to(ROOT)})")
    if status == "PASS":
        return True
    if status == "FAIL":
        return False
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="row id in dv/mutants/mutants.tsv")
    parser.add_argument("--control", action="append", default=[],
                        help="a row that is not equivalent, which the same flow must refute")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds allowed to each miter")
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-abc"):
        if not shutil.which(tool):
            print(f"equivalence: {tool} is missing")
            return 1

    # make formal runs every waiver's proof at once, and two of them may name the same control, so each
    # proof keeps its controls in a folder of its own
    folder = ROOT / "build" / "seq" / "equiv" / args.mutant
    ok = prove(args.mutant, args.timeout, folder) is True
    for control in args.control:
        if prove(control, args.timeout, folder) is not False:
            print(f"equivalence: control {control} was not refuted")
            ok = False
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
