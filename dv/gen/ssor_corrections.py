#!/usr/bin/env python3
"""SINR loss of SSOR mode's fixed-point weights against double-precision MMSE, by squaring count."""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ssor_fixed  # noqa: E402

PORTS = 32
LAYERS = 8
INT16_MAX = 32767
SEED_NAME = "ssor-squarings-larch"


def seed_value(name):
    return int.from_bytes(name.encode(), "little") % (1 << 63)


def draw_channels(rng, count, rho):
    """Unit-power channels as dv/gen/case_image.py draws them, count x ports x layers."""
    h = (rng.standard_normal((count, PORTS, LAYERS)) + 1j * rng.standard_normal((count, PORTS, LAYERS))) / np.sqrt(2.0)
    if rho > 0:
        index = np.arange(PORTS)
        h = np.linalg.cholesky(rho ** np.abs(index[:, None] - index[None, :])) @ h
    return h


def quantize(values):
    return (np.clip(np.round(values.real), -INT16_MAX, INT16_MAX).astype(np.int64),
            np.clip(np.round(values.imag), -INT16_MAX, INT16_MAX).astype(np.int64))


def tile_exponent(re, im):
    """Largest n in 0..15 with every part times 2^n inside 16 bits, per channel."""
    high = np.maximum(re.max(axis=(1, 2)), im.max(axis=(1, 2)))
    low = np.minimum(re.min(axis=(1, 2)), im.min(axis=(1, 2)))
    exponent = np.zeros(re.shape[0], np.int64)
    for k in range(16):
        fits = (high * (1 << k) <= INT16_MAX) & (low * (1 << k) >= -32768)
        exponent = np.where(fits, k, exponent)
    return exponent


def whitening(variance_lsb2):
    """wp and kmin of equal-variance ports (doc/ldl.rst)."""
    v = np.float32(min(max(variance_lsb2, 1), 0xFFFFFF00))
    k = int(ssor_fixed.exponent_of(v)) // 2
    r = ssor_fixed.rsqrt_base(ssor_fixed.scale2(v, -2 * k))
    wp = min(INT16_MAX, int(np.floor(np.float64(r) * 2.0 ** 15 + 0.5)))
    return wp, k


def block_gram(h, snr_db, power=LAYERS):
    """Gram entries, exponent E and column shifts as the block forms them, and the whitened channel H' it uses."""
    variance = 10.0 ** (-snr_db / 10.0)
    scale = 0.25 * INT16_MAX / np.sqrt(power + variance)
    re, im = quantize(h * scale)
    eh = tile_exponent(re, im)
    hm_re = re << eh[:, None, None]
    hm_im = im << eh[:, None, None]
    wp, kmin = whitening(int(np.round(variance * scale ** 2)))
    hw_re = ssor_fixed.sat16(ssor_fixed.shift_round(hm_re * wp, 15))
    hw_im = ssor_fixed.sat16(ssor_fixed.shift_round(hm_im * wp, 15))
    g_re = np.swapaxes(hw_re, 1, 2) @ hw_re + np.swapaxes(hw_im, 1, 2) @ hw_im
    g_im = np.swapaxes(hw_re, 1, 2) @ hw_im - np.swapaxes(hw_im, 1, 2) @ hw_re
    exponent = eh + kmin
    h_prime = (hw_re + 1j * hw_im) * np.ldexp(1.0, -exponent)[:, None, None]
    shifts = ssor_fixed.column_shifts(hw_re, hw_im, np.full(h.shape[0], LAYERS))
    return g_re, g_im, exponent, h_prime, shifts


def filter_sinr(f, h):
    """SINR of each layer of filter f on channel h with unit noise."""
    fh = f @ h
    gain = np.abs(np.diagonal(fh, axis1=1, axis2=2)) ** 2
    interference = np.sum(np.abs(fh) ** 2, axis=2) - gain
    noise = np.sum(np.abs(f) ** 2, axis=2)
    return gain / np.maximum(interference + noise, 1e-300)


def evaluate(h, snr_db, omega, sweeps, squarings, shifted=True, power=LAYERS):
    true_h = h / np.sqrt(10.0 ** (-snr_db / 10.0))
    g_re, g_im, exponent, h_prime, shifts = block_gram(h, snr_db, power)
    if not shifted:
        shifts = np.zeros_like(shifts)
    count = h.shape[0]
    out = ssor_fixed.ssor_batch(g_re, g_im, exponent, np.full(count, LAYERS), np.full((count, LAYERS), 8), omega,
                                sweeps, 256, shifts, squarings=squarings)
    gram = np.conj(np.swapaxes(true_h, 1, 2)) @ true_h
    mmse = np.linalg.inv(gram + np.eye(LAYERS))
    exact_sinr = 1.0 / np.real(np.diagonal(mmse, axis1=1, axis2=2)) - 1.0
    m = (out["m_re"] + 1j * out["m_im"]) * np.ldexp(1.0, shifts[:, None, :] - out["em"][:, :, None])
    fixed_sinr = filter_sinr(m @ np.conj(np.swapaxes(h_prime, 1, 2)), true_h)
    erased = out["erased"]
    loss = 10 * np.log10(exact_sinr / np.maximum(fixed_sinr, 1e-300))
    loss = np.where(erased, 10 * np.log10(1 + exact_sinr), loss)
    reported = np.where(erased, np.nan, out["sinr"].astype(np.float64))
    report_error = np.abs(10 * np.log10(reported / fixed_sinr))
    return {
        "worst_loss": float(np.max(loss)),
        "p999_loss": float(np.quantile(loss.max(axis=1), 0.999)),
        "worst_report": float(np.nanmax(report_error)) if np.any(~erased) else float("nan"),
        "erased": int(np.sum(erased)),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=10000)
    parser.add_argument("--squarings", default="4,5,6,7")
    parser.add_argument("--omega", type=int, default=128)
    parser.add_argument("--sweeps", type=int, default=2)
    parser.add_argument("--points", default="0:0,0:10,0:20,0:30,0.7:0,0.7:10,0.7:20,0.7:30")
    parser.add_argument("--seed", default=SEED_NAME)
    parser.add_argument("--limit-db", type=float, help="exit 1 when a worst loss reaches this figure")
    parser.add_argument("--no-shifts", action="store_true", help="every column shift 0, to measure what they buy")
    parser.add_argument("--spread-db", type=float, default=0.0,
                        help="layer gains from 0 to this figure, interleaved over two UEs as in the layer-spread cases")
    args = parser.parse_args()
    missed = []
    counts = [int(c) for c in args.squarings.split(",")]
    print(f"# {args.channels} channels a point, seed {args.seed}, omega {args.omega}/128, {args.sweeps} sweeps, "
          f"column shifts {'off' if args.no_shifts else 'on'}, layer gains 0 to {args.spread_db:g} dB")
    print("# rho snr_db squarings worst_loss_db p99.9_loss_db worst_report_error_db erased_layers")
    for point in args.points.split(","):
        rho, snr_db = (float(v) for v in point.split(":"))
        rng = np.random.default_rng(seed_value(f"{args.seed}-{rho}-{snr_db:g}"))
        h = draw_channels(rng, args.channels, rho)
        gains_db = np.linspace(0.0, args.spread_db, LAYERS)[[0, 2, 4, 6, 1, 3, 5, 7]]
        h = h * 10.0 ** (gains_db / 20.0)
        power = float(np.sum(10.0 ** (gains_db / 10.0)))
        for squarings in counts:
            start = time.time()
            result = evaluate(h, snr_db, args.omega, args.sweeps, squarings, not args.no_shifts, power)
            print(f"{rho:g} {snr_db:g} {squarings} {result['worst_loss']:.2f} {result['p999_loss']:.2f} "
                  f"{result['worst_report']:.2f} {result['erased']}  ({time.time() - start:.0f} s)", flush=True)
            if args.limit_db is not None and not result["worst_loss"] < args.limit_db:
                missed.append(f"rho {rho:g}, {snr_db:g} dB, {squarings} squarings: {result['worst_loss']:.2f} dB")
    if missed:
        print("loss at or above the limit: " + "; ".join(missed))
        sys.exit(1)
    if args.limit_db is not None:
        print("TEST PASSED")


if __name__ == "__main__":
    main()
