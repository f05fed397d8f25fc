#!/usr/bin/env python3
"""Sign-off figures of one routed unit, from the reports of the layout flow."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"


class Unreadable(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Unreadable(f"{path} is missing")
    return path.read_text(errors="replace")


def one(pattern, text, where):
    matches = re.findall(pattern, text, re.MULTILINE)
    if len(matches) != 1:
        raise Unreadable(f"{where}: expected one line '{pattern}', found {len(matches)}")
    return matches[0]


def signoff(reports):
    path = reports / "6_signoff.rpt"
    text = read(path)
    figures = {}
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            worst, total = one(
                rf"^timing {corner} {check} worst {NUMBER} total_negative {NUMBER}$", text, path)
            figures[(corner, check)] = (float(worst), float(total))
    figures["routed"] = one(r"^routed ([01])$", text, path) == "1"
    figures["antenna_nets"] = int(one(r"^antenna_nets (\d+)$", text, path))
    figures["die_area"] = float(one(rf"^die_area {NUMBER}$", text, path))
    figures["core_area"] = float(one(rf"^core_area {NUMBER}$", text, path))
    figures["cells"], figures["cell_area"] = one(rf"^cells (\d+) area {NUMBER}$", text, path)
    figures["macros"], figures["macro_area"] = one(rf"^macros (\d+) area {NUMBER}$", text, path)
    figures["utilization"] = float(one(rf"^utilization {NUMBER}$", text, path))

    # Worst paths of each corner and check, as the summary of report_checks
    paths = {}
    for block in re.split(r"^paths ", text, flags=re.MULTILINE)[1:]:
        lines = block.splitlines()
        corner, check = lines[0].split()
        rows = []
        for line in lines[1:]:
            if (not line.strip() or line.startswith("Startpoint") or set(line.strip()) == {"-"}
                    or line.strip() == "No paths found."):
                continue
            match = re.match(rf"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+{NUMBER}$", line)
            if not match:
                raise Unreadable(f"{path}: cannot read the path line '{line}'")
            rows.append((match.group(1), match.group(2), float(match.group(3))))
        paths[(corner, check)] = rows
    for key in figures:
        if isinstance(key, tuple) and key not in paths:
            raise Unreadable(f"{path}: no paths section for {key[0]} {key[1]}")
    figures["paths"] = paths
    return figures


def latency(reports):
    path = reports / "6_clock_latency.rpt"
    text = read(path)
    return {corner: float(one(rf"^latency {corner} mean {NUMBER} earliest {NUMBER} latest {NUMBER}$",
                              text, path)[0])
            for corner in ("WC", "BC")}


def drc_count(reports):
    # The router writes an empty file when no violation is left
    text = read(reports / "5_route_drc.rpt")
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def power(reports):
    path = reports / "6_finish.rpt"
    text = read(path)
    section = text.split("report_power", 1)
    if len(section) != 2:
        raise Unreadable(f"{path} has no report_power section")
    totals = {}
    for corner in ("WC", "BC"):
        block = section[1].split(f"Corner: {corner}\n", 1)
        if len(block) != 2:
            raise Unreadable(f"{path}: no power of corner {corner}")
        match = re.search(rf"^Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", block[1],
                          re.MULTILINE)
        if not match:
            raise Unreadable(f"{path}: no total power of corner {corner}")
        totals[corner] = float(match.group(4))
    return totals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path, help="reports folder of the flow")
    parser.add_argument("--name", default="", help="unit name for the first line")
    args = parser.parse_args()

    try:
        figures = signoff(args.reports)
        drc = drc_count(args.reports)
        watts = power(args.reports)
        clock = latency(args.reports)
        from_inputs = [slack for _, _, slack in figures["paths"].get(("WC", "setup_from_inputs"), [])]
        if not from_inputs:
            raise Unreadable("6_signoff.rpt: no setup path from the inputs at WC")
    except Unreadable as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    lines = [f"unit:                  {args.name or args.reports}"]
    for corner, check in (("WC", "setup"), ("BC", "hold"), ("WC", "hold"), ("BC", "setup")):
        worst, total = figures[(corner, check)]
        lines.append(f"{check} {corner} (ps):        worst {worst:.1f}, total negative {total:.1f}")
    lines += [
        f"die / core area (um2):  {figures['die_area']:.1f} / {figures['core_area']:.1f}",
        f"utilization:            {figures['utilization']:.1f}%",
        f"cells:                  {figures['cells']} ({float(figures['cell_area']):.1f} um2)",
        f"macros:                 {figures['macros']} ({float(figures['macro_area']):.1f} um2)",
        f"all nets routed:        {'yes' if figures['routed'] else 'no'}",
        f"router DRC violations:  {drc}",
        f"antenna nets:           {figures['antenna_nets']}",
        f"power WC / BC (mW):     {watts['WC'] * 1e3:.3f} / {watts['BC'] * 1e3:.3f}",
        f"clock latency WC / BC:  {clock['WC']:.1f} / {clock['BC']:.1f} ps, mean at the registers",
        f"setup WC from inputs:   worst {min(from_inputs):.1f} ps",
    ]

    failures = []
    for (corner, check), (worst, _) in ((key, value) for key, value in figures.items()
                                        if isinstance(key, tuple)):
        if worst < 0:
            failures.append(f"{check} at {corner}")
            for start, end, slack in figures["paths"][(corner, check)]:
                if slack < 0:
                    lines.append(f"  {check} {corner} {slack:.1f} ps: {start} -> {end}")
    if not figures["routed"]:
        failures.append("unrouted nets")
    if drc:
        failures.append("router DRC")
    if figures["antenna_nets"]:
        failures.append("antennas")
    lines.append("sign-off:               " + ("met" if not failures
                                              else "missed (" + ", ".join(failures) + ")"))
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
