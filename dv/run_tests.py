#!/usr/bin/env python3
"""Run the tests listed in dv/**/tests.list and report one line per test."""

import argparse
import fnmatch
import os
import re
import select
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LOG_DIR = ROOT / "build" / "tests"
DEFAULT_TIMEOUT = 300
KINDS = ("sim", "script")
SIM_KEYS = {"files", "top", "seed", "plusargs", "params", "defines", "random_init", "timeout", "expect"}
SCRIPT_KEYS = {"cmd", "timeout", "expect"}
PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$")

# A program that did not start: the shell exits 126 or 127, and a script that starts programs itself leaves the
# words of the shell, the loader or Python in its log
NOT_STARTED = "not run: could not start"
START_FAILURE = re.compile(
    r"Text file busy|command not found|cannot execute|bad interpreter"
    r"|^[^\s:]+: (line \d+: )?[^:]+: No such file or directory$"
    r"|in _execute_child$|cannot open shared object file|error while loading shared libraries"
    r"|\.so: (file too short|invalid ELF header)"
)

# A line that reports a failure. Simulators print "ERROR:", "FATAL:",
# "%Error" or "Error:"; testbenches print "TEST FAILED".
FAIL_LINE = re.compile(
    r"TEST FAILED|%Error|%Fatal|\bERROR\b|\bFATAL\b|(^|\s)Error:|[Aa]ssertion (failed|failure)|AssertFail"
)


class Slots:
    """Slots for our programs: tokens of the jobserver of the make that started us, else a count of our own.

    Under make -j every recipe has one slot that needs no token. With own=True our first program runs on it and
    every further one takes a token, which goes back to make as soon as that program ends. The fifo is read
    without blocking and tried again later, so a waiting runner never holds up make.
    """

    def __init__(self, limit, own=True):
        self.limit = max(1, limit)
        self.own_free = own
        self.held = 0
        self.lock = threading.Lock()
        self.fifo = jobserver_fifo()

    def take(self):
        """A slot, or None when none is free now; it goes back by give()."""
        with self.lock:
            if self.held >= self.limit:
                return None
            if self.fifo is None:
                slot = "counted"
            elif self.own_free:
                self.own_free = False
                slot = "own"
            else:
                try:
                    slot = os.read(self.fifo, 1)
                except BlockingIOError:
                    return None
                if not slot:
                    return None
            self.held += 1
            return slot

    def wait(self, stop=None):
        """A slot once one is free, or None if stop is set first."""
        while stop is None or not stop.is_set():
            slot = self.take()
            if slot is not None:
                return slot
            # Wake as soon as a token comes back, as make's own waiting recipes do. With only a sleep between
            # tries, three of the six equivalence proofs of a make ci on a loaded machine got no slot in 30 minutes.
            if self.fifo is None:
                time.sleep(0.2)
            else:
                select.select([self.fifo], [], [], 0.2)
        return None

    def give(self, slot):
        with self.lock:
            self.held -= 1
            if slot == "own":
                self.own_free = True
            elif isinstance(slot, bytes):
                os.write(self.fifo, slot)


def jobserver_fifo():
    """The jobserver that MAKEFLAGS names as fifo:PATH, opened non-blocking for this process, or None."""
    for word in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if word.startswith("--jobserver-auth=fifo:"):
            try:
                return os.open(word.split(":", 1)[1], os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                return None
    return None


def earlier_seconds(path):
    """Seconds of each test in a results file of an earlier run, for the order of this one."""
    seconds = {}
    if path is None or not path.is_file():
        return seconds
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^(PASS\*?|FAIL|KNOWN-FAIL)\s+(\S+)\s+([\d.]+) s", line)
        if match and float(match.group(3)) > 0:
            seconds[match.group(2)] = float(match.group(3))
    return seconds


def committed_tree():
    """HEAD's commit when the checkout holds exactly HEAD (nothing changed or untracked), else None."""
    try:
        head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True, text=True, check=True)
        status = subprocess.run(["git", "status", "--porcelain"], cwd=ROOT, capture_output=True, text=True,
                                check=True)
    except (OSError, subprocess.CalledProcessError):
        return None
    return head.stdout.strip() if not status.stdout.strip() else None


class Test:
    def __init__(self, name, kind, fields, origin):
        self.name = name
        self.kind = kind
        self.fields = fields
        self.origin = origin
        self.problem = None
        self.verdict = None
        self.reason = ""
        self.seconds = 0.0

    @property
    def known_fail(self):
        # A test that was not run never reached its known failure, so it fails like any other
        return (self.problem is None and self.fields.get("expect") == "known-fail"
                and not self.reason.startswith("not run"))

    @property
    def timeout(self):
        return int(self.fields.get("timeout", DEFAULT_TIMEOUT))


def parse_list(path):
    tests = []
    rel = path.relative_to(ROOT)
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        origin = f"{rel}:{number}"
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            tests.append(broken(origin, f"cannot split the line: {error}"))
            continue
        if not words:
            continue
        if len(words) < 2:
            tests.append(broken(origin, "a test needs a name and a kind"))
            continue
        name, kind, rest = words[0], words[1], words[2:]
        fields = {}
        test = Test(name, kind, fields, origin)
        for word in rest:
            key, equals, value = word.partition("=")
            if not equals or not key:
                test.problem = f"field '{word}' is not key=value"
                break
            if key in fields:
                test.problem = f"field '{key}' given twice"
                break
            fields[key] = value
        if test.problem is None:
            test.problem = check_fields(test)
        tests.append(test)
    return tests


def broken(origin, problem):
    test = Test(origin, "?", {}, origin)
    test.problem = problem
    return test


def check_fields(test):
    if not re.fullmatch(r"[A-Za-z0-9_.-]+", test.name):
        return f"name '{test.name}' may hold only letters, digits, '_', '.' and '-'"
    if test.kind not in KINDS:
        return f"unknown kind '{test.kind}'"
    allowed = SIM_KEYS if test.kind == "sim" else SCRIPT_KEYS
    unknown = sorted(set(test.fields) - allowed)
    if unknown:
        return f"unknown field(s) {', '.join(unknown)}"
    required = ("files", "top") if test.kind == "sim" else ("cmd",)
    missing = [key for key in required if not test.fields.get(key)]
    if missing:
        return f"missing field(s) {', '.join(missing)}"
    if "expect" in test.fields and test.fields["expect"] != "known-fail":
        return "expect takes only known-fail"
    for key in ("timeout", "seed"):
        if key in test.fields and not test.fields[key].isdigit():
            return f"{key} must be a whole number"
    return None


def format_pairs(text, template_variable):
    """Turn 'A=1,B' into the simulator's own words for each pair."""
    if not text:
        return ""
    template = os.environ.get(template_variable)
    if not template:
        raise RuntimeError(f"{template_variable} is not set (run the tests through make)")
    words = []
    for pair in text.split(","):
        name, _, value = pair.partition("=")
        words.append(template.format(name=name, value=value))
    return " ".join(words)


def sim_command(test, workdir, seed_override):
    template = os.environ.get("SIM_CMD")
    if not template:
        raise RuntimeError("SIM_CMD is not set (run the tests through make)")
    files = ROOT / test.fields["files"]
    if not files.is_file():
        raise RuntimeError(f"file list {test.fields['files']} is missing")
    seed = seed_override if seed_override is not None else test.fields.get("seed", "1")
    random_init = ""
    if test.fields.get("random_init"):
        init_template = os.environ.get("SIM_RANDOM_INIT")
        if not init_template:
            raise RuntimeError("SIM_RANDOM_INIT is not set (run the tests through make)")
        random_init = init_template.format(seed=seed, module=test.fields["random_init"])
    return template.format(
        files=shlex.quote(test.fields["files"]),
        top=test.fields["top"],
        seed=seed,
        plusargs=test.fields.get("plusargs", ""),
        params=format_pairs(test.fields.get("params", ""), "SIM_PARAM"),
        defines=format_pairs(test.fields.get("defines", ""), "SIM_DEFINE"),
        random_init=random_init,
        workdir=shlex.quote(str(workdir)),
        name=test.name,
    )


def start_failure(code, log_text):
    """Why the test's program did not start, or None."""
    for line in log_text.splitlines():
        if START_FAILURE.search(line.strip()):
            return line.strip()[:100]
    if code in (126, 127):
        return f"exit code {code}"
    return None


def judge(log_text):
    passed = False
    for line in log_text.splitlines():
        if FAIL_LINE.search(line):
            return f"log reports: {line.strip()[:120]}"
        if PASS_LINE.match(line):
            passed = True
    if not passed:
        return "no TEST PASSED line"
    return None


STOPPED = "not run: stopped after another test failed"


def run_one(test, seed_override, stop=None, running=None):
    start = time.monotonic()
    if stop is not None and stop.is_set():
        return "FAIL", STOPPED, 0.0
    log_path = LOG_DIR / f"{test.name}.log"
    workdir = LOG_DIR / test.name
    workdir.mkdir(parents=True, exist_ok=True)
    try:
        if test.kind == "sim":
            command = sim_command(test, workdir, seed_override)
        else:
            command = test.fields["cmd"]
    except (RuntimeError, KeyError, ValueError, IndexError) as error:
        log_path.write_text(f"not run: {error}\n")
        return "FAIL", f"not run: {error}", time.monotonic() - start

    environment = dict(os.environ, TEST_NAME=test.name, TEST_WORKDIR=str(workdir))
    header = f"# {test.origin}\n# {command}\n"
    with open(log_path, "w") as log:
        log.write(header)
        log.flush()
        process = subprocess.Popen(
            ["bash", "-c", command],
            cwd=ROOT,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            env=environment,
            start_new_session=True,
        )
        if running is not None:
            running[test.name] = process
        try:
            code = process.wait(timeout=test.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "FAIL", f"timed out after {test.timeout} s", time.monotonic() - start
        finally:
            if running is not None:
                running.pop(test.name, None)
        if code != 0 and stop is not None and stop.is_set():
            return "FAIL", STOPPED, time.monotonic() - start

    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")[len(header):]
    if code != 0:
        cause = start_failure(code, text)
        if cause:
            return "FAIL", f"{NOT_STARTED} ({cause})", seconds
        return "FAIL", f"exit code {code}", seconds
    reason = judge(text)
    if reason:
        return "FAIL", reason, seconds
    return "PASS", "", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test names or globs, also comma-separated")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seed", help="run every simulation with this seed")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--summary", type=Path, help="also write the closing lines to this file")
    parser.add_argument("--results", type=Path,
                        help="also write every test's line to this file, headed by the commit that was tested")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="after the first test that fails (not by a time-out), start no test and stop the rest")
    parser.add_argument("--file", type=Path, action="append", default=[],
                        help="read only this list, from the repository root, instead of every dv/**/tests.list")
    parser.add_argument("--order", type=Path,
                        help="results file of an earlier run; its longest tests start first (default: --results)")
    parser.add_argument("--shortest-first", action="store_true",
                        help="start the shortest tests of --order first, for a run that stops at its first failure")
    args = parser.parse_args()

    if args.file:
        lists = [(ROOT / path).resolve() for path in args.file]
        missing = [str(path) for path in lists if not path.is_file() or ROOT not in path.parents]
        if missing:
            print(f"no such list in the repository: {', '.join(missing)}")
            print("0 passed, 1 failed")
            return 1
    else:
        lists = sorted((ROOT / "dv").glob("**/tests.list"))
    tests = [test for path in lists for test in parse_list(path)]

    seen = {}
    for test in tests:
        if test.name in seen and test.problem is None:
            test.problem = f"name already used at {seen[test.name]}"
        seen.setdefault(test.name, test.origin)

    patterns = [word for text in args.patterns for word in text.split(",") if word]
    if patterns:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]

    if args.list:
        for test in tests:
            marker = "  (known-fail)" if test.known_fail else ""
            print(f"{test.name:40} {test.kind:7} {test.origin}{marker}")
        return 0

    LOG_DIR.mkdir(parents=True, exist_ok=True)
    # Longest first, so that no long test starts last. A test that an earlier run did not time is taken to need
    # its whole time-out.
    earlier = earlier_seconds(args.order or args.results)
    for stale in (args.summary, args.results):
        if stale and stale.exists():
            stale.unlink()
    # Taken before any test runs, so that the file names the tree the tests saw
    tree = committed_tree()
    lines = []
    if not tests:
        print("no test matches" if patterns else "no tests listed")
        print("0 passed, 0 failed")
        return 1

    print_lock = threading.Lock()

    def report(test):
        label = test.verdict
        if test.known_fail:
            label = "KNOWN-FAIL" if test.verdict == "FAIL" else "PASS*"
        note = f"  {test.reason}" if test.reason else ""
        if test.verdict == "FAIL" and test.problem is None:
            note += f"  (build/tests/{test.name}.log)"
        if test.known_fail and test.verdict == "PASS":
            note += "  passes but is marked known-fail"
        with print_lock:
            line = f"{label:10} {test.name:40} {test.seconds:7.1f} s{note}"
            lines.append(line)
            print(line, flush=True)

    runnable = []
    for test in tests:
        if test.problem:
            test.verdict, test.reason = "FAIL", f"bad entry at {test.origin}: {test.problem}"
            report(test)
        else:
            runnable.append(test)

    stop = threading.Event() if args.stop_on_fail else None
    running = {}
    slots = Slots(args.jobs)

    def task(test, slot):
        # A test that is not run stays FAIL; only a finished run can pass
        test.verdict = "FAIL"
        try:
            test.verdict, test.reason, test.seconds = run_one(test, args.seed, stop, running)
        except Exception as error:  # a crash of the runner around one test fails that test
            test.verdict, test.reason = "FAIL", f"not run: runner error {error!r}"
        finally:
            if slot is not None:
                slots.give(slot)
        report(test)
        if stop is not None and test.verdict == "FAIL" and not test.known_fail and \
                not test.reason.startswith(("timed out", "not run")):
            stop.set()
            for process in list(running.values()):
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

    threads = []
    for test in sorted(runnable, key=lambda t: earlier.get(t.name, t.timeout), reverse=not args.shortest_first):
        # After a stop the rest need no slot, since run_one returns at once
        slot = slots.wait(stop)
        thread = threading.Thread(target=task, args=(test, slot))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()

    passed = sum(1 for t in tests if t.verdict == "PASS")
    failed = sum(1 for t in tests if t.verdict == "FAIL" and not t.known_fail)
    known_failing = sum(1 for t in tests if t.verdict == "FAIL" and t.known_fail)
    known_passing = sum(1 for t in tests if t.verdict == "PASS" and t.known_fail)
    closing = (f"known-fail: {known_failing} still failing, {known_passing} now passing\n"
               f"{passed} passed, {failed} failed\n")
    print(closing, end="")
    if args.summary:
        args.summary.write_text(closing)
    if args.results:
        # Only a run of every listed test on a committed tree can stand in for another run of the same tests
        whole = not (patterns or args.file or args.seed)
        header = f"# tree {tree if tree and whole else 'none'}\n"
        args.results.write_text(header + "".join(line + "\n" for line in lines) + closing)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
