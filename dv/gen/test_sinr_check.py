#!/usr/bin/env python3
"""Feeds the SINR check with exact and deliberately wrong dumps and expects the right verdicts."""

import struct
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402

CHECK = Path(__file__).with_name("sinr_check.py")


def dump_line(job, seq, prb, layer, report, erased, value):
    word = struct.unpack("<I", struct.pack("<f", value))[0]
    return f"{job} 0000 {seq} {prb} {layer} {report} {erased} {word:08x} {value:g}"


def exact_rows(reference):
    rows = []
    for line in open(reference):
        if line.startswith("#"):
            continue
        job, seq, prb, layer, report, sinr, erased = line.split()
        rows.append([int(job), int(seq), int(prb), int(layer), int(report), int(erased == "1"), float(sinr)])
    return rows


def verdict(reference, rows, path):
    with open(path, "w") as f:
        f.write("# job desc_index seq_prb prb layer report_idx erased sinr_hex sinr\n")
        for row in rows:
            f.write(dump_line(*row) + "\n")
    result = subprocess.run([sys.executable, str(CHECK), "--ref", str(reference), "--dump", str(path), "--quiet"],
                            capture_output=True, text=True)
    return result.returncode == 0, result.stdout.strip()


def main():
    out = case_image.ROOT / "build" / "gen" / "selftest"
    _, accuracy_ref, _ = case_image.build(case_image.load_case("accuracy_rayleigh_10db"), out)
    _, erased_ref, _ = case_image.build(case_image.load_case("identical_columns_low_noise"), out)
    base = exact_rows(accuracy_ref)
    erased = exact_rows(erased_ref)
    for row in erased:
        row[6] = 0.0

    def changed(rows, index, **fields):
        rows = [list(r) for r in rows]
        for name, value in fields.items():
            rows[index][["job", "seq", "prb", "layer", "report", "erased", "sinr"].index(name)] = value
        return rows

    scenarios = [
        ("exact values", accuracy_ref, base, True),
        ("0.2 dB high", accuracy_ref, changed(base, 5, sinr=base[5][6] * 10 ** 0.02), True),
        ("0.3 dB high", accuracy_ref, changed(base, 5, sinr=base[5][6] * 10 ** 0.03), False),
        ("0.3 dB low", accuracy_ref, changed(base, 17, sinr=base[17][6] * 10 ** -0.03), False),
        ("one statistic missing", accuracy_ref, base[:-1], False),
        ("one statistic twice", accuracy_ref, base + [base[3]], False),
        ("wrong report index", accuracy_ref, changed(base, 9, report=base[9][4] ^ 1), False),
        ("wrong PRB", accuracy_ref, changed(base, 9, prb=base[9][2] + 1), False),
        ("erased without cause", accuracy_ref, changed(base, 2, erased=1, sinr=0.0), False),
        ("zero SINR", accuracy_ref, changed(base, 2, sinr=0.0), False),
        ("identical columns erased", erased_ref, erased, True),
        ("identical columns kept", erased_ref, changed(erased, 0, erased=0, sinr=1.0), False),
    ]
    failures = 0
    for index, (title, reference, rows, expect_pass) in enumerate(scenarios):
        passed, line = verdict(reference, rows, out / f"dump_{index}.txt")
        good = passed == expect_pass
        failures += not good
        print(f"{'ok ' if good else 'BAD'} {title:28} expected {'PASS' if expect_pass else 'FAIL'}: {line}")
    print("TEST PASSED" if not failures else f"TEST FAILED: {failures} wrong verdicts")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
