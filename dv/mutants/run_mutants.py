#!/usr/bin/env python3
"""Applies each mutant of mutants.tsv to a copy of the repository and runs its test there."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).with_name("mutants.tsv")
# Survivors proved equivalent to the design, each with the proof command that make formal runs
PROVED = Path(__file__).with_name("proved_equivalent.tsv")
# Rows of class checker: the text that the failing test's log must hold for a kill
CHECKS = Path(__file__).with_name("checker_rows.tsv")
# Survivors neither killed nor proved, each listed in the known issues with its reason. They are counted apart
# like a known-fail test, neither passed nor failed, and at most two may be waived.
WAIVED = Path(__file__).with_name("waived.tsv")
MAX_WAIVED = 2
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test"]
PROOF_COLUMNS = ["id", "proof", "reason"]
LINT_LIST = "rtl/smo_uplink.f"
RESULT_LINE = re.compile(r"^(PASS\*?|FAIL|KNOWN-FAIL)\s+(\S+)\s+[\d.]+ s(.*)$")
FAILED_VERDICT = re.compile(r"^\s*TEST FAILED", re.MULTILINE)

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def read_table(path, columns):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith(columns[0] + "\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(columns):
            raise ValueError(f"{path.name}: row '{line[:60]}' has {len(fields)} fields, not {len(columns)}")
        rows.append(dict(zip(columns, fields)))
    return rows


def copy_repository(target):
    """The committed tree, or the files as they lie where there is no repository."""
    if target.exists():
        shutil.rmtree(target)
    if (ROOT / ".git").exists():
        target.mkdir(parents=True)
        archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(target)], input=archive.stdout, check=True)
    else:
        ignore = shutil.ignore_patterns("build", "__pycache__")
        shutil.copytree(ROOT, target, ignore=ignore, symlinks=True)


def apply(row, copy):
    """Puts the new text on the row's line in the copy; returns a problem or None."""
    path = copy / row["file"]
    if not path.exists():
        return "line gone: file missing"
    lines = path.read_text().split("\n")
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        # The line moved: take the copy nearest to its drawn place, unless two are equally near
        matches = sorted((abs(i - number), i) for i, line in enumerate(lines) if line.strip() == row["old"])
        if not matches:
            return "line gone"
        if len(matches) > 1 and matches[0][0] == matches[1][0]:
            return f"line moved and found {len(matches)} times at equal distance"
        number = matches[0][1]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def lint(copy, log, top="smo_top"):
    """Verilator lint of one module of the design, from the build's file list."""
    listing = copy / LINT_LIST
    if not listing.exists():
        return f"{LINT_LIST} missing"

    # Files listed but not present are left out; they belong to other units
    present = copy / "build" / "lint_files.f"
    present.parent.mkdir(parents=True, exist_ok=True)
    names = [line.strip() for line in listing.read_text().splitlines() if line.strip() and not line.startswith("#")]
    present.write_text("\n".join(name for name in names if name.startswith(("-", "+")) or (copy / name).exists()))

    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top,
               "rtl/lint_waivers.vlt", "-f", "rtl/macros/macros.f", "-f", str(present)]
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=copy, stdout=out, stderr=subprocess.STDOUT)
    return None if result.returncode == 0 else f"does not build (lint, see {log.relative_to(ROOT)})"


def run_test(copy, pattern, log, jobs, stop_on_fail=False, order=None):
    """Runs the test glob with the project's runner in the copy; returns the runner's result lines."""
    command = [sys.executable, "dv/run_tests.py", "-j", str(jobs), pattern]
    if stop_on_fail:
        command.append("--stop-on-fail")
    if order is not None:
        command += ["--order", str(order)]
        # A row that a short test kills stops before its long tests start
        if stop_on_fail:
            command.append("--shortest-first")
    with open(log, "w") as out:
        subprocess.run(command, cwd=copy, stdout=out, stderr=subprocess.STDOUT)
    results = []
    for line in log.read_text().splitlines():
        match = RESULT_LINE.match(line)
        if match:
            results.append((match.group(1), match.group(2), match.group(3).strip()))
    return results


def start_failure(reason, log_text):
    """Why a failing test never started its program, or None when it started."""
    if reason.startswith("bad entry"):
        return reason
    if reason.startswith("not run") and not reason.startswith("not run: stopped"):
        return reason
    code = re.match(r"exit code (\d+)", reason)
    return run_tests.start_failure(int(code.group(1)) if code else None, log_text)


def judge(results, logs=None):
    """killed, survived, timeout or not-run from the runner's lines of one mutant run and its logs."""
    if not results:
        return "not-run", "the runner ran no test"

    # A start failure anywhere, known-fail tests included, means the run was not sound: the same race that
    # keeps one program from starting can feed another test a half-written one, and so fake a kill.
    logs = logs or {}
    for verdict, name, reason in results:
        if verdict in ("FAIL", "KNOWN-FAIL"):
            cause = start_failure(reason, logs.get(name, ""))
            if cause:
                return "not-run", f"{name} could not start: {cause}"

    failures = [(name, reason) for verdict, name, reason in results if verdict == "FAIL"]
    kills = [(n, r) for n, r in failures if not r.startswith(("timed out", "not run"))]
    if kills:
        return "killed", f"{kills[0][0]}: {kills[0][1]}"
    if failures:
        return "timeout", f"{failures[0][0]}: {failures[0][1]}"
    return "survived", f"{len(results)} tests passed"


def failing_logs(copy, results):
    """Log text of every test of the run that did not pass."""
    logs = {}
    for verdict, name, _ in results:
        log = copy / "build" / "tests" / f"{name}.log"
        if verdict in ("FAIL", "KNOWN-FAIL") and log.exists():
            logs[name] = log.read_text(errors="replace")
    return logs


def checker_kill(copy, results, expect):
    """A checker row is killed only when a failing test's log holds the text of its check and the testbench's own
    TEST FAILED verdict. The runner fails a test on the check's error line alone, so the verdict line shows that
    the testbench took the check into account."""
    for verdict, name, _ in results:
        log = copy / "build" / "tests" / f"{name}.log"
        if verdict != "FAIL" or not log.exists():
            continue
        text = log.read_text(errors="replace")
        if expect in text and FAILED_VERDICT.search(text):
            return "killed", f"{name}: log holds '{expect}' and a failed verdict"
    return "survived", f"no failing test reports '{expect}' with a failed verdict"


def run_mutant(row, baseline, jobs, expect=None, order=None, simulate=True):
    copy = WORK / row["id"]
    copy_repository(copy)
    problem = apply(row, copy)
    if problem:
        return "not-run", problem
    if not baseline[f"lint {row['unit']}"]:
        return "not-run", f"smo_{row['unit']} does not build without the mutant"
    problem = lint(copy, WORK / f"{row['id']}.lint.log", f"smo_{row['unit']}")
    if problem:
        return "build-error", problem
    if baseline.get(row["test"]) is not True:
        return "not-run", f"test {row['test']} fails without the mutant"
    # A survivor proved equivalent cannot fail a test, so its tests are skipped and its proof in make formal decides
    if not simulate:
        return "survived", "tests not run, proved equivalent"
    # A row is killed by its first failing test, so the rest of its glob is not run. A checker row runs the
    # whole glob, because only the failure of its named check kills it.
    results = run_test(copy, row["test"], WORK / f"{row['id']}.log", jobs, stop_on_fail=row["class"] != "checker",
                       order=order)
    verdict, reason = judge(results, failing_logs(copy, results))
    if row["class"] == "checker":
        if expect is None:
            verdict, reason = "not-run", f"no check named for {row['id']} in {CHECKS.name}"
        elif verdict == "killed":
            verdict, reason = checker_kill(copy, results, expect)

    # Keep the failing logs beside the summary, drop the copy
    for log in (copy / "build" / "tests").glob("*.log"):
        if log.stem == re.split(r"[: ]", reason)[0]:
            shutil.copy(log, WORK / f"{row['id']}.{log.name}")
    shutil.rmtree(copy, ignore_errors=True)
    return verdict, reason


def earlier_results(path):
    """Result lines of a whole make test run on the commit that the copies are made from, else None."""
    if path is None or not path.exists():
        return None
    text = path.read_text(errors="replace").splitlines()
    tree = run_tests.committed_tree()
    if not text or not tree or text[0] != f"# tree {tree}":
        return None
    results = []
    for line in text[1:]:
        match = RESULT_LINE.match(line)
        if match:
            results.append((match.group(1), match.group(2), match.group(3).strip()))
    return results


def run_baseline(units, patterns, jobs, earlier=None):
    """Lint and tests of the unchanged tree; a mutant is judged only where both are clean.

    Where make test has just run every test on the same commit, its results stand for the baseline's tests.
    """
    copy = WORK / "baseline"
    copy_repository(copy)
    outcome = {}
    slots = run_tests.Slots(jobs)

    def lint_unit(unit):
        slot = slots.wait()
        try:
            return lint(copy, WORK / f"baseline_{unit}.lint.log", f"smo_{unit}") is None
        finally:
            slots.give(slot)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        clean = dict(zip(sorted(units), pool.map(lint_unit, sorted(units))))
    for unit in sorted(units):
        outcome[f"lint {unit}"] = clean[unit]
        print(f"baseline lint {unit:8} {'clean' if outcome[f'lint {unit}'] else 'FAILS'}", flush=True)
    source = "" if earlier is None else ", from make test on this commit"
    for pattern in sorted(patterns):
        if earlier is None:
            results = run_test(copy, pattern, WORK / f"baseline_{re.sub(r'[^A-Za-z0-9_]', '_', pattern)}.log",
                               jobs)
            logs = failing_logs(copy, results)
        else:
            globs = [word for word in pattern.split(",") if word]
            results = [r for r in earlier if any(fnmatch.fnmatchcase(r[1], glob) for glob in globs)]
            logs = failing_logs(ROOT, results)
        verdict, reason = judge(results, logs)
        clean = bool(results) and verdict == "survived"
        outcome[pattern] = clean
        note = "" if clean else f"; {reason[:100]}"
        print(f"baseline {pattern:14} {'passes' if clean else 'FAILS'} ({len(results)} tests{source}{note})",
              flush=True)
    return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these mutants")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="mutants run at once")
    parser.add_argument("--baseline-results", type=Path,
                        help="results file of make test; used for the baseline when it is of this commit")
    parser.add_argument("--simulate-proved", action="store_true",
                        help="run the tests of the survivors proved equivalent as well")
    args = parser.parse_args()

    if not os.environ.get("SIM_CMD"):
        print("mutants: SIM_CMD is not set (run through make mutants)")
        print("0 passed, 1 failed")
        return 1
    try:
        rows = read_table(TABLE, COLUMNS)
        proved = {p["id"]: p for p in read_table(PROVED, PROOF_COLUMNS)} if PROVED.exists() else {}
        checks = {c["id"]: c["expect"] for c in read_table(CHECKS, ["id", "expect"])} if CHECKS.exists() else {}
        waived = {w["id"]: w["reason"] for w in read_table(WAIVED, ["id", "reason"])} if WAIVED.exists() else {}
    except (OSError, ValueError) as error:
        print(f"mutants: {error}")
        print("0 passed, 1 failed")
        return 1
    problems = []
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} survivors waived in {WAIVED.name}, at most {MAX_WAIVED} allowed")
    problems += [f"{row_id} is waived without a reason" for row_id, reason in waived.items() if not reason.strip()]
    problems += [f"{row_id} is both proved and waived" for row_id in sorted(set(proved) & set(waived))]
    problems += [f"{row_id} has no proof in {PROVED.name}" for row_id, row in proved.items()
                 if not row["proof"].strip()]
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        print("0 passed, 1 failed")
        return 1
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    if not rows:
        print("mutants: no mutant in the table")
        print("0 passed, 1 failed")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    # The baseline runs alone, before any mutant, so its tests take every core
    earlier = earlier_results(args.baseline_results)
    start = time.monotonic()
    baseline = run_baseline({r["unit"] for r in rows}, {r["test"] for r in rows}, os.cpu_count() or 2, earlier)
    print(f"baseline: {time.monotonic() - start:.0f} s", flush=True)
    start = time.monotonic()
    results = {}
    # Rows whose tests took longest in make test start first, and each copy runs its tests shortest first
    order = args.baseline_results.resolve() if earlier is not None else None
    seconds = run_tests.earlier_seconds(order)

    def cost(row):
        globs = [word for word in row["test"].split(",") if word]
        return sum(value for name, value in seconds.items() if any(fnmatch.fnmatchcase(name, g) for g in globs))

    seconds_of = {}

    def timed_run(row):
        start = time.monotonic()
        try:
            return run_mutant(row, baseline, 2, checks.get(row["id"]), order,
                              simulate=args.simulate_proved or row["id"] not in proved)
        finally:
            seconds_of[row["id"]] = time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(timed_run, row): row for row in sorted(rows, key=cost, reverse=True)}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                results[row["id"]] = future.result()
            except Exception as error:  # a crash of one run is that mutant's failure
                results[row["id"]] = ("not-run", f"crashed: {error}")
            verdict, reason = results[row["id"]]
            print(f"{row['id']} {row['unit']:7} {row['class']:8} {verdict:12} {seconds_of[row['id']]:6.1f} s "
                  f"{reason[:100]}", flush=True)

    passed = failed = 0
    proved_count = 0
    waived_left = []
    waived_killed = []
    with open(WORK / "results.tsv", "w") as out:
        out.write("id\tunit\tclass\ttest\tresult\tseconds\tdetail\n")
        for row in rows:
            verdict, reason = results[row["id"]]
            # A proved survivor stands on its proof, which make formal runs
            if verdict == "survived" and row["id"] in proved:
                verdict, reason = "proved-equivalent", f"proof: {proved[row['id']]['proof']}"
                proved_count += 1
            if verdict == "survived" and row["id"] in waived:
                verdict = "waived"
                waived_left.append(row["id"])
            if verdict in ("killed", "proved-equivalent"):
                passed += 1
                if row["id"] in waived:
                    waived_killed.append(row["id"])
            elif verdict != "waived":
                failed += 1
            out.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t{verdict}\t"
                      f"{seconds_of[row['id']]:.1f}\t{reason}\n")

    print(f"rows: {time.monotonic() - start:.0f} s at -j {args.jobs}", flush=True)
    counts = {}
    for verdict, _ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) +
          f"; of the survivors {proved_count} proved equivalent, {len(waived_left)} waived")
    print(f"waived: {len(waived_left)} still surviving ({' '.join(waived_left) or 'none'}), "
          f"{len(waived_killed)} now killed ({' '.join(waived_killed) or 'none'})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
