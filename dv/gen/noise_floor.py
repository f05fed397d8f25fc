#!/usr/bin/env python3
"""Whitening factors with the median noise floor, and the SINR a dead port costs for a given floor."""

import argparse
import ctypes
import math
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ssor_fixed  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
MODEL_DIR = ROOT / "dv" / "model"
MODEL_SOURCES = ["smo_mem.c", "smo_arith.c", "smo_model.c", "smo_ssor_model.c", "smo_tp_model.c"]
PORTS = 32
LAYERS = 8
INT16_MAX = 32767
FLOOR_STEPS = 3
SEED_NAME = "noise-floor-rowan"


def seed_value(name):
    return int.from_bytes(name.encode(), "little") % (1 << 63)


# Whitening factors

def whitening(noise, port_mask=0xFFFFFFFF, floor_steps=FLOOR_STEPS):
    """wp of every port and kmin, with ports more than floor_steps powers of four below the lower median floored."""
    enabled = np.array([(port_mask >> p) & 1 for p in range(PORTS)], bool)
    v = np.minimum(np.maximum(np.asarray(noise, np.int64), 1), 0xFFFFFF00)
    x = v.astype(np.float32)
    k = ssor_fixed.exponent_of(x) // 2
    f = ssor_fixed.scale2(x, -2 * k)
    if not np.any(enabled):
        return np.zeros(PORTS, np.int64), 0
    kref = int(np.sort(k[enabled])[(int(np.sum(enabled)) + 1) // 2 - 1])
    kfloor = max(0, kref - floor_steps)
    floored = k < kfloor
    k = np.where(floored, kfloor, k)
    f = np.where(floored, np.float32(1.0), f).astype(np.float32)
    kmin = int(np.min(k[enabled]))
    r = ssor_fixed.rsqrt_base(f).astype(np.float64)
    wp = np.minimum(INT16_MAX, np.floor(np.ldexp(r, 15 - (k - kmin)) + 0.5)).astype(np.int64)
    return np.where(enabled, wp, 0), kmin


def floored_variance(noise, port_mask=0xFFFFFFFF, floor_steps=FLOOR_STEPS):
    """The variances the block whitens with, in double precision: at least 1, and at least the floor."""
    enabled = np.array([(port_mask >> p) & 1 for p in range(PORTS)], bool)
    v = np.minimum(np.maximum(np.asarray(noise, np.int64), 1), 0xFFFFFF00)
    k = ssor_fixed.exponent_of(v.astype(np.float32)) // 2
    if not np.any(enabled):
        return v.astype(np.float64)
    kref = int(np.sort(k[enabled])[(int(np.sum(enabled)) + 1) // 2 - 1])
    kfloor = max(0, kref - floor_steps)
    return np.where(k < kfloor, 4.0 ** kfloor, v.astype(np.float64))


# The reference model's PRB functions

class Cint(ctypes.Structure):
    _fields_ = [("re", ctypes.c_int64), ("im", ctypes.c_int64)]


class LdlOut(ctypes.Structure):
    _fields_ = [("layers", ctypes.c_int), ("em", ctypes.c_int * LAYERS), ("erased", ctypes.c_int * LAYERS),
                ("beta", ctypes.c_uint32 * LAYERS), ("sinr", ctypes.c_float * LAYERS),
                ("a", ctypes.c_float * LAYERS), ("gain", ctypes.c_float * LAYERS),
                ("lam", ctypes.c_float * LAYERS), ("m16", (Cint * LAYERS) * LAYERS)]


class Whiten(ctypes.Structure):
    _fields_ = [("kmin", ctypes.c_int), ("wp", ctypes.c_int32 * PORTS)]


class Weights(ctypes.Structure):
    _fields_ = [("layers", ctypes.c_int), ("eh", ctypes.c_int), ("sw", ctypes.c_int * LAYERS),
                ("wc", (Cint * PORTS) * LAYERS)]


def load_model(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libsmo_model.so"
    sources = [str(MODEL_DIR / name) for name in MODEL_SOURCES]
    subprocess.run(["gcc", "-std=c99", "-O2", "-ffp-contract=off", "-fPIC", "-shared", "-o", str(library), *sources,
                    "-lm"], check=True)
    return ctypes.CDLL(str(library))


def model_whitening(lib, noise, port_mask=0xFFFFFFFF):
    out = Whiten()
    lib.smo_whiten_factors((ctypes.c_uint32 * PORTS)(*[int(v) for v in noise]), ctypes.c_uint32(port_mask),
                           ctypes.byref(out))
    return np.array(out.wp[:], np.int64), out.kmin


def tile_exponent(re, im):
    high = max(int(re.max()), int(im.max()))
    low = min(int(re.min()), int(im.min()))
    for n in range(15, 0, -1):
        if high * (1 << n) <= INT16_MAX and low * (1 << n) >= -32768:
            return n
    return 0


def block_weights(lib, hq, wp, kmin, mode, qm=8, llr_scale=512):
    """Column weights Wc of one PRB as the block forms them, from the quantized channel (ports x layers)."""
    layers = hq.shape[1]
    re = np.real(hq).astype(np.int64)
    im = np.imag(hq).astype(np.int64)
    eh = tile_exponent(re, im)
    hw_re = ssor_fixed.sat16(ssor_fixed.shift_round((re << eh) * wp[:, None], 15))
    hw_im = ssor_fixed.sat16(ssor_fixed.shift_round((im << eh) * wp[:, None], 15))
    gram = ((Cint * LAYERS) * LAYERS)()
    g_re = hw_re.T @ hw_re + hw_im.T @ hw_im
    g_im = hw_re.T @ hw_im - hw_im.T @ hw_re
    for i in range(layers):
        for j in range(i, layers):
            gram[i][j].re = int(g_re[i, j])
            gram[i][j].im = int(g_im[i, j])
    hw = (((ctypes.c_int16 * 2) * LAYERS) * PORTS)()
    for p in range(PORTS):
        for j in range(layers):
            hw[p][j][0] = int(hw_re[p, j])
            hw[p][j][1] = int(hw_im[p, j])
    col_shift = (ctypes.c_int * LAYERS)()
    lib.smo_column_shifts(layers, hw, col_shift)
    qms = (ctypes.c_int * LAYERS)(*([qm] * LAYERS))
    ldl = LdlOut()
    if mode == "exact":
        lib.smo_ldl_prb(layers, gram, eh + kmin, col_shift, qms, ctypes.c_uint16(llr_scale), ctypes.byref(ldl))
    else:
        lib.smo_ssor_prb(layers, gram, eh + kmin, col_shift, qms, ctypes.c_uint16(llr_scale), 2, 128,
                         ctypes.byref(ldl))
    whiten = Whiten()
    whiten.kmin = kmin
    for p in range(PORTS):
        whiten.wp[p] = int(wp[p])
    weights = Weights()
    lib.smo_weights_prb(ctypes.byref(ldl), ctypes.byref(whiten), hw, col_shift, ctypes.byref(weights))
    wc = np.array([[complex(weights.wc[i][p].re, weights.wc[i][p].im) for p in range(PORTS)]
                   for i in range(layers)])
    return wc, np.array(ldl.erased[:layers], bool), np.array(ldl.sinr[:layers], float)


def delivered_sinr(wc, hq, variance):
    response = wc @ hq
    signal = np.abs(np.diag(response)) ** 2
    interference = np.sum(np.abs(response) ** 2, axis=1) - signal
    noise = np.sum(np.abs(wc) ** 2 * variance[None, :], axis=1)
    return signal / np.maximum(interference + noise, 1e-300)


def mmse_sinr(hq, variance):
    hw = hq / np.sqrt(variance)[:, None]
    inverse = np.linalg.inv(hw.conj().T @ hw + np.eye(hq.shape[1]))
    a = np.real(np.diag(inverse))
    return (1.0 - a) / a


# Measurement

def draw(rng, count, rho, snr_db, dead_ports):
    """Quantized channels (count x ports x layers) and the noise table, scaled as dv/gen/case_image.py scales."""
    h = (rng.standard_normal((count, PORTS, LAYERS)) + 1j * rng.standard_normal((count, PORTS, LAYERS))) / math.sqrt(2)
    if rho:
        index = np.arange(PORTS)
        h = np.linalg.cholesky(rho ** np.abs(index[:, None] - index[None, :])) @ h
    h[:, dead_ports, :] = 0.0
    variance = np.full(PORTS, 10.0 ** (-snr_db / 10.0))
    power = np.mean(np.sum(np.abs(h) ** 2, axis=2), axis=0) + variance
    scale = 0.25 * INT16_MAX / math.sqrt(power.max())
    hq = np.clip(np.round(h.real * scale), -INT16_MAX, INT16_MAX) + \
        1j * np.clip(np.round(h.imag * scale), -INT16_MAX, INT16_MAX)
    table = np.round(variance * scale ** 2).astype(np.int64)
    table[dead_ports] = 0
    return hq, table


def measure(lib, rho, snr_db, mode, floor_steps, count, seed):
    rng = np.random.default_rng(seed_value(f"{seed}-{rho:g}-{snr_db:g}"))
    hq, table = draw(rng, count, rho, snr_db, [0])
    wp, kmin = whitening(table, floor_steps=floor_steps)
    variance = np.maximum(table, 1).astype(float)
    losses = []
    for prb in range(count):
        wc, erased, _ = block_weights(lib, hq[prb], wp, kmin, mode)
        loss = 10 * np.log10(mmse_sinr(hq[prb], variance) / delivered_sinr(wc, hq[prb], variance))
        losses.append(np.where(erased, np.inf, loss))
    losses = np.array(losses)
    return float(np.max(losses)), float(np.mean(losses)), kmin


def check_against_model(lib, trials, seed):
    """NumPy whitening against the reference model's, bit for bit, on random noise tables with dead ports."""
    rng = np.random.default_rng(seed_value(seed))
    differences = 0
    for trial in range(trials):
        noise = np.minimum(2.0 ** rng.uniform(0, 32, PORTS), 2 ** 32 - 1).astype(np.int64)
        if trial % 2:
            noise = np.round(2.0 ** rng.uniform(8, 20) * 2.0 ** rng.uniform(-3, 3, PORTS)).astype(np.int64)
        noise[rng.integers(0, PORTS, 1 + trial % 3)] = 0
        mask = int(rng.integers(0, 2 ** 32)) if trial % 3 == 0 else 0xFFFFFFFF
        mine = whitening(noise, mask)
        theirs = model_whitening(lib, noise, mask)
        if mine[1] != theirs[1] or not np.array_equal(mine[0], theirs[0]):
            differences += 1
            if differences <= 5:
                print(f"trial {trial}: kmin {mine[1]} against {theirs[1]}, wp {mine[0].tolist()} against "
                      f"{theirs[0].tolist()}")
    print(f"whitening of {trials} noise tables: {differences} differ from the reference model")
    return differences == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check-model", type=int, metavar="TABLES", help="compare the whitening with the model's")
    parser.add_argument("--prbs", type=int, default=200, help="PRBs a point")
    parser.add_argument("--steps", default="3,4,5", help="floor offsets below the median, in powers of four")
    parser.add_argument("--snr", default="0,10,20,30")
    parser.add_argument("--modes", default="exact,ssor")
    parser.add_argument("--seed", default=SEED_NAME)
    parser.add_argument("--limit-db", type=float, help="exit 1 when the worst loss at FLOOR_STEPS reaches this")
    args = parser.parse_args()
    lib = load_model(ROOT / "build" / "gen" / ("noise_floor_check" if args.check_model else "noise_floor"))
    if args.check_model:
        ok = check_against_model(lib, args.check_model, args.seed)
        print("TEST PASSED" if ok else "TEST FAILED")
        return 0 if ok else 1
    missed = []
    print(f"# dead port 0 beside 31 ports, 8 layers, {args.prbs} PRBs a point, seed {args.seed}")
    print("# mode channel snr_db floor_steps kmin worst_loss_db mean_loss_db")
    for mode in args.modes.split(","):
        for rho in (0.0, 0.7):
            for snr_db in (float(v) for v in args.snr.split(",")):
                for steps in (int(v) for v in args.steps.split(",")):
                    worst, mean, kmin = measure(lib, rho, snr_db, mode, steps, args.prbs, args.seed)
                    channel = "rho0.7" if rho else "iid"
                    print(f"{mode} {channel} {snr_db:g} {steps} {kmin} {worst:.3f} {mean:.3f}", flush=True)
                    if args.limit_db is not None and steps == FLOOR_STEPS and not worst <= args.limit_db:
                        missed.append(f"{mode} {channel} {snr_db:g} dB: {worst:.3f} dB")
    if missed:
        print("loss above the limit: " + "; ".join(missed))
        print("TEST FAILED")
        return 1
    if args.limit_db is not None:
        print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
