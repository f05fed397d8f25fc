#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a Verilator info file, against a floor in percent."""
import sys
from collections import defaultdict


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: coverage_summary.py INFO FLOOR_PERCENT")
    info, floor = sys.argv[1], float(sys.argv[2])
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
    if not lines or not branches:
        sys.exit("coverage: no line or branch points of rtl/ in " + info)
    line_pct = 100.0 * sum(lines.values()) / len(lines)
    branch_pct = 100.0 * sum(branches.values()) / len(branches)
    print(f"coverage of rtl/: lines {sum(lines.values())}/{len(lines)} {line_pct:.1f}%, "
          f"branches {sum(branches.values())}/{len(branches)} {branch_pct:.1f}% (floor {floor:.0f}%)")
    sys.exit(0 if line_pct >= floor and branch_pct >= floor else 1)


if __name__ == "__main__":
    main()
