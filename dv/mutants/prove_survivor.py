#!/usr/bin/env python3
"""Proves a surviving mutant equivalent to the design with eqy, and shows that the same job refutes a control."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import io
import json
import os
import shutil
import signal
import subprocess
import sys
import tarfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

WORK = ROOT / "build" / "formal" / "equivalence"

# The submodules that a unit's rows do not touch are read as black boxes on both sides. Their inputs are still
# compared and their outputs are free, so a proof holds whatever the boxes do. Each control lies in a kept module.
UNITS = {
    "seq": {"top": "smo_seq", "boxed": ["smo_seq_eng", "smo_seq_out"]},
    "jobq": {"top": "smo_jobq", "boxed": ["smo_ram_1r1w"]},
    "ldl": {"top": "smo_ldl", "boxed": ["smo_ldl_prog", "smo_ldl_lanes", "smo_ldl_clamp", "smo_ldl_recip",
                                        "smo_ldl_whiten", "smo_ldl_service", "smo_ldl_gram", "smo_ldl_ctrl"]},
    "rd_dma": {"top": "smo_rd_dma", "boxed": ["smo_rd_dma_issue", "smo_ram_1r1w"]},
    "demap": {"top": "smo_demap", "boxed": [], "builds": ["both"]},
    "idft_rd": {"top": "smo_idft_rd", "boxed": [], "builds": ["both"]},
    "idft_phase": {"top": "smo_idft_phase", "boxed": [], "builds": ["both"]},
    "wr_dma_tp": {"top": "smo_wr_dma_tp", "boxed": []},
    "wr_dma": {"top": "smo_wr_dma_pack", "boxed": [], "builds": ["both"]},
}

# Rows that need less than the whole unit. The job queue's generator and validator are both large, so each row
# boxes the one it does not touch. The top of smo_ldl holds wide banks that took over ten minutes to turn into
# gates, so m56 is proved on smo_ldl_out, which smo_ldl instantiates once. Equal ports there give an equal smo_ldl,
# and as smo_ldl_out has no PRECODER parameter one job covers both builds, as for smo_demap, smo_idft_rd and
# smo_idft_phase. The read DMA keeps its reorder buffer, where its control m08 lies, and boxes only its RAM.
# The write DMA's rows lie in its packer, which is proved on its own, as it too has no PRECODER parameter.
# unmatched lists nets that the row changes where the change is never seen. eqy would otherwise compare them
# directly, so they are left unmatched and the proof has to show that the difference stays hidden. correspondence
# swaps ABC's latch correspondence for signal correspondence (scorr) where the unmatched register keeps every
# register pair that depends on it from being inductive, and only an internal signal pairs up.
# m105 changes the address and length that smo_idft_rd sends with an empty request, which differ at its port, so
# it is proved together with their only reader, the read DMA's planner, in a scope of its own (extra names its
# file). The planner reads them only from a request that is not empty.
ROWS = {
    "m14": {"boxed": ["smo_ram_1r1w", "smo_jobq_val"], "unmatched": ["u_gen.first_cmd_q", "u_gen.prb_cmd"]},
    "m42": {"boxed": ["smo_ram_1r1w", "smo_jobq_gen"], "unmatched": ["val_req_grant", "u_val.val_req_grant"]},
    "m56": {"top": "smo_ldl_out", "boxed": [], "builds": ["both"]},
    "m68": {"unmatched": ["row_q", "next_row", "rows"]},
    "m80": {"unmatched": ["u_plan.cur_phase2_q"]},
    "m92": {"unmatched": ["tok_offer_q"], "correspondence": "scorr"},
    "m105": {"top": "smo_idft_rd_plan_scope", "extra": ["dv/mutants/scopes/smo_idft_rd_plan_scope.sv"],
             "builds": ["uplink", "precoder"],
             "unmatched": ["req", "u_rd.req_q", "u_rd.idft_rd_req", "u_rd.beats", "u_plan.idft_rd_scr_req",
                           "u_plan.emit_req"]},
}

# Every matched net and port of the unit is grouped into one partition. One partition per net bit made thousands
# of small jobs, each paying the start-up of the prover. Merging them with a partition name instead crashes the
# partitioner once black boxes are present. eqy's buffers on every named net are left out, which cut the time
# of a job queue job by about a third, most of it spent turning the model into gates. A trace found by PDR is not
# replayed into a waveform, because that replay took longer than the proof on the job queue. The counterexample
# itself stays in the work folder.
CONFIG = """[options]
insbuf off

[gold]
read_slang --top {top} {parameters} {boxes} {gold}
prep -top {top}
setundef -init -zero

[gate]
read_slang --top {top} {parameters} {boxes} -Wno-error=range-oob {gate}
prep -top {top}
setundef -init -zero

[match {top}]
{unmatched}

[collect *]
group *

[strategy pdr]
use sby
engine abc {correspondence}; pdr
xprop off
option vcd off
timeout {timeout}
"""


def sources():
    """The RTL of the uplink file list without the bound checkers, and the macro models."""
    names = []
    for listing in ("rtl/smo_uplink.f", "rtl/macros/macros.f"):
        for line in (ROOT / listing).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith(("#", "-", "+")) and not line.endswith(("_chk.sv", "_chk_pkg.sv")):
                names.append(line)
    return names


def extract_rtl(target, extra=()):
    """rtl/ and the scope's own files as committed, or as they lie where there is no repository."""
    target.mkdir(parents=True)
    if (ROOT / ".git").exists():
        archive = subprocess.run(["git", "archive", "--format=tar", "HEAD", "rtl", *extra], cwd=ROOT,
                                 capture_output=True, check=True).stdout
        with tarfile.open(fileobj=io.BytesIO(archive)) as tar:
            tar.extractall(target, filter="data")
    else:
        shutil.copytree(ROOT / "rtl", target / "rtl")
        for name in extra:
            (target / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy(ROOT / name, target / name)


def reads_file(netlist, name):
    """True when a cell of the elaborated design comes from the file, so the file lies outside every black box."""
    if not netlist.exists():
        return False
    source = None
    for line in netlist.read_text().splitlines():
        line = line.strip()
        if line.startswith("attribute \\src "):
            source = line.split('"')[1]
        elif line.startswith("cell ") and source and source.startswith(name + ":"):
            return True
        elif not line.startswith("attribute "):
            source = None
    return False


def partition_verdicts(workdir):
    """The last strategy status of each partition, as eqy's make targets left them."""
    verdicts = {}
    targets = workdir / "summary_targets.list"
    if not targets.exists():
        return verdicts
    for line in targets.read_text().split():
        status = workdir / line
        words = status.read_text().split() if status.exists() else []
        verdicts[line.split("/")[1]] = words[0] if words else "ERROR"
    return verdicts


def run_eqy(row, folder, precoder, timeout, scope):
    """Runs one eqy job of the row against the committed design; returns PASS, FAIL or why it decided nothing."""
    if folder.exists():
        shutil.rmtree(folder)
    extract_rtl(folder / "gold", scope.get("extra", []))
    shutil.copytree(folder / "gold", folder / "gate")
    problem = run_mutants.apply(row, folder / "gate")
    if problem:
        return f"not applied, {problem}", 0.0
    changed = (folder / "gate" / row["file"]).read_text()
    if changed == (folder / "gold" / row["file"]).read_text():
        return "not applied, the file did not change", 0.0

    names = sources() + scope.get("extra", [])
    unmatched = []
    for net in scope.get("unmatched", []):
        unmatched += [f"gold-nomatch {net}", f"gate-nomatch {net}"]
    (folder / "job.eqy").write_text(CONFIG.format(
        top=scope["top"], parameters="" if precoder is None else f"-G PRECODER={int(precoder)}",
        boxes=" ".join(f"--blackboxed-module {name}" for name in scope["boxed"]),
        gold=" ".join(f"gold/{name}" for name in names), gate=" ".join(f"gate/{name}" for name in names),
        unmatched="\n".join(unmatched), timeout=timeout, correspondence=scope.get("correspondence", "lcorr")))

    # eqy runs in a session of its own, so that a time-out also stops its make, sby and prover processes, which
    # would otherwise run on after eqy itself is killed
    start = time.monotonic()
    try:
        with open(folder / "eqy.log", "w") as log:
            process = subprocess.Popen(["eqy", "-f", "-d", "eqy", "job.eqy"], cwd=folder, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                code = process.wait(timeout=timeout + 600)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "eqy timed out", time.monotonic() - start
    except OSError as error:
        return f"eqy not run: {error}", time.monotonic() - start
    seconds = time.monotonic() - start

    # A job counts only when eqy and every partition agree: PASS everywhere, or a partition with a trace.
    # An unknown, timed-out or failed partition decides nothing.
    workdir = folder / "eqy"
    if not reads_file(workdir / "gate.il", "gate/" + row["file"]):
        return f"outside the proof, no logic of {row['file']} is read on {scope['top']}", seconds
    verdicts = partition_verdicts(workdir)
    if not verdicts:
        return f"no partition ran (exit {code})", seconds
    values = set(verdicts.values())
    if code == 0 and (workdir / "PASS").exists() and values == {"PASS"}:
        return "PASS", seconds
    if code == 2 and (workdir / "FAIL").exists() and "FAIL" in values:
        return "FAIL", seconds
    detail = ", ".join(f"{name} {value}" for name, value in sorted(verdicts.items()))
    return f"undecided (exit {code}; {detail})", seconds


def shared_control(key, log, run):
    """The outcome of a control job and the log it was run into.

    make formal names a fresh folder in SMO_CONTROL_CACHE, and there a control whose job is exactly the same for
    several rows (m20, m51 and m53 share m54's) runs once, for the first row that asks, and the others read its
    verdict. Outside make formal every control runs.
    """
    folder = os.environ.get("SMO_CONTROL_CACHE")
    if not folder:
        return run(), log
    path = Path(folder) / hashlib.sha256(key.encode()).hexdigest()[:20]
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if path.exists():
            verdict, seconds, first_log = json.loads(path.read_text())
            return (verdict, seconds), Path(first_log)
        outcome = run()
        path.write_text(json.dumps([*outcome, str(log)]))
        return outcome, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="row id in dv/mutants/mutants.tsv")
    parser.add_argument("--control", required=True, help="a row of the same unit that is not equivalent")
    parser.add_argument("--build", choices=["uplink", "precoder", "both"], default="both",
                        help="the detection build (PRECODER=0), the precoder build (PRECODER=1) or both")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds allowed to each partition")
    args = parser.parse_args()

    for tool in ("eqy", "yosys", "sby", "yosys-abc"):
        if not shutil.which(tool):
            print(f"{tool} is missing")
            print("FAIL")
            return 1
    try:
        rows = {row["id"]: row for row in run_mutants.read_table(run_mutants.TABLE, run_mutants.COLUMNS)}
    except (OSError, ValueError) as error:
        print(error)
        print("FAIL")
        return 1
    for row_id in (args.mutant, args.control):
        if row_id not in rows or rows[row_id]["unit"] not in UNITS:
            print(f"{row_id} is not a row of {', '.join(UNITS)} in {run_mutants.TABLE.name}")
            print("FAIL")
            return 1
    if rows[args.mutant]["unit"] != rows[args.control]["unit"]:
        print(f"{args.control} is not a row of the unit of {args.mutant}")
        print("FAIL")
        return 1

    builds = ["uplink", "precoder"] if args.build == "both" else [args.build]
    # The control runs in the proof's own job: same top, black boxes and unmatched nets
    scope = dict(UNITS[rows[args.mutant]["unit"]], **ROWS.get(args.mutant, {}))
    builds = scope.get("builds", builds)
    # The control runs in the first build only: it shows that the job can fail, and the other build differs from
    # it in one parameter. Running it twice would add a quarter to the job queue's proofs, which are the longest.
    jobs = [(build, args.mutant, "PASS") for build in builds] + [(builds[0], args.control, "FAIL")]

    # The jobs run side by side, each in its own folder, because the longest proof sets make formal's time. Under
    # make -j each job waits for a slot of make's, and its time is counted from its start.
    slots = run_mutants.run_tests.Slots(len(jobs), own=False)

    def run_eqy_on_slot(row_id, folder, precoder):
        slot = slots.wait()
        try:
            return run_eqy(rows[row_id], folder, precoder, args.timeout, scope)
        finally:
            slots.give(slot)

    def run_job(job):
        build, row_id, wanted = job
        folder = WORK / args.mutant / build / row_id
        precoder = None if build == "both" else build == "precoder"
        if wanted == "PASS":
            return run_eqy_on_slot(row_id, folder, precoder), folder / "eqy.log"
        key = json.dumps([row_id, build, scope, args.timeout], sort_keys=True)
        return shared_control(key, folder / "eqy.log", lambda: run_eqy_on_slot(row_id, folder, precoder))

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(jobs)) as pool:
        outcomes = list(pool.map(run_job, jobs))

    ok = True
    for (build, row_id, wanted), ((verdict, seconds), log) in zip(jobs, outcomes):
        role = "mutant" if wanted == "PASS" else "control"
        print(f"{role} {row_id} ({build}): eqy {verdict} in {seconds:.0f} s (log {log.relative_to(ROOT)})",
              flush=True)
        ok = ok and verdict == wanted
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
