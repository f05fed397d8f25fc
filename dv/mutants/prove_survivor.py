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
    "idft": {"top": "smo_idft", "boxed": [], "builds": ["both"]},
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
# smo_idft is too large for eqy as a whole, so its rows are proved on a scope cut out of the elaborated unit
# (run_split). scope_cells are yosys selections of cells in the top module and scope_lines are lines of the
# row's file, given by their text, whose cells join the scope. m104's scope holds the flops of tw_mask_q and
# tw_req_q and everything that tw_mask_q reaches up to the first register stage of the twiddle generator. The
# cone stops at u_tw.lane_s and u_tw.lane_valid, which carry tw_mask_q under other names, and lane_s holds the
# enables of every later stage as well. m108's scope holds the cells of the two expressions that read pre.
# m92 is proved on a scope too, because its eqy job on the whole packer runs over a thousand partitions. Its
# scope is the flops of tok_offer_q and tok_wait_q and the line of tok_push, the only reader of tok_offer_q.
ROWS = {
    "m14": {"boxed": ["smo_ram_1r1w", "smo_jobq_val"], "unmatched": ["u_gen.first_cmd_q", "u_gen.prb_cmd"]},
    "m42": {"boxed": ["smo_ram_1r1w", "smo_jobq_gen"], "unmatched": ["val_req_grant", "u_val.val_req_grant"]},
    "m56": {"top": "smo_ldl_out", "boxed": [], "builds": ["both"]},
    "m68": {"unmatched": ["row_q", "next_row", "rows"]},
    "m80": {"unmatched": ["u_plan.cur_phase2_q"]},
    "m92": {"scope_cells": ["w:tok_offer_q w:tok_wait_q %u %ci1 c:* %i"],
            "scope_lines": ["assign tok_push = tok_wait_q && (tok_offer_q || pend_q == '0);"],
            "unmatched": ["tok_offer_q"], "correspondence": "scorr"},
    "m105": {"top": "smo_idft_rd_plan_scope", "extra": ["dv/mutants/scopes/smo_idft_rd_plan_scope.sv"],
             "builds": ["uplink", "precoder"],
             "unmatched": ["req", "u_rd.req_q", "u_rd.idft_rd_req", "u_rd.beats", "u_plan.idft_rd_scr_req",
                           "u_plan.emit_req"]},
    "m104": {"scope_cells": ["w:tw_mask_q w:tw_req_q %u %ci1 c:* %i",
                             "w:tw_mask_q %co*:-$dff[Q]:-$aldff[Q]:u_tw.lane_s:u_tw.lane_valid c:* %i"],
             "unmatched": ["tw_mask_q"]},
    "m108": {"scope_lines": ["if (pass2 && pre) begin",
                             "exact_q[ctx] <= pass2 && !pre && step == plan_q.pass2.steps - 3'd1;"]},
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
{read_gold}
prep -top {top}
setundef -init -zero

[gate]
{read_gate}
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

# A scope proof runs in three steps. Each copy is elaborated alone, from rtl/ at the same place in a folder of
# its own, so that the names yosys generates agree, and the same cells are moved into a module of their own. The
# rest of the unit, which we call the context, must then be the same netlist in both copies, apart from source
# locations, and so must the scope's ports. Last, eqy proves that every output of the changed scope equals the
# design's in every cycle, for any inputs, from the same start (registers at zero and reset free, as in the other
# proofs). Equal contexts fed by equal scopes stay equal cycle by cycle, so the two units are equal at their
# ports. This holds for any choice of cells, and a poor scope can only make the proof fail. A row whose change
# lies in the context fails at the compare, which is how the control of such a proof fails.
# The cut takes two runs of yosys. submod names a port after its wire, but a wire with a private name gets a
# number in an order that varies from run to run. The first run therefore lists the private wires between the
# scope and the rest, and the second gives each a public name made from its own before the cells move.
CUT_SCRIPT = """read_slang --top {top} {parameters} {boxes} -Wno-error=range-oob {sources}
prep -top {top}
cd {top}
select -set scope {cells}
select -assert-min 1 @scope
splitnets -driver @scope %x1 w:* %i
setattr -set submod "scope" @scope
tee -q -o boundary.txt select -list @scope %x1 w:* %i c:* @scope %d %x1 w:* %i %i w:$* %i
cd
write_rtlil cut.il
"""

SPLIT_SCRIPT = """read_rtlil cut.il
cd {top}
{renames}
cd
submod
design -save split
hierarchy -top {scope}
write_rtlil -sort scope.il
design -load split
blackbox {scope}
write_rtlil -sort context.il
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


def run_program(command, cwd, log, timeout):
    """Runs a program in a session of its own; returns its exit code (None after a time-out) and peak memory.

    The peak, in MB, is the largest resident size of the program and of every process below it, as the kernel
    gives it when the program is reaped. A time-out stops the whole session, so that eqy's make, sby and prover
    processes do not run on after eqy itself is killed.
    """
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_maxrss / 1024
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_maxrss / 1024
        time.sleep(0.5)


def copies(row, folder, scope):
    """The committed rtl/ in gold/ and the row applied to a copy in gate/; returns a problem or None."""
    if folder.exists():
        shutil.rmtree(folder)
    extract_rtl(folder / "gold", scope.get("extra", []))
    shutil.copytree(folder / "gold", folder / "gate")
    problem = run_mutants.apply(row, folder / "gate")
    if problem:
        return f"not applied, {problem}"
    if (folder / "gate" / row["file"]).read_text() == (folder / "gold" / row["file"]).read_text():
        return "not applied, the file did not change"
    return None


def eqy_verdict(workdir, code, source, top):
    """PASS or FAIL when eqy and every partition agree; otherwise why the job decided nothing.

    A job counts only when eqy and every partition agree: PASS everywhere, or a partition with a trace. An
    unknown, timed-out or failed partition decides nothing.
    """
    if not reads_file(workdir / "gate.il", source):
        return f"outside the proof, no logic of {source} is read on {top}"
    verdicts = partition_verdicts(workdir)
    if not verdicts:
        return f"no partition ran (exit {code})"
    values = set(verdicts.values())
    if code == 0 and (workdir / "PASS").exists() and values == {"PASS"}:
        return "PASS"
    if code == 2 and (workdir / "FAIL").exists() and "FAIL" in values:
        return "FAIL"
    detail = ", ".join(f"{name} {value}" for name, value in sorted(verdicts.items()))
    return f"undecided (exit {code}; {detail})"


def run_eqy(row, folder, precoder, timeout, scope):
    """Runs one eqy job of the row against the committed design.

    Returns PASS, FAIL or why it decided nothing, the seconds, the peak memory in MB and a detail for the report.
    """
    problem = copies(row, folder, scope)
    if problem:
        return problem, 0.0, 0.0, ""

    names = sources() + scope.get("extra", [])
    unmatched = []
    for net in scope.get("unmatched", []):
        unmatched += [f"gold-nomatch {net}", f"gate-nomatch {net}"]
    parameters = "" if precoder is None else f"-G PRECODER={int(precoder)}"
    boxes = " ".join(f"--blackboxed-module {name}" for name in scope["boxed"])
    (folder / "job.eqy").write_text(CONFIG.format(
        top=scope["top"],
        read_gold=f"read_slang --top {scope['top']} {parameters} {boxes} " + " ".join(f"gold/{n}" for n in names),
        read_gate=f"read_slang --top {scope['top']} {parameters} {boxes} -Wno-error=range-oob "
        + " ".join(f"gate/{n}" for n in names),
        unmatched="\n".join(unmatched), timeout=timeout, correspondence=scope.get("correspondence", "lcorr")))

    start = time.monotonic()
    try:
        code, peak = run_program(["eqy", "-f", "-d", "eqy", "job.eqy"], folder, folder / "eqy.log", timeout + 600)
    except OSError as error:
        return f"eqy not run: {error}", time.monotonic() - start, 0.0, ""
    seconds = time.monotonic() - start
    if code is None:
        return "eqy timed out", seconds, peak, ""
    return eqy_verdict(folder / "eqy", code, "gate/" + row["file"], scope["top"]), seconds, peak, ""


def scope_selection(row, gold, scope):
    """The yosys selection of the scope's cells in the top module; raises ValueError for a line not found once."""
    parts = list(scope.get("scope_cells", []))
    lines = (gold / row["file"]).read_text().splitlines()
    for text in scope.get("scope_lines", []):
        found = [number + 1 for number, line in enumerate(lines) if line.strip() == text]
        if len(found) != 1:
            raise ValueError(f"{text!r} found {len(found)} times in {row['file']}")
        parts.append(f"a:src=*{row['file']}:{found[0]}.*")
    if not parts:
        raise ValueError("the row names no scope")
    return " ".join(parts) + " %u" * (len(parts) - 1) + " c:* %i"


def netlist_lines(path):
    """The lines of a sorted RTLIL file in a form that two runs of the same design give alike.

    Source locations are left out, as they differ where a row changes the length of a line. yosys sorts wires,
    cells and their ports but not the connections of a module, whose order varies from run to run. Those form a
    set, so we sort them.
    """
    lines = []
    connections = []
    for line in path.read_text().splitlines():
        if line.lstrip().startswith("attribute \\src "):
            continue
        if line.startswith("  connect "):
            connections.append(line)
            continue
        if line == "end":
            lines += sorted(connections)
            connections = []
        lines.append(line)
    return lines


def compare_contexts(gold, gate, report):
    """None when the two contexts are the same netlist; otherwise a short account, with details in report."""
    left, right = netlist_lines(gold), netlist_lines(gate)
    differ = [number for number, (a, b) in enumerate(zip(left, right)) if a != b]
    if len(left) != len(right):
        differ.append(min(len(left), len(right)))
    if not differ:
        return None
    with open(report, "w") as out:
        for number in differ[:20]:
            out.write(f"line {number + 1} of {len(left)} (without source locations)\n")
            out.write(f"  gold: {left[number] if number < len(left) else '(end)'}\n")
            out.write(f"  gate: {right[number] if number < len(right) else '(end)'}\n")
    return f"the contexts differ in {len(differ)} of {len(left)} lines"


def run_split(row, folder, precoder, timeout, scope):
    """Proves the row on a scope cut out of the unit (see SPLIT_SCRIPT); returns as run_eqy does."""
    problem = copies(row, folder, scope)
    if problem:
        return problem, 0.0, 0.0, ""
    top = scope["top"]
    name = f"{top}_scope"
    try:
        cells = scope_selection(row, folder / "gold", scope)
    except ValueError as error:
        return f"no scope, {error}", 0.0, 0.0, ""

    start = time.monotonic()
    peak = 0.0
    steps = []

    def step(label, command, cwd, log):
        nonlocal peak
        begun = time.monotonic()
        try:
            code, memory = run_program(command, cwd, log, timeout + 600)
        except OSError as error:
            steps.append(f"{label}: not run, {error}")
            return None
        peak = max(peak, memory)
        steps.append(f"{label}: exit {code}, {time.monotonic() - begun:.0f} s, peak {memory:.0f} MB "
                     f"(log {log.relative_to(folder)})")
        return code

    def finish(verdict, detail):
        steps.append(f"{verdict}, {detail}")
        (folder / "split.txt").write_text("\n".join(steps) + "\n")
        return verdict, time.monotonic() - start, peak, detail

    # The two copies are cut one after the other, as the job holds one slot
    parameters = "" if precoder is None else f"-G PRECODER={int(precoder)}"
    script = CUT_SCRIPT.format(top=top, parameters=parameters, cells=cells,
                               boxes=" ".join(f"--blackboxed-module {box}" for box in scope["boxed"]),
                               sources=" ".join(sources() + scope.get("extra", [])))
    for side in ("gold", "gate"):
        work = folder / side
        (work / "cut.ys").write_text(script)
        code = step(f"elaborate {side}", ["yosys", "-q", "-l", "cut.log", "cut.ys"], work, work / "cut.out")
        if code != 0 or not (work / "cut.il").exists() or not (work / "boundary.txt").exists():
            return finish("not decided", f"the {side} copy could not be elaborated (exit {code}, {side}/cut.log)")
        renames = []
        for line in (work / "boundary.txt").read_text().split():
            wire = line.split("/", 1)[1]
            renames.append(f"rename {wire} cut{wire}")
        (work / "split.ys").write_text(SPLIT_SCRIPT.format(top=top, scope=name, renames="\n".join(renames)))
        code = step(f"cut {side}", ["yosys", "-q", "-l", "split.log", "split.ys"], work, work / "split.out")
        if code != 0 or not (work / "context.il").exists() or not (work / "scope.il").exists():
            return finish("not decided", f"the {side} copy could not be cut (exit {code}, {side}/split.log)")

    for side in ("gold", "gate"):
        if f"cell \\{name} " not in (folder / side / "context.il").read_text():
            return finish("not decided", f"the {side} context does not hold the scope")
    difference = compare_contexts(folder / "gold" / "context.il", folder / "gate" / "context.il",
                                  folder / "context.diff")
    if difference:
        return finish("FAIL", f"{difference}, see context.diff")
    alike = netlist_lines(folder / "gold" / "scope.il") == netlist_lines(folder / "gate" / "scope.il")

    unmatched = []
    for net in scope.get("unmatched", []):
        unmatched += [f"gold-nomatch {net}", f"gate-nomatch {net}"]
    (folder / "job.eqy").write_text(CONFIG.format(
        top=name, read_gold="read_rtlil gold/scope.il", read_gate="read_rtlil gate/scope.il",
        unmatched="\n".join(unmatched), timeout=timeout, correspondence=scope.get("correspondence", "lcorr")))
    code = step("eqy on the scope", ["eqy", "-f", "-d", "eqy", "job.eqy"], folder, folder / "eqy.log")
    if code is None:
        return finish("not decided", "eqy timed out or did not run")
    verdict = eqy_verdict(folder / "eqy", code, row["file"], name)
    scopes = "the two scopes are the same netlist" if alike else "the scopes differ"
    return finish(verdict, f"contexts identical, {scopes}, eqy {verdict} on the scope")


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
            *outcome, first_log = json.loads(path.read_text())
            return tuple(outcome), Path(first_log)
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

    split = "scope_cells" in scope or "scope_lines" in scope
    method, run, log_name = ("split", run_split, "split.txt") if split else ("eqy", run_eqy, "eqy.log")

    def run_on_slot(row_id, folder, precoder):
        slot = slots.wait()
        try:
            return run(rows[row_id], folder, precoder, args.timeout, scope)
        finally:
            slots.give(slot)

    def run_job(job):
        build, row_id, wanted = job
        folder = WORK / args.mutant / build / row_id
        precoder = None if build == "both" else build == "precoder"
        if wanted == "PASS":
            return run_on_slot(row_id, folder, precoder), folder / log_name
        key = json.dumps([row_id, build, scope, args.timeout], sort_keys=True)
        return shared_control(key, folder / log_name, lambda: run_on_slot(row_id, folder, precoder))

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(jobs)) as pool:
        outcomes = list(pool.map(run_job, jobs))

    ok = True
    for (build, row_id, wanted), ((verdict, seconds, peak, detail), log) in zip(jobs, outcomes):
        role = "mutant" if wanted == "PASS" else "control"
        detail = f", {detail}" if detail else ""
        print(f"{role} {row_id} ({build}): {method} {verdict} in {seconds:.0f} s, peak {peak:.0f} MB{detail} "
              f"(log {log.relative_to(ROOT)})", flush=True)
        ok = ok and verdict == wanted
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
