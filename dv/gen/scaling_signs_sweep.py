#!/usr/bin/env python3
"""Counts LLRs whose sign is opposite to the unrounded max-log LLR over llr_scale and SINR, on the reference model."""

import argparse
import copy
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import case_image  # noqa: E402
import effective_sinr  # noqa: E402
import run_case  # noqa: E402
import scaling_signs  # noqa: E402

ROOT = case_image.ROOT
SUBCARRIERS = case_image.SUBCARRIERS


def layer_llrs(buffers, layout, position, symbols, seq, lane):
    u, v, _, offset = layout.lanes(layout.groups[layout.work_order()[seq][0]])[lane]
    qm = layout.ues[u][v]
    stride = sum(layout.ues[u])
    n_u = SUBCARRIERS * layout.prb_total[u]
    start = SUBCARRIERS * position[(seq, u)]
    rows = (np.arange(symbols)[:, None] * n_u + start + np.arange(SUBCARRIERS)[None, :]) * stride + offset
    return qm, buffers[u][rows[:, :, None] + np.arange(qm)[None, None, :]].astype(np.int64)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", default="llr_signs_30to80db_scale256", help="case whose groups and UEs are used")
    parser.add_argument("--scales", default="1,4,16,64,256,1024,4096,16384,65535")
    parser.add_argument("--snrs", default="5.4,15.4,25.4,35.4,45.4,55.4,65.4", help="port SNR of the case, dB")
    args = parser.parse_args()

    base = case_image.load_case(args.case)
    out_root = ROOT / "build" / "gen" / "scaling_signs_sweep"
    lib = None
    bands = {}
    for scale in [int(v) for v in args.scales.split(",")]:
        for snr in [float(v) for v in args.snrs.split(",")]:
            case = copy.deepcopy(base)
            case.update(name=f"sweep_scale{scale}_snr{snr:g}", llr_scale=scale, snr_db=snr)
            case["seed"] = {"name": f"sweep-{scale}-{snr:g}", "value": 7000 + scale % 997 + int(10 * snr)}
            out_dir = out_root / case["name"]
            image, _, _ = case_image.build(case, out_dir)
            lib = lib or run_case.load_model(out_dir)
            layout = case_image.Layout(case)
            ran, handle = run_case.run_model(lib, image, out_dir / "sinr.txt")
            if not ran:
                print(f"sweep: the model did not complete {case['name']}")
                return 1
            buffers = effective_sinr.llrs_from_model(lib, case, layout)
            sinr = run_case.model_sinr(lib, handle, layout)
            _, erased = effective_sinr.model_layer_values(lib, handle, layout)
            position = effective_sinr.ue_prb_index(layout)
            symbols = len(case["data_symbols"])
            for seq in range(len(layout.work_order())):
                for lane in range(len(layout.lanes(layout.groups[layout.work_order()[seq][0]]))):
                    qm, llr = layer_llrs(buffers, layout, position, symbols, seq, lane)
                    lam, gain, x = scaling_signs.model_values(lib, handle, seq, lane, symbols)
                    beta = 2.0 / math.sqrt(scaling_signs.ENERGY[qm]) * lam * gain
                    if erased[(seq, lane)] or beta <= 0.0:
                        continue
                    reference = scaling_signs.reference_llrs(qm, beta, x)
                    confident, opposite = scaling_signs.compare(llr, reference)
                    band = 10 * math.floor(math.log10(sinr[(seq, lane)]))
                    entry = bands.setdefault((qm, scale, band), [0, 0, 0.0, math.inf, 0.0])
                    entry[0] += confident
                    entry[1] += int(np.sum(opposite))
                    if opposite.any():
                        entry[2] = max(entry[2], float(np.max(np.abs(reference[opposite]))))
                    entry[3] = min(entry[3], beta)
                    entry[4] = max(entry[4], beta)
            lib.smo_model_retire(handle)

    print("modulation  llr_scale  SINR (dB)   reference >= 1  opposite  largest |reference|  beta")
    totals = {}
    for (qm, scale, band), (confident, opposite, largest, low, high) in sorted(bands.items()):
        total = totals.setdefault(qm, [0, 0])
        total[0] += confident
        total[1] += opposite
        if opposite:
            print(f"{scaling_signs.MODULATION_NAMES[qm]:>10} {scale:10d}  {band:4d} to {band + 10:<4d} {confident:15d} "
                  f"{opposite:9d} {largest:20.2f}  {low:.3g} to {high:.3g}")
    for qm, (confident, opposite) in sorted(totals.items()):
        print(f"{scaling_signs.MODULATION_NAMES[qm]}: {opposite} of {confident} LLRs with a reference of 1 or more "
              f"have the opposite sign")
    return 0


if __name__ == "__main__":
    sys.exit(main())
