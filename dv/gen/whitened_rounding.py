#!/usr/bin/env python3
"""What rounding the whitened channel to integers costs the SINR of a layer far below the others."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402
import noise_floor  # noqa: E402

PORTS = case_image.PORTS
SEED_NAME = "whitened-rounding-dipper"


def mmse_sinr(h):
    a = h.conj().T @ h + np.eye(h.shape[1])
    inverse_diag = np.real(np.diag(np.linalg.inv(a)))
    return 10.0 * np.log10(1.0 / inverse_diag - 1.0)


def deviation(rng, gap_db, snr_db, strong, dead_port):
    """dB between the weak layer's MMSE SINR on the rounded whitened channel and on the exact one, for one PRB."""
    lanes = strong + 1
    h = (rng.standard_normal((PORTS, lanes)) + 1j * rng.standard_normal((PORTS, lanes))) / np.sqrt(2.0)
    h[:, -1] *= 10.0 ** (-gap_db / 20.0)
    variance = np.full(PORTS, 10.0 ** (-snr_db / 10.0))
    if dead_port:
        h[0, :] = 0.0
        variance[0] = 0.0
    scale = 0.25 * case_image.INT16_MAX / np.sqrt(np.max(np.sum(np.abs(h) ** 2, axis=1) + variance))
    re, im = case_image.quantize(h * scale)
    table = np.round(variance * scale**2).astype(np.int64)

    # Whitening as doc/arithmetic.rst gives it, against double precision on the same samples
    wp, kmin = noise_floor.whitening(table)
    eh = case_image.shift_of(re, im)
    parts = [np.clip(((part << eh) * wp[:, None] + (1 << 14)) >> 15, -case_image.INT16_MAX, case_image.INT16_MAX)
             for part in (re, im)]
    rounded = (parts[0] + 1j * parts[1]) * 2.0 ** -(eh + kmin)
    exact = (re + 1j * im) / np.sqrt(noise_floor.floored_variance(table))[:, None]
    return mmse_sinr(rounded)[-1] - mmse_sinr(exact)[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--gaps", default="40,50,55,60", help="dB of the weak layer below the strong ones")
    parser.add_argument("--snr-db", type=float, default=30.0, help="SNR per port of the strong layers")
    parser.add_argument("--strong", type=int, default=3, help="number of strong layers")
    parser.add_argument("--prbs", type=int, default=200, help="PRBs per gap")
    parser.add_argument("--dead-port", action="store_true", help="port 0 dead, so the floor sets kmin")
    parser.add_argument("--limit-db", type=float, default=0.25)
    args = parser.parse_args()
    rng = np.random.default_rng(noise_floor.seed_value(SEED_NAME))
    print(f"{'gap dB':>6} {'worst dB':>8} {'mean dB':>8} {'above limit':>11}")
    for gap in (float(g) for g in args.gaps.split(",")):
        values = np.array([deviation(rng, gap, args.snr_db, args.strong, args.dead_port) for _ in range(args.prbs)])
        worst = values[np.argmax(np.abs(values))]
        above = np.mean(np.abs(values) > args.limit_db)
        print(f"{gap:6.1f} {worst:8.3f} {np.mean(values):8.3f} {100 * above:10.1f}%")


if __name__ == "__main__":
    main()
