#!/usr/bin/env python3
"""Double-precision RZF downlink precoder and the per-layer SINR at each UE, for the precoder cases."""

import argparse
import sys

import numpy as np

try:
    from py3gpp import nrSymbolModulate
except ImportError:
    sys.exit("rzf_reference: py3gpp is not installed (pip install py3gpp==0.6.0)")

PORTS = 32
MODULATIONS = {"QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}


def draw_channel(rng, layers, rho=None):
    """Unit-power 32 x layers channel, i.i.d. or with port correlation rho^|p - p'|."""
    h = (rng.standard_normal((PORTS, layers)) + 1j * rng.standard_normal((PORTS, layers))) / np.sqrt(2.0)
    if rho is not None:
        index = np.arange(PORTS)
        h = np.linalg.cholesky(rho ** np.abs(index[:, None] - index[None, :])) @ h
    return h


def layer_symbols(rng, modulation, count):
    """Unit-energy symbols of TS 38.211 section 5.1."""
    bits = rng.integers(0, 2, count * MODULATIONS[modulation])
    return np.asarray(nrSymbolModulate(bits, modulation), dtype=complex)


def rzf_precoder(h, alpha):
    """P = H^* (H^T H^* + alpha I)^-1 with unit-norm columns; h is ports x layers."""
    layers = h.shape[1]
    p = h.conj() @ np.linalg.inv(h.T @ h.conj() + alpha * np.eye(layers))
    norms = np.linalg.norm(p, axis=0)
    return p / np.where(norms > 0.0, norms, 1.0)


def sinr_from_gains(c, sigma2, distortion=None):
    """SINR of each layer from the effective L x L matrix C = H^T P, unit symbol power and UE noise sigma2."""
    power = np.abs(c) ** 2
    signal = np.diag(power)
    interference = power.sum(axis=1) - signal
    extra = np.zeros(len(signal)) if distortion is None else distortion
    return signal / (interference + extra + sigma2)


def reference_sinr(h, alpha, sigma2):
    """Per-layer SINR of double-precision RZF with normalized columns."""
    return sinr_from_gains(h.T @ rzf_precoder(h, alpha), sigma2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--layers", type=int, default=8)
    parser.add_argument("--rho", type=float, default=None, help="port correlation (i.i.d. when not given)")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    h = draw_channel(rng, args.layers, args.rho)
    print("snr_db  mean_sinr_db  min_sinr_db")
    for snr_db in (0, 10, 20, 30):
        sigma2 = 10.0 ** (-snr_db / 10.0)
        sinr = 10.0 * np.log10(reference_sinr(h, sigma2, sigma2))
        print(f"{snr_db:6d}  {sinr.mean():12.3f}  {sinr.min():11.3f}")


if __name__ == "__main__":
    main()
