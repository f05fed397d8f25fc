#!/usr/bin/env python3
"""Settles the number of SSOR correction steps: worst per-layer SINR loss against exact MMSE."""
import argparse

import numpy as np

PORTS = 32
LAYERS = 8
SEED_NAME = "ssor-corrections-study"


def channel(rng, rho):
    h = (rng.standard_normal((PORTS, LAYERS)) + 1j * rng.standard_normal((PORTS, LAYERS))) / np.sqrt(2)
    if rho > 0:
        idx = np.arange(PORTS)
        h = np.linalg.cholesky(rho ** np.abs(idx[:, None] - idx[None, :])) @ h
    return h


def sweep_operator(a, omega, sweeps):
    # Run the sweeps on each unit vector from the diagonal initial guess: column k of T.
    diag = np.diag(a).real
    t = np.zeros((LAYERS, LAYERS), complex)
    for k in range(LAYERS):
        b = np.zeros(LAYERS, complex)
        b[k] = 1
        s = b / diag
        for _ in range(sweeps):
            for order in (range(LAYERS), reversed(range(LAYERS))):
                for i in order:
                    rest = b[i] - a[i] @ s + a[i, i] * s[i]
                    s[i] = (1 - omega) * s[i] + omega / diag[i] * rest
        t[:, k] = s
    return t


def sinr(p, g):
    pg = p @ g
    gain = np.abs(np.diag(pg)) ** 2
    interference = np.sum(np.abs(pg) ** 2, axis=1) - gain
    noise = np.real(np.diag(p @ g @ p.conj().T))
    return gain / (interference + noise)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--max-corrections", type=int, default=8)
    args = parser.parse_args()
    rng = np.random.default_rng(sum(SEED_NAME.encode()))
    print("rho snr_db worst_loss_db_by_corrections(0..N) first_under_1dB")
    for rho in (0.0, 0.7):
        for snr_db in (0, 10, 20, 30):
            worst = np.zeros(args.max_corrections + 1)
            for _ in range(args.trials):
                h = channel(rng, rho) * np.sqrt(10 ** (snr_db / 10))
                g = h.conj().T @ h
                a = g + np.eye(LAYERS)
                exact = sinr(np.linalg.inv(a), g)
                t = sweep_operator(a, 1.0, 2)
                p = t.copy()
                for c in range(args.max_corrections + 1):
                    loss = np.max(10 * np.log10(exact / sinr(p, g)))
                    worst[c] = max(worst[c], loss)
                    p = p + t @ (np.eye(LAYERS) - a @ p)
            first = next((c for c in range(len(worst)) if worst[c] < 1.0), None)
            row = " ".join(f"{w:.2f}" for w in worst)
            print(f"{rho} {snr_db} {row} {first}")


if __name__ == "__main__":
    main()
