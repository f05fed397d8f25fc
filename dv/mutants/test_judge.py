#!/usr/bin/env python3
"""Feeds judge() of run_mutants.py and the test runner with runs whose verdict is known, start failures made
for real among them."""

import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

RUNNER = Path(__file__).resolve().parent.parent / "run_tests.py"
LIST = """\
starts              script  cmd="echo TEST PASSED"
fails_as_known      script  cmd="false" expect=known-fail
busy_known_fail     script  cmd="./program" expect=known-fail
missing_program     script  cmd="./no_such_program"
"""


def shell(command, folder):
    """Runs a command as the test runner does; returns its reason word and its log text."""
    result = subprocess.run(["bash", "-c", command], cwd=folder, capture_output=True, text=True)
    reason = f"exit code {result.returncode}" if result.returncode else ""
    return reason, result.stdout + result.stderr


def main():
    failures = 0

    def expect(title, results, logs, verdict):
        nonlocal failures
        # The reason is printed only for a wrong verdict, since a kill's reason holds the runner's failure words
        got, reason = run_mutants.judge(results, logs)
        if got == verdict:
            print(f"ok   {title}: {got}")
        else:
            failures += 1
            print(f"FAIL {title}: {got} ({reason[:90]}), expected {verdict}")

    with tempfile.TemporaryDirectory() as name:
        folder = Path(name)
        program = folder / "program"
        shutil.copy(shutil.which("true"), program)

        # Start failures, each made by the shell or Python itself
        with open(program, "a"):
            busy = shell("./program", folder)
        missing = shell("./no_such_program", folder)
        unknown = shell("no_such_command_for_the_judge", folder)
        script = folder / "start.sh"
        script.write_text("set -e\n./no_such_program\n")
        in_script = shell("bash start.sh", folder)
        python_exec = shell(f"{sys.executable} -c \"import subprocess; subprocess.run(['./no_such_program'])\"",
                            folder)

        # Failures of a test that started: these are kills
        python_data = shell(f"{sys.executable} -c \"open('no_such_dump.txt').read()\"", folder)
        checked = ("log reports: ERROR at cycle 23: sinr service tag 0: got 7effffc0 expected 00000000",
                   "ERROR at cycle 23: sinr service tag 0: got 7effffc0 expected 00000000\n")
        watchdog = ("log reports: TEST FAILED: watchdog at cycle 2000001",
                    "TEST FAILED: watchdog at cycle 2000001\n")

    for title, (reason, log) in [("program busy", busy), ("program missing", missing),
                                 ("command not found", unknown), ("program missing in a script", in_script)]:
        if not reason.startswith("exit code 12"):
            failures += 1
            print(f"FAIL {title}: the shell gave '{reason}', not 126 or 127")
        expect(title, [("FAIL", "t", reason)], {"t": log}, "not-run")
    expect("exit code 126 with an empty log", [("FAIL", "t", "exit code 126")], {}, "not-run")
    expect("program missing under Python", [("FAIL", "t", python_exec[0])], {"t": python_exec[1]}, "not-run")
    expect("data file missing under Python", [("FAIL", "t", python_data[0])], {"t": python_data[1]}, "killed")
    expect("failed check", [("FAIL", "t", checked[0])], {"t": checked[1]}, "killed")
    expect("cycle watchdog", [("FAIL", "t", watchdog[0])], {"t": watchdog[1]}, "killed")
    expect("wall-clock time-out", [("FAIL", "t", "timed out after 300 s")], {}, "timeout")
    expect("runner could not form the command", [("FAIL", "t", "not run: SIM_CMD is not set")], {}, "not-run")
    expect("every test passed", [("PASS", "a", ""), ("KNOWN-FAIL", "b", "exit code 1")],
           {"b": "TEST FAILED\n"}, "survived")
    expect("no test ran", [], {}, "not-run")

    # One start failure spoils the run, even beside a kill or inside a known-fail test
    expect("kill beside a busy program",
           [("FAIL", "a", checked[0]), ("FAIL", "b", busy[0])], {"a": checked[1], "b": busy[1]}, "not-run")
    expect("kill beside a stopped test",
           [("FAIL", "a", checked[0]), ("FAIL", "b", "not run: stopped after another test failed")],
           {"a": checked[1], "b": ""}, "killed")
    expect("known-fail test that could not start",
           [("PASS", "a", ""), ("KNOWN-FAIL", "b", busy[0])], {"b": busy[1]}, "not-run")

    # The runner itself, on a list of its own in a scratch tree: a known-fail test that could not start is
    # not counted apart
    with tempfile.TemporaryDirectory() as name:
        tree = Path(name)
        (tree / "dv" / "demo").mkdir(parents=True)
        shutil.copy(RUNNER, tree / "dv" / "run_tests.py")
        (tree / "dv" / "demo" / "tests.list").write_text(LIST)
        shutil.copy(shutil.which("true"), tree / "program")
        with open(tree / "program", "a"):
            run = subprocess.run([sys.executable, "dv/run_tests.py", "-j", "2"], cwd=tree, capture_output=True,
                                 text=True)
    results = {}
    for line in run.stdout.splitlines():
        match = run_mutants.RESULT_LINE.match(line)
        if match:
            results[match.group(2)] = (match.group(1), match.group(3).strip())
    wanted = {"starts": "PASS", "fails_as_known": "KNOWN-FAIL", "busy_known_fail": "FAIL", "missing_program": "FAIL"}
    for test, verdict in wanted.items():
        got = results.get(test, ("missing", ""))
        started = not got[1].startswith("not run: could not start")
        if got[0] != verdict or started != (test in ("starts", "fails_as_known")):
            failures += 1
            print(f"FAIL runner on {test}: {got[0]} {got[1][:80]}, expected {verdict}")
        else:
            print(f"ok   runner on {test}: {got[0]}")
    if "1 passed, 2 failed" not in run.stdout or run.returncode != 1:
        failures += 1
        print(f"FAIL runner closing lines: {run.stdout.splitlines()[-2:]}, exit code {run.returncode}")
    expect("runner's lines of that run", [(v, n, r) for n, (v, r) in results.items()], {}, "not-run")

    # A checker row needs its check's text and the testbench's failed verdict in one failing log. The titles
    # avoid the verdict words, which the runner reads in this test's own log.
    check = "smo_seq: array busy flag does not match the array operation"
    with tempfile.TemporaryDirectory() as name:
        copy = Path(name)
        (copy / "build" / "tests").mkdir(parents=True)
        cases = [("check and a failed verdict", f"ERROR: {check}\nTEST FAILED: 1 errors in 9 checks\n", "FAIL", "killed"),
                 ("check beside a passing verdict", f"ERROR: {check}\nTEST PASSED\n", "FAIL", "survived"),
                 ("failed verdict without the check", "ERROR: wrong value\nTEST FAILED: 1 errors\n", "FAIL",
                  "survived"),
                 ("check in a passing test", f"ERROR: {check}\nTEST FAILED\n", "PASS", "survived")]
        for title, text, verdict, wanted in cases:
            (copy / "build" / "tests" / "t.log").write_text(text)
            got, reason = run_mutants.checker_kill(copy, [(verdict, "t", "")], check)
            if got == wanted:
                print(f"ok   checker row, {title}: {got}")
            else:
                failures += 1
                print(f"FAIL checker row, {title}: {got} ({reason[:80]}), expected {wanted}")

    print("TEST PASSED" if failures == 0 else f"TEST FAILED: {failures} runs judged wrongly")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
