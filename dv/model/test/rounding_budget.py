#!/usr/bin/env python3
"""Loss of each rounding of the weight chain against double-precision MMSE, one stage at a time."""

import argparse
import ctypes
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "gen"))

import noise_floor  # noqa: E402

PORTS = 32
LAYERS = 8
ODD_PORT = 12
STAGES = ["unquantized Hw", "16-bit Hw", "exact M in 16-bit rows", "binary32 M16", "W16", "Wc"]


def draw(rng, rho, gains_db, snr_db, odd_port_db):
    """Quantized channel and noise table, scaled as dv/gen/case_image.py scales them (quarter of full scale)."""
    n = len(gains_db)
    h = (rng.standard_normal((PORTS, n)) + 1j * rng.standard_normal((PORTS, n))) / math.sqrt(2)
    if rho:
        index = np.arange(PORTS)
        h = np.linalg.cholesky(rho ** np.abs(index[:, None] - index[None, :])) @ h
    h = h * 10 ** (np.asarray(gains_db) / 20)
    variance = np.full(PORTS, 10.0 ** (-snr_db / 10.0))
    variance[ODD_PORT] *= 10.0 ** (odd_port_db / 10.0)
    power = np.sum(np.abs(h) ** 2, axis=1) + variance
    scale = 0.25 * 32767 / math.sqrt(power.max())
    hq = np.clip(np.round(h.real * scale), -32767, 32767) + 1j * np.clip(np.round(h.imag * scale), -32767, 32767)
    return hq, np.round(variance * scale ** 2).astype(np.int64)


def shift_round(v, s):
    return (v + (1 << (s - 1))) >> s if s > 0 else v


def rows_16(m, col_scale):
    """Rows of m with column j times col_scale_j, each rounded to 16-bit parts against its own largest part."""
    x = m * col_scale[None, :]
    out = np.zeros_like(x)
    for i in range(x.shape[0]):
        parts = np.abs(np.concatenate([x[i].real, x[i].imag]))
        step = 2.0 ** (14 - np.floor(np.log2(parts.max())))
        out[i] = (np.clip(np.round(x[i].real * step), -32767, 32767) +
                  1j * np.clip(np.round(x[i].imag * step), -32767, 32767)) / step
    return out


def stage_weights(lib, hq, table, shifts):
    """Weights of every stage (layers x ports, applied to the IQ samples) and the erased layers."""
    n = hq.shape[1]
    wp, kmin = noise_floor.model_whitening(lib, table)
    re = np.real(hq).astype(np.int64)
    im = np.imag(hq).astype(np.int64)
    eh = noise_floor.tile_exponent(re, im)
    e = eh + kmin
    hw_re = np.clip(shift_round((re << eh) * wp[:, None], 15), -32767, 32767)
    hw_im = np.clip(shift_round((im << eh) * wp[:, None], 15), -32767, 32767)
    hw = hw_re + 1j * hw_im

    # The model's PRB functions
    gram = ((noise_floor.Cint * LAYERS) * LAYERS)()
    g_re = hw_re.T @ hw_re + hw_im.T @ hw_im
    g_im = hw_re.T @ hw_im - hw_im.T @ hw_re
    for i in range(n):
        for j in range(i, n):
            gram[i][j].re = int(g_re[i, j])
            gram[i][j].im = int(g_im[i, j])
    hw_c = (((ctypes.c_int16 * 2) * LAYERS) * PORTS)()
    for p in range(PORTS):
        for j in range(n):
            hw_c[p][j][0] = int(hw_re[p, j])
            hw_c[p][j][1] = int(hw_im[p, j])
    col_shift = (ctypes.c_int * LAYERS)()
    if shifts:
        lib.smo_column_shifts(n, hw_c, col_shift)
    qms = (ctypes.c_int * LAYERS)(*([8] * LAYERS))
    ldl = noise_floor.LdlOut()
    lib.smo_ldl_prb(n, gram, e, col_shift, qms, ctypes.c_uint16(512), ctypes.byref(ldl))
    whiten = noise_floor.Whiten()
    whiten.kmin = kmin
    for p in range(PORTS):
        whiten.wp[p] = int(wp[p])
    weights = noise_floor.Weights()
    lib.smo_weights_prb(ctypes.byref(ldl), ctypes.byref(whiten), hw_c, col_shift, ctypes.byref(weights))

    c = np.array(col_shift[:n])
    m16 = np.array([[complex(ldl.m16[i][j].re, ldl.m16[i][j].im) for j in range(n)] for i in range(n)])
    sw = np.array(weights.sw[:n])
    wc = np.array([[complex(weights.wc[i][p].re, weights.wc[i][p].im) for p in range(PORTS)] for i in range(n)])

    # Stages in double precision
    hw_shifted = hw * (2.0 ** c)[None, :]
    wm = m16 @ hw_shifted.conj().T
    wm_re = np.real(wm).astype(np.int64)
    wm_im = np.imag(wm).astype(np.int64)
    w16 = np.array([np.clip(shift_round(wm_re[i], sw[i]), -32767, 32767) +
                    1j * np.clip(shift_round(wm_im[i], sw[i]), -32767, 32767) for i in range(n)])
    a = (hw.conj().T @ hw) * 2.0 ** (-2 * e) + np.eye(n)
    m_exact = np.linalg.inv(a)
    h_exact = hq * 2.0 ** eh * wp[:, None] / 2 ** 15
    a_exact = (h_exact.conj().T @ h_exact) * 2.0 ** (-2 * e) + np.eye(n)
    stages = [np.linalg.inv(a_exact) @ h_exact.conj().T,
              m_exact @ hw.conj().T,
              rows_16(m_exact, 2.0 ** -c) @ hw_shifted.conj().T,
              wm, w16]
    return [w * wp[None, :] for w in stages] + [wc], np.array(ldl.erased[:n], bool)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rho", type=float, default=0.7, help="port correlation")
    parser.add_argument("--spread-db", type=float, default=30.0, help="layer gains from 0 to this, evenly")
    parser.add_argument("--snr-db", type=float, default=0.0, help="per-port SNR of the weakest layer")
    parser.add_argument("--odd-port-db", type=float, default=0.0, help="noise of port 12 against the others")
    parser.add_argument("--prbs", type=int, default=100)
    parser.add_argument("--no-shifts", action="store_true", help="every column shift forced to 0")
    parser.add_argument("--seed", default="larch", help="seed name (its first eight characters count)")
    args = parser.parse_args()

    lib = noise_floor.load_model(ROOT / "build" / "model_budget")
    rng = np.random.default_rng(noise_floor.seed_value(args.seed))
    gains = np.linspace(0.0, args.spread_db, LAYERS)
    worst = np.zeros(len(STAGES))
    worst_layer = None
    for _ in range(args.prbs):
        hq, table = draw(rng, args.rho, gains, args.snr_db, args.odd_port_db)
        variance = np.maximum(table, 1).astype(float)
        reference = noise_floor.mmse_sinr(hq, variance)
        weights, erased = stage_weights(lib, hq, table, not args.no_shifts)
        losses = np.array([10 * np.log10(reference / noise_floor.delivered_sinr(w, hq, variance)) for w in weights])
        losses[:, erased] = 0.0
        worst = np.maximum(worst, losses.max(axis=1))
        layer = int(np.argmax(losses[-1]))
        if worst_layer is None or losses[-1, layer] > worst_layer[-1]:
            worst_layer = losses[:, layer]

    print(f"# {args.prbs} PRBs, 8 layers at 0 to {args.spread_db:g} dB above {args.snr_db:g} dB, rho {args.rho:g}, "
          f"port {ODD_PORT} noise {args.odd_port_db:+g} dB, shifts {'off' if args.no_shifts else 'on'}")
    print("# stage worst_loss_db worst_layer_loss_db")
    for name, value, layer_value in zip(STAGES, worst, worst_layer):
        print(f"{name:24s} {value:.4f} {layer_value:.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
