#!/usr/bin/env python3
"""Compares a SINR statistics dump with the double-precision MMSE reference of its case."""

import argparse
import math
import struct
import sys
from collections import defaultdict

LIMIT_DB = 0.25

# SSOR mode erases a layer whose filter gain is below 2^-10. Against the MMSE gain SINR / (1 + SINR) we require
# an erasure below 2^-11 and allow one up to 2^-9, the same factor of two either way as the pivot rule. A layer
# that exact mode may erase (an unreliable pivot) may be erased in SSOR mode too, but need not be.
SSOR_GAIN_FLOOR = 2.0 ** -10


def ssor_erasure(sinr, pivots):
    gain = sinr / (1.0 + sinr)
    if gain < SSOR_GAIN_FLOOR / 2.0:
        return "1"
    if gain < SSOR_GAIN_FLOOR * 2.0 or pivots != "0":
        return "a"
    return "0"


def read_reference(path):
    rows = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        job, seq, prb, layer, report, sinr, erased = line.split()
        rows[(int(job), int(seq), int(layer))] = (int(prb), int(report), float(sinr), erased)
    return rows


def read_dump(path):
    """Rows of the testbench dump: job desc_index seq_prb prb layer report_idx erased sinr_hex sinr."""
    rows = []
    problems = []
    for number, line in enumerate(open(path), start=1):
        if line.startswith("#") or not line.strip():
            continue
        words = line.split()
        if len(words) != 9:
            problems.append(f"dump line {number} unreadable: {line.strip()}")
            continue
        job, _, seq, prb, layer, report, erased, sinr_hex, _ = words
        sinr = struct.unpack("<f", struct.pack("<I", int(sinr_hex, 16)))[0]
        prb = None if prb == "-" else int(prb)
        report = None if report == "-" else int(report)
        rows.append(((int(job), int(seq), int(layer)), prb, report, int(erased), sinr))
    return rows, problems


def compare(reference, dump_rows, problems, limit_db=LIMIT_DB, erasure="ldl"):
    seen = set()
    deviations = defaultdict(list)
    erased_agree = 0
    for key, prb, report, erased, sinr in dump_rows:
        if key in seen:
            problems.append(f"job {key[0]} PRB #{key[1]} layer {key[2]}: statistic given twice")
            continue
        seen.add(key)
        if key not in reference:
            problems.append(f"job {key[0]} PRB #{key[1]} layer {key[2]}: statistic not in the reference")
            continue
        ref_prb, ref_report, ref_sinr, ref_erased = reference[key]
        if erasure == "ssor":
            ref_erased = ssor_erasure(ref_sinr, ref_erased)
        where = f"job {key[0]} PRB {ref_prb} (#{key[1]}) layer {key[2]}"
        if prb is not None and prb != ref_prb:
            problems.append(f"{where}: tagged with PRB {prb}")
        if report is not None and report != ref_report:
            problems.append(f"{where}: tagged with report index {report}, expected {ref_report}")
        if erased:
            if ref_erased == "0":
                reason = f"the reference gain is {ref_sinr / (1 + ref_sinr):.3g} and its pivots are reliable" \
                    if erasure == "ssor" else "the reference pivots are reliable and no gain is above 2^12"
                problems.append(f"{where}: erased, but {reason}")
            else:
                erased_agree += 1
            continue
        if ref_erased == "1":
            problems.append(f"{where}: not erased, but the reference rules it out" if erasure == "ssor" else
                            f"{where}: not erased, but a reference pivot is unreliable or a gain is above 2^12")
            continue
        if not sinr > 0.0 or math.isinf(sinr):
            problems.append(f"{where}: SINR {sinr!r} is not a positive number")
            continue
        deviation = 10.0 * math.log10(sinr / ref_sinr)
        deviations[(key[0], ref_report)].append(deviation)
        if abs(deviation) > limit_db:
            problems.append(f"{where}: {10 * math.log10(sinr):.3f} dB against {10 * math.log10(ref_sinr):.3f} dB")
    for key in sorted(set(reference) - seen):
        problems.append(f"job {key[0]} PRB #{key[1]} layer {key[2]}: no statistic in the dump")
    return deviations, erased_agree


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ref", required=True, help="reference written by case_image.py")
    parser.add_argument("--dump", required=True, help="SINR statistics dump")
    parser.add_argument("--quiet", action="store_true", help="print only the verdict line")
    parser.add_argument("--limit-db", type=float, default=LIMIT_DB, help="largest deviation per statistic")
    parser.add_argument("--erasure", choices=["ldl", "ssor"], default="ldl",
                        help="erasures predicted from the LDL pivots (exact mode) or from the MMSE gain (SSOR mode)")
    args = parser.parse_args()

    reference = read_reference(args.ref)
    dump_rows, problems = read_dump(args.dump)
    deviations, erased_agree = compare(reference, dump_rows, problems, args.limit_db, args.erasure)

    if not args.quiet:
        print(f"{'job':>3} {'report':>6} {'PRBs':>5} {'max dB':>8} {'mean dB':>8} {'ref mean dB':>11}")
        for (job, report), values in sorted(deviations.items()):
            ref_mean = [10 * math.log10(r[2]) for r in reference.values() if r[1] == report]
            print(f"{job:3} {report:6} {len(values):5} {max(values, key=abs):8.4f} {sum(values) / len(values):8.4f} "
                  f"{sum(ref_mean) / len(ref_mean):11.2f}")
        for problem in problems[:40]:
            print(f"  mismatch: {problem}")
        if len(problems) > 40:
            print(f"  ... {len(problems) - 40} more")

    compared = sum(len(v) for v in deviations.values())
    worst = max((abs(d) for v in deviations.values() for d in v), default=0.0)
    if not reference:
        problems.append("the reference is empty")
    verdict = "PASS" if not problems else "FAIL"
    print(f"SINR accuracy {verdict}: {compared} statistics within {worst:.4f} dB (limit {args.limit_db} dB), "
          f"{erased_agree} erased as predicted, {len(problems)} mismatches")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
