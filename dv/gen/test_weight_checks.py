#!/usr/bin/env python3
"""Feeds the weight SINR and LLR sign checks with right and deliberately wrong inputs and expects the right verdicts."""

import math
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import case_image  # noqa: E402
import weight_checks  # noqa: E402

CHECK = Path(__file__).with_name("sinr_check.py")


def weight_scenarios(rng):
    """(title, worst deviation in dB of a weight set from the MMSE SINR, expected within 1 dB)."""
    index = np.arange(case_image.PORTS)
    factor = np.linalg.cholesky(0.9 ** np.abs(index[:, None] - index[None, :]))
    h = factor @ (rng.standard_normal((case_image.PORTS, 4)) + 1j * rng.standard_normal((case_image.PORTS, 4)))
    h *= 30.0
    variance = rng.uniform(0.5, 2.0, case_image.PORTS)
    whitened = h / np.sqrt(variance)[:, None]
    a = whitened.conj().T @ whitened + np.eye(4)
    inverse = np.linalg.inv(a)
    mmse_sinr = 1.0 / np.real(np.diag(inverse)) - 1.0
    mmse = inverse @ h.conj().T / variance[None, :]
    matched = h.conj().T / variance[None, :]

    def worst(rows):
        return max(abs(10 * math.log10(weight_checks.weight_sinr(rows[i], h, variance, i) / mmse_sinr[i]))
                   for i in range(4))

    noisy = mmse + 0.02 * np.abs(mmse).max() * (rng.standard_normal(mmse.shape) + 1j * rng.standard_normal(mmse.shape))
    return [
        ("MMSE weights", worst(mmse), True),
        ("MMSE weights, rows scaled", worst(mmse * np.array([[0.3], [2.0], [-1.0], [1j]])), True),
        ("MMSE weights rounded to integers", worst(np.round(mmse * 2 ** 14 / np.abs(mmse).max())), True),
        ("matched filter", worst(matched), False),
        ("MMSE weights with 2% noise", worst(noisy), False),
    ]


def sinr_verdict(reference, rows, path, limit, erasure="ldl"):
    with open(path, "w") as f:
        f.write("# job desc_index seq_prb prb layer report_idx erased sinr_hex sinr\n")
        for job, seq, prb, layer, report, value, *erased in rows:
            word = np.float32(value).view(np.uint32)
            f.write(f"{job} 0000 {seq} {prb} {layer} {report} {int(bool(erased and erased[0]))} {int(word):08x} "
                    f"{value:g}\n")
    result = subprocess.run([sys.executable, str(CHECK), "--ref", str(reference), "--dump", str(path), "--quiet",
                             "--limit-db", str(limit), "--erasure", erasure], capture_output=True, text=True)
    return result.returncode == 0, result.stdout.strip()


def reference_rows(reference):
    rows = []
    for line in open(reference):
        if not line.startswith("#"):
            job, seq, prb, layer, report_index, value, _ = line.split()
            rows.append([int(job), int(seq), int(prb), int(layer), int(report_index), float(value)])
    return rows


def llr_buffers(case, layout, bits, value):
    """LLR buffers placed by the interface's formula, each LLR +value for bit 0 and -value for bit 1."""
    symbols = len(case["data_symbols"])
    order = layout.work_order()
    buffers = []
    for u, qms in enumerate(layout.ues):
        buffers.append(np.zeros(symbols * 12 * layout.prb_total[u] * sum(qms), dtype=np.int8))
    for u, qms in enumerate(layout.ues):
        prbs = sorted(prb for g, prb in order if u in layout.groups[g]["ues"])
        for seq, (g, prb) in enumerate(order):
            lanes = layout.lanes(layout.groups[g])
            for lane, (lane_ue, v, _, _) in enumerate(lanes):
                if lane_ue != u:
                    continue
                for l in range(symbols):
                    for k in range(12):
                        sub = 12 * prbs.index(prb) + k
                        start = (l * 12 * layout.prb_total[u] + sub) * sum(qms) + sum(qms[:v])
                        for b in range(qms[v]):
                            buffers[u][start + b] = value if bits[seq, l, lane, k, b] == 0 else -value
    return buffers


def main():
    out = case_image.ROOT / "build" / "gen" / "selftest_weights"
    rng = np.random.default_rng(sum(b"weight-check-selftest"))
    failures = 0

    def report(title, passed, expect_pass, line):
        nonlocal failures
        good = passed == expect_pass
        failures += not good
        print(f"{'ok ' if good else 'BAD'} {title:36} expected {'PASS' if expect_pass else 'FAIL'}: {line}")

    for title, deviation, expect_pass in weight_scenarios(rng):
        report(title, deviation <= 1.0, expect_pass, f"worst {deviation:.3f} dB from the MMSE SINR")

    # SINR statistics against a 1 dB limit
    _, reference, _ = case_image.build(case_image.load_case("ssor_accuracy_rayleigh_10db"), out)
    rows = reference_rows(reference)
    for title, index, db, expect_pass in [("0.9 dB high, limit 1 dB", 4, 0.9, True),
                                          ("1.1 dB low, limit 1 dB", 11, -1.1, False)]:
        changed = [list(r) for r in rows]
        changed[index][5] *= 10 ** (db / 10)
        passed, line = sinr_verdict(reference, changed, out / f"dump_{index}.txt", 1.0)
        report(title, passed, expect_pass, line)

    # Erasures in SSOR mode: a good layer must not be erased, a layer exact mode may erase may go either way
    erased_good = [list(r) for r in rows]
    erased_good[6] = erased_good[6][:5] + [0.0, 1]
    passed, line = sinr_verdict(reference, erased_good, out / "dump_erased_good.txt", 1.0, "ssor")
    report("SSOR erases a 10 dB layer", passed, False, line)
    _, identical, _ = case_image.build(case_image.load_case("ssor_identical_columns_low_noise"), out)
    pairs = reference_rows(identical)
    for title, erase_first, expect_pass in [("SSOR erases one of two identical", 1, True),
                                            ("SSOR keeps both identical columns", 0, True)]:
        rows_identical = [list(r) + [0] for r in pairs]
        if erase_first:
            for r in rows_identical:
                if r[3] == 0:
                    r[5], r[6] = 0.0, 1
        passed, line = sinr_verdict(identical, rows_identical, out / f"dump_identical_{erase_first}.txt", 1.0, "ssor")
        report(title, passed, expect_pass, line)

    # Confident signs on the mixed case
    case = case_image.load_case("ssor_mixed_1layer_8layer_qpsk_256qam")
    case_image.build(case, out)
    layout = case_image.Layout(case)
    bits = np.load(out / f"{case['name']}.bits.npy")
    erased = {(seq, lane): False for seq, (g, _) in enumerate(layout.work_order())
              for lane in range(len(layout.lanes(layout.groups[g])))}
    right = llr_buffers(case, layout, bits, 127)
    flipped = [b.copy() for b in right]
    flipped[2][1001] = -flipped[2][1001]
    weak = [(-np.sign(b.astype(int)) * 126).astype(np.int8) for b in right]
    for title, buffers, expect_pass in [("all LLRs at 127 with the right sign", right, True),
                                        ("one LLR at 127 with the wrong sign", flipped, False),
                                        ("every sign wrong, none at 127", weak, True)]:
        passed = weight_checks.check_confident_signs(case, layout, bits, buffers, erased)
        report(title, passed, expect_pass, "")

    print("TEST PASSED" if not failures else f"TEST FAILED: {failures} wrong verdicts")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
