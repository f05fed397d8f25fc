#!/usr/bin/env python3
"""Feeds the effective SINR check with synthetic LLRs, right and wrong, and expects it to judge each."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402
import effective_sinr  # noqa: E402

PRBS = 60
SYMBOLS = [0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13]


def synthetic(rng, sinr_db, llr_scale, gain=1.0, extra_noise=0.0, erased_share=0.0):
    """Two UEs of one and two QPSK layers in two groups; x drawn at the MMSE SINR of each PRB."""
    case = {
        "data_symbols": SYMBOLS,
        "groups": [{"first_prb": 3, "prb_count": PRBS // 2, "ues": [1, 0]},
                   {"first_prb": 40, "prb_count": PRBS // 2, "ues": [0, 1]}],
        "ues": [{"layers": 2, "modulation": "QPSK"}, {"layers": 1, "modulation": "QPSK"}],
    }
    layout = case_image.Layout(case)
    order = layout.work_order()
    position = effective_sinr.ue_prb_index(layout)
    buffers = [np.zeros(size, dtype=np.int64) for size in effective_sinr.buffer_sizes(case, layout)]
    sent = np.zeros((len(order), len(SYMBOLS), 3, 12), dtype=complex)
    reference, beta, erased = {}, {}, {}
    scale = llr_scale / 256.0
    for seq, (g, _) in enumerate(order):
        for lane, (u, v, _, offset) in enumerate(layout.lanes(layout.groups[g])):
            sinr = 10.0 ** ((sinr_db + rng.uniform(-2.0, 2.0)) / 10.0)
            reference[(seq, lane)] = sinr
            beta[(seq, lane)] = int(round(4.0 * scale * sinr))
            erased[(seq, lane)] = rng.uniform() < erased_share
            bits = rng.integers(0, 2, (len(SYMBOLS), 12, 2))
            point = (1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])
            sent[seq, :, lane] = point / np.sqrt(2.0)
            half = 0.5 * beta[(seq, lane)]
            sigma = half / np.sqrt(sinr) * np.sqrt(1.0 + extra_noise)  # per axis
            noise = sigma * (rng.standard_normal(point.shape) + 1j * rng.standard_normal(point.shape))
            x = gain * half * point + noise
            x_re = np.clip(np.round(x.real), -127, 127)
            x_im = np.clip(np.round(x.imag), -127, 127)
            stride = sum(layout.ues[u])
            n_u = 12 * layout.prb_total[u]
            first = 12 * position[(seq, u)]
            rows = (np.arange(len(SYMBOLS))[:, None] * n_u + first + np.arange(12)[None, :]) * stride + offset
            buffers[u][rows] = x_re
            buffers[u][rows + 1] = x_im
    return case, layout, sent, reference, beta, erased, [b.astype(np.int8) for b in buffers]


def main():
    rng = np.random.default_rng(4242)
    trials = [
        ("right LLRs at 10 dB", dict(sinr_db=10.0, llr_scale=300), True),
        ("right LLRs at 30 dB", dict(sinr_db=30.0, llr_scale=6), True),
        ("gain 0.9 at 20 dB", dict(sinr_db=20.0, llr_scale=60, gain=0.9), False),
        ("error power 25% high at 10 dB", dict(sinr_db=10.0, llr_scale=300, extra_noise=0.25), False),
        ("saturated LLRs", dict(sinr_db=20.0, llr_scale=400), False),
        ("most PRBs erased", dict(sinr_db=10.0, llr_scale=300, erased_share=0.5), False),
    ]
    failures = 0
    for name, knobs, want in trials:
        got = effective_sinr.check(*synthetic(rng, **knobs))
        verdict = "as expected" if got == want else "WRONG"
        print(f"--- {name}: check {'passes' if got else 'fails'}, {verdict}")
        failures += int(got != want)
    if failures:
        print(f"TEST FAILED: {failures} synthetic cases judged wrongly")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
