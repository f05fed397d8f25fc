#!/usr/bin/env python3
"""Compares the reference model's SSOR inverse with the NumPy model of dv/gen/ssor_fixed.py, bit for bit."""

import argparse
import ctypes
import math
import struct
import sys
from pathlib import Path

import numpy as np

from smo_job import build_library

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "gen"))

import ssor_fixed  # noqa: E402

PORTS = 32
LAYERS = 8
SEED_NAME = "ssor-cross-check-kuikka"
OMEGAS = (1, 64, 100, 128, 160, 192, 255)
QMS = (2, 4, 6, 8)


class Cint(ctypes.Structure):
    _fields_ = [("re", ctypes.c_int64), ("im", ctypes.c_int64)]


class LdlOut(ctypes.Structure):
    _fields_ = [("layers", ctypes.c_int), ("em", ctypes.c_int * LAYERS), ("erased", ctypes.c_int * LAYERS),
                ("beta", ctypes.c_uint32 * LAYERS), ("sinr", ctypes.c_float * LAYERS),
                ("a", ctypes.c_float * LAYERS), ("gain", ctypes.c_float * LAYERS),
                ("lam", ctypes.c_float * LAYERS), ("m16", (Cint * LAYERS) * LAYERS)]


class Whiten(ctypes.Structure):
    _fields_ = [("kmin", ctypes.c_int), ("wp", ctypes.c_int32 * PORTS)]


def bits(value):
    return struct.unpack("<I", struct.pack("<f", float(value)))[0]


def draw_prb(rng, lib, trial):
    """Whitened 16-bit channel of one PRB as the model forms it, then its Gram entries and exponent."""
    layers = 1 + trial % LAYERS
    correlated = (trial // LAYERS) % 2 == 1
    snr_db = float(rng.uniform(0.0, 30.0))
    h = (rng.standard_normal((PORTS, layers)) + 1j * rng.standard_normal((PORTS, layers))) / math.sqrt(2.0)
    if correlated:
        index = np.arange(PORTS)
        h = np.linalg.cholesky(0.7 ** np.abs(index[:, None] - index[None, :])) @ h
    shape = trial % 5
    if shape == 1 and layers > 1:
        h[:, 1] = h[:, 0]
    elif shape == 2 and layers > 2:
        h[:, 2] = 0.3 * h[:, 0] + 0.954 * h[:, 1]
    elif shape == 3:
        h[:, 0] *= 30.0
    amplitude = 2.0 ** rng.uniform(6.0, 13.0)
    h = h * amplitude
    noise_var = amplitude ** 2 * 10.0 ** (-snr_db / 10.0) * 2.0 ** rng.uniform(-2.0, 2.0, PORTS)
    noise = np.clip(np.round(noise_var), 0, 2 ** 32 - 1).astype(np.int64)
    hq_re = np.clip(np.round(h.real), -32767, 32767).astype(np.int64)
    hq_im = np.clip(np.round(h.imag), -32767, 32767).astype(np.int64)

    flat = np.stack([hq_re.T, hq_im.T], axis=-1).astype(np.int16).ravel()
    eh = lib.smo_tile_exponent(flat.ctypes.data_as(ctypes.POINTER(ctypes.c_int16)), flat.size)
    whiten = Whiten()
    lib.smo_whiten_factors((ctypes.c_uint32 * PORTS)(*[int(v) for v in noise]), ctypes.c_uint32(0xFFFFFFFF),
                           ctypes.byref(whiten))
    wp = np.array(whiten.wp[:], dtype=np.int64)

    def whitened(part):
        v = (part << eh) * wp[:, None]
        return np.clip((v + (1 << 14)) >> 15, -32767, 32767)

    hw = whitened(hq_re) + 1j * whitened(hq_im)
    gram_re = np.zeros((LAYERS, LAYERS), dtype=np.int64)
    gram_im = np.zeros((LAYERS, LAYERS), dtype=np.int64)
    wr, wi = np.real(hw).astype(np.int64), np.imag(hw).astype(np.int64)
    for i in range(layers):
        for j in range(i, layers):
            gram_re[i, j] = int(np.sum(wr[:, i] * wr[:, j] + wi[:, i] * wi[:, j]))
            gram_im[i, j] = int(np.sum(wr[:, i] * wi[:, j] - wi[:, i] * wr[:, j]))
    desc = f"layers {layers} {'rho 0.7' if correlated else 'iid'} {snr_db:.1f} dB shape {shape}"
    return layers, gram_re, gram_im, eh + whiten.kmin, desc, (wr, wi)


def draw_shifts(rng, lib, trial, layers, whitened):
    """Column shifts of one PRB: from its whitened columns by both models' rule, all 15, or drawn 0 to 15."""
    wr, wi = whitened
    kind = trial % 4
    if kind == 0:
        shifts = ssor_fixed.column_shifts(wr, wi, layers)
        samples = np.zeros((PORTS, LAYERS, 2), dtype=np.int16)
        samples[:, :layers, 0] = wr
        samples[:, :layers, 1] = wi
        theirs = (ctypes.c_int * LAYERS)()
        lib.smo_column_shifts(layers, samples.ctypes.data_as(ctypes.c_void_p), theirs)
        return shifts, [] if list(theirs) == shifts.tolist() else [f"column shifts {list(theirs)} against "
                                                                    f"{shifts.tolist()}"]
    shifts = np.full(LAYERS, 15, np.int64) if kind == 1 else rng.integers(0, 16, LAYERS)
    return np.where(np.arange(LAYERS) < layers, shifts, 0), []


def run_c(lib, layers, gram_re, gram_im, exponent, shifts, qm, llr_scale, sweeps, omega):
    gram = ((Cint * LAYERS) * LAYERS)()
    for i in range(LAYERS):
        for j in range(LAYERS):
            gram[i][j].re = int(gram_re[i, j])
            gram[i][j].im = int(gram_im[i, j])
    out = LdlOut()
    lib.smo_ssor_prb(layers, gram, exponent, (ctypes.c_int * LAYERS)(*[int(c) for c in shifts]),
                     (ctypes.c_int * LAYERS)(*qm), llr_scale, sweeps, omega, ctypes.byref(out))
    return out


def differences(c_out, py, layers):
    found = []
    if list(c_out.em) != [int(v) for v in py["em"]]:
        found.append(f"em {list(c_out.em)} against {[int(v) for v in py['em']]}")
    for i in range(layers):
        for j in range(layers):
            c_value = (c_out.m16[i][j].re, c_out.m16[i][j].im)
            py_value = (int(py["m_re"][i, j]), int(py["m_im"][i, j]))
            if c_value != py_value:
                found.append(f"M16[{i}][{j}] {c_value} against {py_value}")
        pairs = [("erased", int(c_out.erased[i]), int(bool(py["erased"][i]))),
                 ("beta", int(c_out.beta[i]), int(py["beta"][i])),
                 ("sinr", bits(c_out.sinr[i]), bits(py["sinr"][i])),
                 ("gain", bits(c_out.gain[i]), bits(py["gain"][i])),
                 ("inv_diag", bits(c_out.a[i]), bits(py["inv_diag"][i]))]
        for name, c_value, py_value in pairs:
            if c_value != py_value:
                found.append(f"layer {i} {name} {c_value:#x} against {py_value:#x}")
    return found


STAGES = ["am", "ahat", "ahat_omega", "sweep_op", "t0", "corr", "p"]


def first_stage_difference(lib, py, layers):
    """The first intermediate matrix where the two models part, as a short text."""
    re, im, e = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
    for stage, name in enumerate(STAGES):
        x = py[name]
        for i in range(layers):
            for j in range(layers):
                lib.smo_ssor_stage(stage, i, j, ctypes.byref(re), ctypes.byref(im), ctypes.byref(e))
                mine = (re.value, im.value, e.value)
                theirs = (int(x.re[0, i, j]), int(x.im[0, i, j]), int(np.broadcast_to(x.e, x.re.shape)[0, i, j]))
                if mine != theirs and not (mine[:2] == (0, 0) and theirs[:2] == (0, 0)):
                    return f"first at {name}[{i}][{j}]: model {mine}, NumPy {theirs}"
    return "no intermediate matrix differs"


# Rounding reaches 3.4e-3 of the largest entry at omega 255 with four sweeps; a wrong sweep equation (row of A
# conjugated, halves swapped, wrong relaxation) moves T by 0.1 or more
SWEEP_TOLERANCE = 2.0 ** -6


def stage_matrix(lib, stage, layers):
    re, im, e = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
    out = np.zeros((layers, layers), dtype=complex)
    for i in range(layers):
        for j in range(layers):
            lib.smo_ssor_stage(stage, i, j, ctypes.byref(re), ctypes.byref(im), ctypes.byref(e))
            out[i, j] = (re.value + 1j * im.value) * 2.0 ** -e.value
    return out


def textbook_sweeps(ah, omega, sweeps):
    """Symmetric SOR in double precision, one unit vector at a time, from the initial guess D^-1 e_k (D = I)."""
    layers = ah.shape[0]
    w = omega / 128.0
    t = np.zeros((layers, layers), dtype=complex)
    for k in range(layers):
        b = np.zeros(layers, dtype=complex)
        b[k] = 1.0
        s = b / np.real(np.diag(ah))
        for _ in range(sweeps):
            for order in (range(layers), range(layers - 1, -1, -1)):
                for i in order:
                    rest = b[i] - ah[i] @ s + ah[i, i] * s[i]
                    s[i] = (1.0 - w) * s[i] + w * rest / np.real(ah[i, i])
        t[:, k] = s
    return t


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/model_ssor")
    parser.add_argument("--prbs", type=int, default=400)
    args = parser.parse_args()

    lib = ctypes.CDLL(build_library(args.build))
    lib.smo_ssor_prb.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p,
                                 ctypes.c_uint16, ctypes.c_int, ctypes.c_int, ctypes.c_void_p]
    lib.smo_column_shifts.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p]
    lib.smo_ssor_error_count.restype = ctypes.c_ulong
    int_ptr = ctypes.POINTER(ctypes.c_int)
    lib.smo_ssor_stage.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, int_ptr, int_ptr, int_ptr]
    rng = np.random.default_rng(sum(SEED_NAME.encode()))
    # The shifts draw from a stream of their own, so the channels, sweeps and omegas stay as they were
    shift_rng = np.random.default_rng(sum(f"{SEED_NAME}-column-shifts".encode()))
    em_low, em_high = 0, 0
    capped = 0
    shifted_prbs = 0
    failures = 0
    erased = 0
    worst_sweep = 0.0
    planted_tried = 0
    planted_caught = 0
    worst = {}
    for trial in range(args.prbs):
        layers, gram_re, gram_im, exponent, desc, whitened = draw_prb(rng, lib, trial)
        shifts, found = draw_shifts(shift_rng, lib, trial, layers, whitened)
        shifted_prbs += int(np.any(shifts))
        sweeps = 1 + (trial // 16) % 4
        omega = OMEGAS[(trial // 3) % len(OMEGAS)] if trial % 4 else int(rng.integers(1, 256))
        qm = [int(rng.choice(QMS)) for _ in range(LAYERS)]
        llr_scale = int(rng.integers(64, 2049))
        if trial % 37 == 5:
            llr_scale = 0
        c_out = run_c(lib, layers, gram_re, gram_im, exponent, shifts, qm, llr_scale, sweeps, omega)
        py = ssor_fixed.ssor_prb(gram_re + 1j * gram_im, exponent, layers, qm, omega, sweeps, llr_scale, shifts)
        found += differences(c_out, py, layers)
        capped += sum(int(c_out.lam[i] == ssor_fixed.f32(ssor_fixed.LAMBDA_MAX[qm[i]])) for i in range(layers))
        em_low = min(em_low, min(c_out.em))
        em_high = max(em_high, max(c_out.em))
        if not all(-128 <= v <= 127 for v in c_out.em):
            found.append(f"em {list(c_out.em)} outside the signed 8-bit field")

        # The sweep operator against textbook sweeps on the model's own Ah, which both fixed-point models could miss
        t_ref = textbook_sweeps(stage_matrix(lib, 1, layers), omega, sweeps)
        if trial < 80 and layers > 1 and omega >= 64:
            planted = textbook_sweeps(stage_matrix(lib, 1, layers).conj(), omega, sweeps)
            planted_tried += 1
            planted_caught += np.max(np.abs(planted - t_ref)) / np.max(np.abs(t_ref)) > SWEEP_TOLERANCE
        sweep_error = np.max(np.abs(stage_matrix(lib, 3, layers) - t_ref)) / np.max(np.abs(t_ref))
        worst_sweep = max(worst_sweep, sweep_error)
        if sweep_error > SWEEP_TOLERANCE:
            found.append(f"sweep operator {sweep_error:.2e} from textbook sweeps")
        erased += sum(int(c_out.erased[i]) for i in range(layers))
        key = (sweeps, omega)
        worst[key] = worst.get(key, 0) + 1
        if found:
            failures += 1
            if failures <= 10:
                kept = ssor_fixed.ssor_batch(gram_re[None], gram_im[None], [exponent], [layers], np.asarray(qm)[None],
                                             omega, sweeps, llr_scale, shifts[None], keep=True)
                print(f"PRB {trial} ({desc}, E {exponent}, shifts {shifts.tolist()}, sweeps {sweeps}, "
                      f"omega {omega}): {len(found)} "
                      f"differences, {first_stage_difference(lib, kept, layers)}; {'; '.join(found[:3])}")
    errors = lib.smo_ssor_error_count()
    print(f"{args.prbs} PRBs, sweeps 1 to 4, omega {sorted(set(o for _, o in worst))[:3]}.. and "
          f"{len(set(o for _, o in worst))} values in all, {erased} layers erased by both models")
    print(f"sweep operator within {worst_sweep:.2e} of textbook double-precision sweeps (limit {SWEEP_TOLERANCE:.2e}); "
          f"textbook sweeps on conj(Ah) are beyond it on {planted_caught} of {planted_tried} PRBs (omega 64 and up)")
    if planted_caught * 2 < planted_tried or not planted_tried:
        print("TEST FAILED: the textbook comparison would not see a conjugated sweep equation")
        return 1
    print(f"column shifts on {shifted_prbs} PRBs (rule on the whitened columns, all 15, or drawn 0 to 15), "
          f"em from {em_low} to {em_high}")
    print(f"SSOR cross-check: {failures} PRBs differ, {errors} model range errors, lambda at its cap on {capped} "
          f"layers")
    if not capped:
        print("TEST FAILED: no layer reached the cap on lambda, so the cross-check does not cover it")
        return 1
    if failures or errors:
        print("TEST FAILED: the reference model and dv/gen/ssor_fixed.py disagree")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
