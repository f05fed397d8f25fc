#!/usr/bin/env python3
"""Cycles, simulation time and verdict of every run of make soak, from the runner's lines and the logs."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LOG_DIR = ROOT / "build" / "tests"
RESULT_LINE = re.compile(r"^(PASS\*?|FAIL|KNOWN-FAIL)\s+(\S+)\s+([\d.]+) s(.*)$")
START_LINE = re.compile(r"^test (\S+) seed (\d+) precoder (\d)")
CYCLES_LINE = re.compile(r"^simulated (\d+) cycles")
STATS_LINE = re.compile(r"stats: .* (\d+) bytes checked, \d+ SINR stats, (\d+) entries")
FIRST_FAIL = re.compile(r"MISMATCH: (.*)|TEST FAILED: (.*)")


def read_log(name):
    facts = {"build": "?", "cycles": None, "bytes": None, "entries": None, "first": ""}
    path = LOG_DIR / f"{name}.log"
    if not path.is_file():
        facts["first"] = f"no log at {path.relative_to(ROOT)}"
        return facts
    for line in path.read_text(errors="replace").splitlines():
        start = START_LINE.match(line)
        if start:
            facts["build"] = "precoder" if start.group(3) == "1" else "uplink"
        cycles = CYCLES_LINE.match(line)
        if cycles:
            facts["cycles"] = int(cycles.group(1))
        stats = STATS_LINE.search(line)
        if stats:
            facts["bytes"] = int(stats.group(1))
            facts["entries"] = int(stats.group(2))
        fail = FIRST_FAIL.search(line)
        if fail and not facts["first"]:
            facts["first"] = (fail.group(1) or fail.group(2)).strip()[:100]
    # A unit testbench names no build and writes no completion entries, only its cycle count
    if facts["build"] == "?" and facts["cycles"] is not None:
        facts["build"] = "unit"
    return facts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runner_output", type=Path)
    parser.add_argument("--wall", type=int, help="wall time of the whole run in seconds")
    args = parser.parse_args()

    rows = []
    for line in args.runner_output.read_text().splitlines():
        match = RESULT_LINE.match(line)
        if match:
            verdict, name, seconds, _ = match.groups()
            rows.append((name, verdict, float(seconds), read_log(name)))
    if not rows:
        print(f"soak: no result lines in {args.runner_output}")
        return 1

    status = 0
    print(f"{'run':28} {'build':9} {'verdict':10} {'entries':>7} {'cycles':>10} {'seconds':>8}  first mismatch")
    for name, verdict, seconds, facts in rows:
        cycles = f"{facts['cycles']:,}" if facts["cycles"] is not None else "-"
        entries = facts["entries"] if facts["entries"] is not None else "-"
        print(f"{name:28} {facts['build']:9} {verdict:10} {entries:>7} {cycles:>10} {seconds:8.1f}  "
              f"{facts['first']}")
        if verdict.startswith("PASS") and (facts["cycles"] is None or
                                           (facts["entries"] is None and facts["build"] != "unit")):
            print(f"soak: {name} passed without its cycle count or statistics line in its log")
            status = 1

    # Totals by build
    for build in ("uplink", "precoder", "unit", "?"):
        chosen = [row for row in rows if row[3]["build"] == build]
        if not chosen:
            continue
        passed = sum(1 for row in chosen if row[1].startswith("PASS"))
        known = sum(1 for row in chosen if row[1] == "KNOWN-FAIL")
        cycles = sum(row[3]["cycles"] or 0 for row in chosen)
        entries = sum(row[3]["entries"] or 0 for row in chosen)
        checked = sum(row[3]["bytes"] or 0 for row in chosen)
        seconds = sum(row[2] for row in chosen)
        print(f"{build}: {len(chosen)} runs, {passed} passed, {len(chosen) - passed - known} failed, "
              f"{known} known-fail, {entries:,} completion entries, {checked:,} bytes checked, "
              f"{cycles:,} cycles simulated, {seconds:,.0f} s of simulation")
    if args.wall is not None:
        print(f"wall time {args.wall:,} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
