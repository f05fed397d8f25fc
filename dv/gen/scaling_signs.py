"""LLR signs against double-precision max-log LLRs of the same x and beta, without rounding, saturation or clamps."""

import ctypes
import itertools
import math

import numpy as np
from py3gpp import nrSymbolModulate

import case_image
import effective_sinr

SUBCARRIERS = case_image.SUBCARRIERS
LLR_MAX = 127
X_MAX = (1 << 17) - 1
MODULATION_NAMES = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
ENERGY = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}

_labels = {}


def constellation(qm):
    """Bit labels (b0 first) and the points of TS 38.211 in units of d_Q, so at odd integers on each axis."""
    if qm not in _labels:
        bits = np.array(list(itertools.product((0, 1), repeat=qm)), dtype=np.int64)
        points = np.asarray(nrSymbolModulate(bits.reshape(-1), MODULATION_NAMES[qm]), dtype=complex)
        _labels[qm] = (bits, np.round(points * math.sqrt(ENERGY[qm]), 9))
    return _labels[qm]


def reference_llrs(qm, beta, x):
    """Max-log LLRs of the complex values x (any shape) for points at (t_I + j t_Q) beta / 2, positive for bit 0.

    The metric t^2 beta - 4 t x of the arithmetic specification is 4 / beta times the squared distance less a
    common term, so the LLR is the difference of the two smallest squared distances over 2 beta."""
    bits, points = constellation(qm)
    flat = np.asarray(x, dtype=complex).reshape(-1)
    distance = np.abs(flat[:, None] - points[None, :] * (beta / 2.0)) ** 2
    llr = np.empty((flat.size, qm))
    for b in range(qm):
        one = distance[:, bits[:, b] == 1].min(axis=1)
        zero = distance[:, bits[:, b] == 0].min(axis=1)
        llr[:, b] = (one - zero) / (2.0 * beta)
    return llr.reshape(np.shape(x) + (qm,))


def compare(llrs, reference):
    """Counts of the LLRs whose reference is at least 1 in magnitude, and of those with the opposite sign."""
    confident = np.abs(reference) >= 1.0
    opposite = confident & (np.asarray(llrs) * reference < 0)
    return int(np.sum(confident)), opposite


def model_values(lib, handle, seq, lane, symbols):
    """lambda, the gain (U or g) and the unrounded x of every RE of one layer of one PRB, from the model."""
    lam, gain = ctypes.c_float(), ctypes.c_float()
    if not lib.smo_model_scale(handle, seq, lane, ctypes.byref(lam), ctypes.byref(gain)):
        raise RuntimeError(f"the model has no lambda for PRB #{seq} lane {lane}")
    x = np.zeros((symbols, SUBCARRIERS), dtype=complex)
    x_re, x_im = ctypes.c_double(), ctypes.c_double()
    for s in range(symbols):
        for k in range(SUBCARRIERS):
            if not lib.smo_model_x(handle, seq, s, k, lane, ctypes.byref(x_re), ctypes.byref(x_im)):
                raise RuntimeError(f"the model has no x for PRB #{seq} lane {lane} symbol {s} subcarrier {k}")
            x[s, k] = x_re.value + 1j * x_im.value
    return lam.value, gain.value, x


def check(lib, handle, case, layout, buffers, sinr):
    """Fails on any LLR of a kept layer whose sign is opposite to its reference where the reference is 1 or more."""
    symbols = len(case["data_symbols"])
    position = effective_sinr.ue_prb_index(layout)
    _, erased = effective_sinr.model_layer_values(lib, handle, layout)
    totals = {qm: [0, 0, 0, 0] for qm in MODULATION_NAMES}
    checked_layers = 0
    skipped = 0
    wrong = 0
    first = []
    for seq, (g, _) in enumerate(layout.work_order()):
        for lane, (u, v, _, offset) in enumerate(layout.lanes(layout.groups[g])):
            qm = layout.ues[u][v]
            lam, gain, x = model_values(lib, handle, seq, lane, symbols)
            beta = 2.0 / math.sqrt(ENERGY[qm]) * lam * gain
            if erased[(seq, lane)] or beta <= 0.0:
                skipped += 1
                continue
            checked_layers += 1

            # LLR bytes of this layer, by data symbol, subcarrier and bit
            stride = sum(layout.ues[u])
            n_u = SUBCARRIERS * layout.prb_total[u]
            start = SUBCARRIERS * position[(seq, u)]
            rows = (np.arange(symbols)[:, None] * n_u + start + np.arange(SUBCARRIERS)[None, :]) * stride + offset
            llr = buffers[u][rows[:, :, None] + np.arange(qm)[None, None, :]].astype(np.int64)

            reference = reference_llrs(qm, beta, x)
            confident, opposite = compare(llr, reference)
            count = int(np.sum(opposite))
            counts = totals[qm]
            counts[0] += llr.size
            counts[1] += confident
            counts[2] += count
            counts[3] += int(np.sum(np.abs(x.real) > X_MAX) + np.sum(np.abs(x.imag) > X_MAX))
            wrong += count
            if count and len(first) < 10:
                s, k, b = np.argwhere(opposite)[0]
                first.append(f"PRB #{seq} lane {lane} ({MODULATION_NAMES[qm]}, SINR {sinr[(seq, lane)]:.4g}, "
                             f"lambda {lam:.7g}, beta {beta:.6g}): {count} LLRs, first symbol {s} subcarrier {k} "
                             f"bit {b}, x {x[s, k].real:.6g}{x[s, k].imag:+.6g}j, LLR {llr[s, k, b]}, "
                             f"reference {reference[s, k, b]:.4g}")
    for line in first:
        print(f"  opposite sign: {line}")
    print("  modulation   LLRs  reference >= 1  opposite sign  x parts beyond 18 bits")
    for qm, (count, confident, opposite, saturated) in totals.items():
        if count:
            print(f"  {MODULATION_NAMES[qm]:>10} {count:6d} {confident:15d} {opposite:14d} {saturated:23d}")
    enough = checked_layers and sum(c[1] for c in totals.values())
    verdict = "PASS" if wrong == 0 and enough else "FAIL"
    print(f"LLR signs at the scaling limits {verdict}: {checked_layers} layers checked, {skipped} erased or with "
          f"beta 0 left out, {wrong} LLRs with the sign opposite to the double-precision max-log LLR")
    return verdict == "PASS"
