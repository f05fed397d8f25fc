#!/usr/bin/env python3
"""Checks the layers of a case with an all-zero channel column on the reference model against the specification."""

import argparse
import ctypes
import struct
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import case_image  # noqa: E402
import effective_sinr  # noqa: E402
import run_case  # noqa: E402
import weight_checks  # noqa: E402

ROOT = case_image.ROOT

# c_Q, e_Q and the cap on lambda of doc/ldl.rst as binary32 bit patterns
C_Q = {2: 0x403504F3, 4: 0x3FA1E89B, 6: 0x3F1E01B3, 8: 0x3E9D130E}
E_Q = {2: 0x3FB504F3, 4: 0x3F21E89B, 6: 0x3E9E01B3, 8: 0x3E1D130E}
LAMBDA_MAX = {2: 0x47B504F3, 4: 0x4786EC81, 6: 0x476D028C, 8: 0x475E85A9}


def f32(bits):
    return np.uint32(bits).view(np.float32)


def zero_lane_values(qm, llr_scale):
    """SINR bits and beta of a kept lane whose Gram row is zero and whose A_jj is 1.0."""
    a = case_image.recip32(np.float32(1.0))
    gain = np.float32(np.float32(1.0) - a)
    ra = case_image.recip32(a)
    sinr = np.float32(gain * ra)
    k = np.float32(f32(C_Q[qm]) * np.float32(llr_scale / 256.0))
    lam = min(np.float32(k * ra), f32(LAMBDA_MAX[qm]))
    product = np.float32(np.float32(lam * gain) * f32(E_Q[qm]))
    beta = min((1 << 18) - 1, int(np.floor(np.float64(product) + 0.5)))
    return int(sinr.view(np.uint32)), beta


def report_record(lib, index):
    """sinr, mse, re_count and prb_count of one report record as the model expects them."""
    value = ctypes.c_ubyte()
    data = bytearray(16)
    for i in range(16):
        if not lib.smo_model_expect(case_image.REPORT_BASE + 16 * index + i, ctypes.byref(value)):
            return None
        data[i] = value.value
    return struct.unpack("<ffII", bytes(data))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case name in dv/tests/cases")
    args = parser.parse_args()

    case = case_image.load_case(args.case)
    out_dir = ROOT / "build" / "gen" / "zero_layer" / case["name"]
    image, reference, _ = case_image.build(case, out_dir)
    layout = case_image.Layout(case)
    lib = run_case.load_model(out_dir)
    ran, handle = run_case.run_model(lib, image, out_dir / f"{case['name']}.sinr.txt")
    if not ran:
        print("TEST FAILED: the model did not complete the job")
        return 1

    problems = []
    checked = 0
    buffers = effective_sinr.llrs_from_model(lib, case, layout)
    position = effective_sinr.ue_prb_index(layout)
    symbols = len(case["data_symbols"])
    bits, flag, beta = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
    zero_keys = set()
    records = {}
    for seq, (g, prb) in enumerate(layout.work_order()):
        group = layout.groups[g]
        lanes = layout.lanes(group)
        for lane in case_image.zero_lanes(case, layout, group):
            u, v, report, offset = lanes[lane]
            qm = layout.ues[u][v]
            zero_keys.add((seq, lane))
            records.setdefault(report, 0)
            records[report] += 1
            where = f"PRB {prb} (#{seq}) lane {lane}"
            want_sinr, want_beta = zero_lane_values(qm, case.get("llr_scale", 512))
            lib.smo_model_stat(handle, seq, lane, ctypes.byref(bits), ctypes.byref(flag))
            lib.smo_model_beta(handle, seq, lane, ctypes.byref(beta))
            if flag.value:
                problems.append(f"{where}: erased, but a zero column gives a reliable pivot of 1.0")
            if (bits.value & 0xFFFFFFFF) != want_sinr:
                problems.append(f"{where}: SINR 0x{bits.value & 0xFFFFFFFF:08x}, expected 0x{want_sinr:08x}")
            if beta.value != want_beta:
                problems.append(f"{where}: beta {beta.value}, expected {want_beta}")
            row = weight_checks.model_weights(lib, handle, seq, lane)
            if np.any(row):
                problems.append(f"{where}: {int(np.count_nonzero(row))} nonzero column weights")

            # Every LLR of the lane is zero
            stride = sum(layout.ues[u])
            n_u = case_image.SUBCARRIERS * layout.prb_total[u]
            start = case_image.SUBCARRIERS * position[(seq, u)]
            rows = (np.arange(symbols)[:, None] * n_u + start + np.arange(case_image.SUBCARRIERS)[None, :]) * stride
            llr = buffers[u][(rows + offset)[:, :, None] + np.arange(qm)[None, None, :]]
            if np.any(llr):
                problems.append(f"{where}: {int(np.count_nonzero(llr))} nonzero LLRs of {llr.size}")
            checked += 1

    # A zero layer counts in its report's PRBs but gives no EVM sample, because its beta is 0
    for report, prbs in sorted(records.items()):
        record = report_record(lib, report)
        if record is None:
            problems.append(f"report {report}: no record from the model")
            continue
        sinr, mse, re_count, prb_count = record
        if prb_count != prbs:
            problems.append(f"report {report}: prb_count {prb_count}, expected {prbs}")
        if re_count != 0 or mse != 0.0:
            problems.append(f"report {report}: re_count {re_count} and mse {mse:g}, expected 0 and 0")
        print(f"report {report}: sinr {sinr:.6g}, mse {mse:.6g}, re_count {re_count}, prb_count {prb_count}")

    # The other layers' weights against MMSE, with the zero layers left out
    _, erased = effective_sinr.model_layer_values(lib, handle, layout)
    others = {key: value or key in zero_keys for key, value in erased.items()}
    weights_ok = weight_checks.check_weight_sinr(lib, handle, case, layout, out_dir,
                                                 effective_sinr.read_reference(reference), others,
                                                 case.get("sinr_limit_db", 0.25))
    lib.smo_model_retire(handle)

    for problem in problems[:40]:
        print(f"  mismatch: {problem}")
    print(f"Zero layers {'PASS' if not problems and checked else 'FAIL'}: {checked} layers and PRBs, "
          f"{len(problems)} mismatches")
    if problems or not checked:
        print("TEST FAILED: a zero layer differs from the specification")
        return 1
    if not weights_ok:
        print("TEST FAILED: SINR of the weights outside the reference")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
