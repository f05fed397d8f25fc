#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover bins, from Verilator's coverage data."""
import argparse
import re
import sys
from collections import defaultdict

FIELD = "\x01"
VALUE = "\x02"


def code_coverage(info):
    lines = {}
    branches = defaultdict(bool)
    keep = False
    source = ""
    with open(info) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                source = line[3:]
                keep = source.startswith("rtl/")
            elif keep and line.startswith("DA:"):
                number, hits = line[3:].split(",")[:2]
                key = (source, number)
                lines[key] = lines.get(key, False) or int(hits) > 0
            elif keep and line.startswith("BRDA:"):
                number, block, branch, taken = line[5:].split(",")
                if branch.startswith("block"):
                    continue
                branches[(source, number, block, branch)] |= taken not in ("-", "0")
    return lines, branches


def cover_bins(data_files):
    """Hit counts per covergroup.coverpoint.bin, summed over every data file."""
    hits = defaultdict(int)
    for path in data_files:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for raw in handle:
                match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split(VALUE, 1) for item in match.group(1).split(FIELD) if VALUE in item)
                if fields.get("t") != "covergroup":
                    continue
                group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
                parts = fields.get("h", "").split(".")
                if not group or len(parts) < 3:
                    sys.exit("coverage: cannot read the cover point " + repr(match.group(1)))
                hits[f"{group}.{parts[-2]}.{parts[-1]}"] += int(match.group(2))
    return hits


def plan_bins(plan):
    """Bins of the plan's cover table: {name: is_hole}. Rows are covergroup, point, bins, tests."""
    bins = {}
    rows = []
    in_table = False
    with open(plan) as handle:
        for raw in handle:
            if raw.startswith(".. list-table:: Cover points"):
                in_table = True
                continue
            if not in_table:
                continue
            if raw.strip() and not raw.startswith(" "):
                break
            if raw.startswith("   * - "):
                rows.append([raw[7:].strip()])
            elif raw.startswith("     - ") and rows:
                rows[-1].append(raw[7:].strip())
            elif raw.startswith("       ") and rows and raw.strip():
                rows[-1][-1] += " " + raw.strip()
    if not rows:
        sys.exit(f"coverage: no table 'Cover points' in {plan}")
    for row in rows[1:]:
        if len(row) != 4:
            sys.exit(f"coverage: cover table row of {len(row)} cells in {plan}: {row}")
        group, point, names, tests = (re.sub(r"``", "", cell) for cell in row)
        for name in re.split(r"[,\s]+", names.strip()):
            if name:
                bins[f"{group}.{point}.{name}"] = "hole" in tests.split()
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("floor", type=float)
    parser.add_argument("--plan", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    lines, branches = code_coverage(args.info)
    if not lines or not branches:
        sys.exit("coverage: no line or branch points of rtl/ in " + args.info)
    line_pct = 100.0 * sum(lines.values()) / len(lines)
    branch_pct = 100.0 * sum(branches.values()) / len(branches)
    print(f"coverage of rtl/: lines {sum(lines.values())}/{len(lines)} {line_pct:.1f}%, "
          f"branches {sum(branches.values())}/{len(branches)} {branch_pct:.1f}% (floor {args.floor:.0f}%)")
    status = 0 if line_pct >= args.floor and branch_pct >= args.floor else 1

    hits = cover_bins(args.data)
    planned = plan_bins(args.plan)
    missing = sorted(name for name in planned if name not in hits)
    unplanned = sorted(name for name in hits if name not in planned)
    open_bins = sorted(name for name, hole in planned.items() if name in hits and hits[name] == 0 and not hole)
    holes_hit = sorted(name for name, hole in planned.items() if hole and hits.get(name, 0) > 0)
    hit = sum(1 for name in planned if hits.get(name, 0) > 0)
    holes = sum(1 for hole in planned.values() if hole)
    print(f"cover bins: {hit}/{len(planned)} hit, {holes} listed as holes")
    for name in missing:
        print(f"  not in the coverage data: {name}")
    for name in unplanned:
        print(f"  not in the test plan: {name}")
    for name in open_bins:
        print(f"  not hit: {name}")
    for name in holes_hit:
        print(f"  hit, but listed as a hole: {name}")
    if missing or unplanned or open_bins or holes_hit:
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
