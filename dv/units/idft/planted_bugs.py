#!/usr/bin/env python3
"""Deliberate test bugs in a copy of smo_idft: each must make the unit testbench fail."""
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PLUSARGS = "+seed=41 +sizes=1,6,9,45,81,270 +symbols=2"

# name, text in rtl/smo_idft.sv, its replacement, extra plusargs
BUGS = [
    ("pass 2 reads ahead of the acknowledgements", "return $signed(count - mark) >= 0;", "return 1'b1;", ""),
    ("leaf shift one bit larger", "shift_guard_q[ctx] <= entry.guard;", "shift_guard_q[ctx] <= entry.guard + 3'd1;",
     ""),
    ("unit twiddles start from x0", "SMO_IDFT_UNIT_START : scal_q.x0", "scal_q.x0 : scal_q.x0", ""),
    ("exact step does not wait for the samples",
     "!(exact_q[k] && (ctx_group_q[k] != coll_vec_q[4:3] || (emit_on_q && !overlap_ok[k])));", "1'b1;",
     "+ready=30"),
    ("next-group-wait: last step of the next group's rows does not wait for its group",
     "(ctx_group_q[k] != coll_vec_q[4:3] || (emit_on_q && !overlap_ok[k]))", "(emit_on_q && !overlap_ok[k])", ""),
    ("late rows of a group run their last step while the group before goes out",
     "overlap_ok[k] = !ctx_late_q[k];", "overlap_ok[k] = 1'b1;", ""),
    ("a group of four rows completes while the group before goes out",
     "!done_seen && !(emit_on_q && group_whole(pslot_two_q[k]))", "!done_seen", ""),
    ("pass-2 alignment shift dropped", "6'(panel_sigma_q[fill_scale_sym][fill_group_q] - sym_min_q[fill_scale_sym])",
     "6'd0", ""),
    ("second row of a pair in the first row's bank", "bank_q[sum_ctx] == X_BANK_W'(b)",
     "bank_q[1'b0] == X_BANK_W'(b)", ""),
    ("late scalar of a failed job not dropped", "(scal_late || (scal_own && cancel_q))", "(scal_own && cancel_q)",
     "+job=late"),
    ("next panel's drain starts under a stalled beat", "if (!(p1_last_q && drain_busy)) begin", "if (1'b1) begin",
     "+write_stall=400"),
    ("twiddle walk goes ahead of a leaf that is still issuing", "p1_fuse_q && ctx_q[k] == CTX_WAIT &&",
     "p1_fuse_q && (ctx_q[k] == CTX_WAIT || ctx_q[k] == CTX_ISSUE) &&", ""),
]


def main():
    template = os.environ.get("SIM_CMD")
    if not template:
        print("TEST FAILED: SIM_CMD is not set (run the tests through make)")
        return 1
    # A bug named by --only runs alone, and --skip leaves one out, so a bug that is known to go uncaught gets a
    # test of its own
    bugs = BUGS
    if len(sys.argv) == 3 and sys.argv[1] in ("--only", "--skip"):
        keep = sys.argv[1] == "--only"
        bugs = [bug for bug in BUGS if (sys.argv[2] in bug[0]) == keep]
    if not bugs:
        print("TEST FAILED: no bug selected")
        return 1
    caught = 0
    with tempfile.TemporaryDirectory() as work:
        for part in ("rtl", "dv"):
            shutil.copytree(ROOT / part, Path(work) / part)
        target = Path(work) / "rtl" / "smo_idft.sv"
        original = (ROOT / "rtl" / "smo_idft.sv").read_text()
        for name, text, bug, extra in bugs:
            if original.count(text) != 1:
                print(f"NOT APPLIED  {name}: the text is not in the RTL once")
                continue
            target.write_text(original.replace(text, bug))
            command = template.format(files="dv/units/idft/idft.f", top="tb_smo_idft", seed=41, params="",
                                      defines="", random_init="", plusargs=f"{PLUSARGS} {extra}")
            run = subprocess.run(command, shell=True, cwd=work, capture_output=True, text=True,
                                 env=dict(os.environ), timeout=1800)
            log = run.stdout + run.stderr
            first = next((line for line in log.splitlines() if "ERROR" in line), "")
            # A copy that does not build is a broken planted bug, never a catch
            if "TEST PASSED" not in log and "TEST FAILED" not in log and not first:
                print(f"NOT BUILT    {name}: {log.strip().splitlines()[-1][:110] if log.strip() else 'no output'}")
                continue
            if "TEST FAILED" in log or first:
                caught += 1
                # The runner reads a line with the word in capitals as a failure of this script
                print(f"caught       {name}: {first.strip().replace('ERROR', 'reported')[:110]}")
            else:
                print(f"NOT CAUGHT   {name}")
    print("TEST PASSED" if caught == len(bugs) else f"TEST FAILED: {len(bugs) - caught} not caught")
    return 0 if caught == len(bugs) else 1


if __name__ == "__main__":
    sys.exit(main())
