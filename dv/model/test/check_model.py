#!/usr/bin/env python3
"""Checks of the reference model against independent double-precision computations."""

import argparse
import ctypes
import itertools
import math
import os
import sys
import time
from fractions import Fraction

import numpy as np

from smo_job import Job, Model, build_library, qam_map, quantize

QMS = (2, 4, 6, 8)


def brute_force_llr(qm, beta, x_re, x_im):
    """Max-log LLRs in double over the full 38.211 constellation, points at (t_I + j t_Q) * beta / 2."""
    bits = np.array(list(itertools.product((0, 1), repeat=qm)))[:, ::-1]
    points = qam_map(bits, qm) * {2: math.sqrt(2), 4: math.sqrt(10), 6: math.sqrt(42), 8: math.sqrt(170)}[qm]
    points = points * beta / 2.0
    distance = np.abs((x_re + 1j * x_im) - points) ** 2
    llr = []
    for b in range(qm):
        d1 = distance[bits[:, b] == 1].min()
        d0 = distance[bits[:, b] == 0].min()
        # M(t) is (4 / beta) times the squared distance less a common term, and the LLR is a difference over 8
        value = (d1 - d0) / (2.0 * beta)
        llr.append(int(max(-127, min(127, round(value)))))
    return llr


def check_llr_unit(model, rng, log):
    failures = 0
    cases = 0
    for qm in QMS:
        half = 1 << (qm // 2 - 1)
        for _ in range(1500):
            beta = int(rng.choice([1, 2, 3, 7, 16, 100, 255, 1000, 4000, int(rng.integers(1, 262144))]))
            span = 2 * half * beta + 2 * beta
            x_re = int(np.clip(rng.integers(-span, span + 1), -131071, 131071))
            x_im = int(np.clip(rng.integers(-span, span + 1), -131071, 131071))
            got_re = model.llr_axis(qm, beta, x_re)
            got_im = model.llr_axis(qm, beta, x_im)
            got = [None] * qm
            got[0::2] = got_re
            got[1::2] = got_im
            want = brute_force_llr(qm, beta, x_re, x_im)
            cases += 1
            if got != want:
                failures += 1
                if failures <= 5:
                    log("llr mismatch qm=%d beta=%d x=(%d,%d): model %s brute force %s" % (qm, beta, x_re, x_im, got,
                                                                                          want))
        # an erased layer has x = 0 and beta = 0, and every LLR is then 0
        if model.llr_axis(qm, 0, 0) != [0] * (qm // 2):
            failures += 1
            log("llr of an erased layer qm=%d is %s" % (qm, model.llr_axis(qm, 0, 0)))
    log("llr unit check: %d cases, %d mismatches" % (cases, failures))
    return failures == 0


def check_evm_unit(model, rng, log):
    failures = 0
    for qm in QMS:
        levels = np.arange(-(1 << (qm // 2)) + 1, 1 << (qm // 2), 2)
        for _ in range(2000):
            beta = int(rng.integers(1, 5000))
            x = int(rng.integers(-20 * beta, 20 * beta))
            err = np.abs(2 * x - levels * beta)
            nearest = levels[err == err.min()]
            t_hat = nearest[np.argmin(np.abs(nearest))]
            want = min(63, (32 * abs(2 * x - int(t_hat) * beta)) // beta)
            got = model.evm_axis(qm, beta, x)
            if got != want:
                failures += 1
                if failures <= 5:
                    log("evm mismatch qm=%d beta=%d x=%d: model %d want %d" % (qm, beta, x, got, want))
    log("evm unit check: %d mismatches" % failures)
    return failures == 0


def reference_sinr(h, variance, port_mask):
    ports = [p for p in range(32) if (port_mask >> p) & 1]
    v = np.maximum(np.asarray(variance, dtype=np.float64), 1.0)[ports]
    hw = h[ports, :] / np.sqrt(v)[:, None]
    a = hw.conj().T @ hw + np.eye(h.shape[1])
    diag = np.real(np.diag(np.linalg.inv(a)))
    return (1.0 - diag) / diag


def random_channel(rng, layers, amplitude, correlation=0.0):
    h = (rng.standard_normal((32, layers)) + 1j * rng.standard_normal((32, layers))) * amplitude / math.sqrt(2)
    if correlation and layers > 1:
        common = (rng.standard_normal((32, 1)) + 1j * rng.standard_normal((32, 1))) * amplitude / math.sqrt(2)
        h = math.sqrt(1 - correlation) * h + math.sqrt(correlation) * common
    return quantize(h)


def check_sinr(model, rng, log):
    compared = 0
    worst = 0.0
    failures = 0
    for layers in (1, 2, 4, 8):
        for port_snr_db in range(-15, 20, 3):
            for trial in range(3):
                ues = [(1, [4])] * layers
                job = Job(ues, [(10, 4, list(range(layers)))], symbol_mask=0x0001)
                job.write_tables(model)
                amplitude = float(rng.choice([300.0, 3000.0, 12000.0]))
                spread = rng.uniform(-3.0, 3.0, 32)
                variance = np.round(amplitude ** 2 * 10 ** (-(port_snr_db + spread) / 10.0))
                variance = np.clip(variance, 0, 2 ** 32 - 1)
                job.write_noise(model, variance)
                channels = [random_channel(rng, layers, amplitude, 0.5 if trial == 2 else 0.0) for _ in range(4)]
                for k, h in enumerate(channels):
                    job.write_channel(model, 10 + k, h)
                handle = model.job()
                status = model.cpl(handle)
                if status[0] != 0:
                    log("sinr job: status %s" % (status,))
                    failures += 1
                    continue
                for k, h in enumerate(channels):
                    want = reference_sinr(h, variance, job.port_mask)
                    for j in range(layers):
                        sinr, erased = model.stat(handle, k, j)
                        want_db = 10 * math.log10(want[j]) if want[j] > 0 else -99.0
                        if not 0.0 <= want_db <= 30.0:
                            continue
                        compared += 1
                        got_db = 10 * math.log10(sinr) if sinr > 0 else -99.0
                        delta = abs(got_db - want_db)
                        worst = max(worst, delta)
                        if erased or delta > 0.25:
                            failures += 1
                            if failures <= 5:
                                log("sinr layers=%d snr=%d prb=%d layer=%d: model %.3f dB erased=%d, double %.3f dB" %
                                    (layers, port_snr_db, k, j, got_db, erased, want_db))
                model.retire(handle)
    log("sinr check: %d layers from 0 to 30 dB compared, worst difference %.4f dB, %d failures" %
        (compared, worst, failures))
    return failures == 0 and compared >= 200


def transmit(model, rng, job, amplitude, port_snr_db, correlation=0.0):
    """Writes a random channel, noise and IQ for the job; returns the transmitted bits per UE."""
    variance = np.full(32, round(amplitude ** 2 * 10 ** (-port_snr_db / 10.0)))
    job.write_noise(model, variance)
    bits = {}
    for first, count, members in job.groups:
        layers = job.group_layers(members)
        for prb in range(first, first + count):
            h = random_channel(rng, layers, amplitude, correlation)
            job.write_channel(model, prb, h)
            for sym in job.symbols:
                s = np.zeros((12, layers), dtype=np.complex128)
                column = 0
                for u in members:
                    n_layers, qms = job.ues[u]
                    for v in range(n_layers):
                        b = rng.integers(0, 2, (12, qms[v]))
                        bits[(u, prb, sym, v)] = b
                        s[:, column] = qam_map(b, qms[v])
                        column += 1
                noise = (rng.standard_normal((12, 32)) + 1j * rng.standard_normal((12, 32))) * math.sqrt(
                    variance[0] / 2)
                y = quantize(s @ h.T + noise)
                job.write_iq(model, prb, sym, y)
    return bits


def check_llr_signs(model, rng, log):
    failures = 0
    checked = 0
    for qm in QMS:
        ues = [(2, [qm, qm]), (1, [qm]), (3, [qm, 2, qm])]
        groups = [(3, 2, [0, 1]), (7, 1, [2]), (9, 2, [1, 2, 0])]
        job = Job(ues, groups, symbol_mask=0x0412)
        job.write_tables(model)
        bits = transmit(model, rng, job, 2000.0, 30.0)
        handle = model.job()
        status, detail, llr_bytes, report_count = model.cpl(handle)
        want_bytes = sum(12 * job.prb_total[u] * len(job.symbols) * job.ue_bytes(u) for u in range(len(ues)))
        if (status, llr_bytes, report_count) != (0, want_bytes, 6):
            log("sign job qm=%d: completion %s, want llr_bytes %d" % (qm, (status, detail, llr_bytes, report_count),
                                                                      want_bytes))
            failures += 1
        for u in range(len(ues)):
            n_bytes = 12 * job.prb_total[u] * len(job.symbols) * job.ue_bytes(u)
            llr = model.expect(job.llr_base(u), n_bytes).astype(np.uint8).view(np.int8)
            if model.has_expect(job.llr_base(u) + n_bytes) or model.has_expect(job.llr_base(u) - 1):
                log("model expects bytes outside UE %d's buffer" % u)
                failures += 1
            ue_prbs = sorted(p for first, count, members in groups if u in members for p in range(first, first + count))
            for (bu, prb, sym, v), b in bits.items():
                if bu != u:
                    continue
                l = job.symbols.index(sym)
                k0 = 12 * ue_prbs.index(prb)
                offset = sum(ues[u][1][:v])
                for k in range(12):
                    start = (l * 12 * job.prb_total[u] + k0 + k) * job.ue_bytes(u) + offset
                    got = llr[start: start + ues[u][1][v]]
                    decided = (got <= 0).astype(int)
                    checked += len(got)
                    wrong = int(np.sum(decided != b[k]))
                    if wrong:
                        failures += wrong
                        if failures <= 5:
                            log("sign qm=%d ue=%d prb=%d sym=%d layer=%d re=%d: llr %s bits %s" %
                                (qm, u, prb, sym, v, k, list(got), list(b[k])))
        report = model.expect(0x5000, 16 * 6).astype(np.uint8)
        records = np.frombuffer(report.tobytes(), dtype=[("sinr", "<f4"), ("mse", "<f4"), ("re", "<u4"),
                                                          ("prb", "<u4")])
        for r, rec in enumerate(records):
            if rec["prb"] == 0 or not 0 <= rec["mse"] < 0.05 or rec["sinr"] < 100:
                log("report %d of qm=%d job implausible: %s" % (r, qm, rec))
                failures += 1
        model.retire(handle)
    log("llr sign check: %d LLRs against transmitted bits at 30 dB port SNR, %d wrong" % (checked, failures))
    return failures == 0 and checked > 10000


def check_validation(model, log):
    failures = 0
    base_ues = [(2, [4, 4]), (1, [2])]
    base_groups = [(0, 2, [0, 1]), (5, 1, [0])]
    cases = [
        ("no error", {}, 0, 0),
        ("n_groups 0", {"n_groups": 0}, 1, 1),
        ("n_groups 65", {"n_groups": 65}, 1, 1),
        ("n_ues 0", {"n_ues": 0}, 1, 2),
        ("n_ues 33", {"n_ues": 33}, 1, 2),
        ("no data symbol", {"symbol_mask": 0xC000}, 1, 16),
        ("job type 2", {"mode": 2}, 1, 17),
        ("job type 3", {"mode": 3}, 1, 17),
        ("ssor omega 0", {"mode": 0x14, "omega": 0}, 1, 14),
        ("ssor sweeps 0", {"mode": 0x04, "omega": 100}, 1, 15),
        ("ssor sweeps 5", {"mode": 0x54, "omega": 100}, 1, 15),
        ("ssor job", {"mode": 0x24, "omega": 100}, 0, 0),
        ("ssor job with ignored mode bits", {"mode": 0xCC, "omega": 255}, 0, 0),
        ("precode job with the SSOR bit", {"mode": 0x25, "omega": 100}, 5, 1),
        ("precode job", {"mode": 0x01}, 5, 1),
        ("precode job, precoder build", {"mode": 0x01, "precoder": 1}, 5, 1),
        ("precode job without groups", {"mode": 0x01, "n_groups": 0}, 1, 1),
        ("precode job without symbols", {"mode": 0x01, "symbol_mask": 0x8000}, 1, 16),
        ("ue layers 0", {"ues": [(0, []), (1, [2])]}, 1, 10),
        ("ue layers 9", {"ues": [(9, [2] * 8), (1, [2])]}, 1, 10),
        ("bad modulation", {"ues": [(2, [4, 5]), (1, [2])]}, 1, 11),
        ("more than 64 layers", {"ues": [(8, [2] * 8)] * 9, "groups": [(0, 1, [0])]}, 1, 13),
        ("group prb_count 0", {"groups": [(0, 0, [0, 1]), (5, 1, [0])]}, 1, 3),
        ("group without UE", {"groups": [(0, 2, [0, 1]), (5, 1, [])]}, 1, 4),
        ("groups overlap", {"groups": [(0, 2, [0, 1]), (1, 1, [0])]}, 1, 5),
        ("groups descend", {"groups": [(5, 1, [0]), (0, 2, [0, 1])]}, 1, 5),
        ("prb beyond 272", {"groups": [(0, 2, [0, 1]), (272, 2, [0])]}, 1, 6),
        ("ue index 2", {"groups": [(0, 2, [0, 1]), (5, 1, [2])]}, 1, 7),
        ("ue twice", {"groups": [(0, 2, [0, 1]), (5, 1, [0, 0])]}, 1, 8),
        ("group of 9 layers", {"ues": [(8, [2] * 8), (1, [2])], "groups": [(0, 2, [0, 1])]}, 1, 9),
        ("prb_total wrong", {"prb_total": [3, 3]}, 1, 12),
    ]
    for name, change, want_status, want_detail in cases:
        ues = change.get("ues", base_ues)
        groups = change.get("groups", base_groups)
        job = Job(ues, groups, symbol_mask=change.get("symbol_mask", 0x0FFC), mode=change.get("mode", 0),
                  omega=change.get("omega", 0))
        job.write_tables(model, n_groups=change.get("n_groups"), n_ues=change.get("n_ues"),
                         prb_total=change.get("prb_total"))
        job.write_noise(model, [100] * 32)
        handle = model.job(precoder_build=change.get("precoder", 0))
        status, detail, llr_bytes, report_count = model.cpl(handle)
        ok = model.lib.smo_model_detail_ok(handle, want_detail)
        if status != want_status or not ok or (status and (llr_bytes or report_count or model.lib.smo_model_job_bytes(
                handle))):
            failures += 1
            log("validation %s: got status %d detail %d, want %d %d" % (name, status, detail, want_status,
                                                                        want_detail))
        model.retire(handle)
    log("validation check: %d cases, %d failures" % (len(cases), failures))
    return failures == 0


def float32_nearest(numerator, denominator_squared=None, denominator=None):
    """Nearest binary32 in [0.5, 1) to numerator/denominator or to sqrt(numerator/denominator_squared), exactly."""
    if denominator is not None:
        scaled = Fraction(numerator * 2 ** 24, denominator)
        mant = math.floor(scaled + Fraction(1, 2))
    else:
        target = Fraction(numerator * 2 ** 48, denominator_squared)
        mant = math.isqrt(math.floor(target))
        while (mant + Fraction(1, 2)) ** 2 < target:
            mant += 1
    return np.float32(mant / 2 ** 24)


def check_tables(model, rng, log):
    failures = 0
    model.lib.smo_table_entry.restype = ctypes.c_float
    model.lib.smo_recip.restype = ctypes.c_float
    model.lib.smo_recip.argtypes = [ctypes.c_float]
    model.lib.smo_rsqrt.restype = ctypes.c_float
    model.lib.smo_rsqrt.argtypes = [ctypes.c_float]
    for i in range(256):
        want_recip = float32_nearest(512, denominator=513 + 2 * i)
        if i < 128:
            want_rsqrt = float32_nearest(256, denominator_squared=257 + 2 * i)
        else:
            want_rsqrt = float32_nearest(128, denominator_squared=257 + 2 * (i - 128))
        if model.lib.smo_table_entry(0, i) != want_recip or model.lib.smo_table_entry(1, i) != want_rsqrt:
            failures += 1
            log("table entry %d differs from the exact seed" % i)
    worst_recip = 0.0
    worst_rsqrt = 0.0
    for x in np.concatenate([rng.uniform(1.0, 2.0, 3000), 2.0 ** rng.uniform(-20, 40, 3000)]):
        x = float(np.float32(x))
        y = model.lib.smo_recip(x)
        # the Newton step lands low; the last rounding may add up to one unit above the exact value
        error = (y - 1.0 / x) * x
        worst_recip = max(worst_recip, abs(error))
        if error > 2.0 ** -22 or abs(error) > 2.0 ** -17:
            failures += 1
            log("recip(%r) = %r, relative error %.3g" % (x, y, error))
    for f in rng.uniform(1.0, 4.0, 3000):
        f = float(np.float32(f))
        y = model.lib.smo_rsqrt(f)
        error = y * math.sqrt(f) - 1.0
        worst_rsqrt = max(worst_rsqrt, abs(error))
        if abs(error) > 2.0 ** -16:
            failures += 1
            log("rsqrt(%r) = %r, relative error %.3g" % (f, y, error))
    log("tables and Newton steps: worst relative error recip %.3g, rsqrt %.3g, %d failures" %
        (worst_recip, worst_rsqrt, failures))
    return failures == 0


class WhitenStruct(ctypes.Structure):
    _fields_ = [("kmin", ctypes.c_int), ("wp", ctypes.c_int32 * 32)]


def check_whitening(model, rng, log):
    failures = 0
    for trial in range(300):
        noise = [int(v) for v in np.minimum(2.0 ** rng.uniform(0, 32, 32), 2 ** 32 - 1)]
        noise[int(rng.integers(0, 32))] = 0
        mask = int(rng.integers(0, 2 ** 32)) if trial % 3 else 0xFFFFFFFF
        out = WhitenStruct()
        model.lib.smo_whiten_factors((ctypes.c_uint32 * 32)(*noise), ctypes.c_uint32(mask), ctypes.byref(out))
        enabled = [p for p in range(32) if (mask >> p) & 1]
        if not enabled:
            continue
        v = {p: min(max(noise[p], 1), 0xFFFFFF00) for p in enabled}
        k = {p: (int(np.frexp(np.float32(v[p]))[1]) - 1) // 2 for p in enabled}
        # floor at three powers of four below the lower median of k
        kref = sorted(k.values())[(len(enabled) + 1) // 2 - 1]
        kfloor = max(0, kref - 3)
        for p in enabled:
            if k[p] < kfloor:
                v[p] = 4 ** kfloor
        kmin = min(max(k[p], kfloor) for p in enabled)
        for p in range(32):
            if p not in v:
                want = 0
            else:
                want = min(32767.0, 2.0 ** (15 + kmin) / math.sqrt(v[p]))
            # the factor is within one LSB of the exact one, plus the 2^-17 relative error of the Newton step
            if abs(out.wp[p] - want) > 1.0 + want * 2.0 ** -16:
                failures += 1
                if failures <= 5:
                    log("whitening port %d var %d: wp %d, exact %.3f" % (p, noise[p], out.wp[p], want))
        if out.kmin != kmin:
            failures += 1
            log("whitening kmin %d, want %d" % (out.kmin, kmin))
    log("whitening check: %d failures" % failures)
    return failures == 0


def check_identical_columns(model, rng, log):
    """Two UEs on identical channels: the pivot test must erase both layers, so their LLRs are zero."""
    ues = [(1, [2]), (1, [2])]
    job = Job(ues, [(0, 1, [0, 1])], symbol_mask=0x0001)
    job.write_tables(model)
    job.write_noise(model, [1] * 32)
    column = quantize((rng.standard_normal(32) + 1j * rng.standard_normal(32)) * 4000)
    job.write_channel(model, 0, np.stack([column, column], axis=1))
    s = qam_map(rng.integers(0, 2, (12, 2, 2)), 2)
    job.write_iq(model, 0, 0, quantize(s @ np.stack([column, column], axis=1).T))
    handle = model.job()
    stats = [model.stat(handle, 0, j) for j in range(2)]
    llr = model.expect(job.llr_base(0), 24)
    model.retire(handle)
    ok = all(erased for _, erased in stats) and not llr.any()
    log("identical columns: stats %s, LLRs all zero %s" % (stats, not llr.any()))
    return ok


def double_evm(h, variance, y, column, qm):
    """Quantized EVM samples of one layer from the unbiased MMSE estimate in double."""
    v = np.maximum(np.asarray(variance, dtype=np.float64), 1.0)
    hw = h / np.sqrt(v)[:, None]
    a_inv = np.linalg.inv(hw.conj().T @ hw + np.eye(h.shape[1]))
    w = a_inv @ hw.conj().T / np.sqrt(v)[None, :]
    gain = 1.0 - np.real(a_inv[column, column])
    d_q = 1.0 / math.sqrt({2: 2, 4: 10, 6: 42, 8: 170}[qm])
    estimate = (y @ w[column]) / gain / d_q
    top = (1 << (qm // 2)) - 1
    samples = []
    for z in estimate:
        q = []
        for part in (z.real, z.imag):
            level = min(top, max(-top, 2 * math.floor(part / 2) + 1))
            q.append(min(63, math.floor(32 * abs(part - level))))
        samples.append(q[0] ** 2 + q[1] ** 2)
    return samples


def check_reports(model, rng, log):
    """Report records against the double-precision SINR of each PRB and EVM samples computed in double."""
    failures = 0
    ues = [(2, [4, 4]), (1, [2]), (1, [6]), (1, [8])]
    groups = [(0, 3, [0, 1]), (4, 2, [2, 1]), (8, 2, [3])]
    # 16 LSBs per nat keeps beta of the 256-QAM layer near 70, so its integer rounding does not bias the EVM
    job = Job(ues, groups, symbol_mask=0x0FF0, llr_scale=16 * 256)
    job.write_tables(model)
    amplitude = 2000.0
    variance = np.full(32, round(amplitude ** 2 * 10 ** (-0.5)))
    job.write_noise(model, variance)
    channels = {}
    received = {}
    for first, count, members in groups:
        layers = job.group_layers(members)
        for prb in range(first, first + count):
            h = random_channel(rng, layers, amplitude)
            channels[prb] = h
            job.write_channel(model, prb, h)
            for sym in job.symbols:
                s = np.zeros((12, layers), dtype=np.complex128)
                column = 0
                for u in members:
                    for v in range(ues[u][0]):
                        s[:, column] = qam_map(rng.integers(0, 2, (12, ues[u][1][v])), ues[u][1][v])
                        column += 1
                noise = (rng.standard_normal((12, 32)) + 1j * rng.standard_normal((12, 32))) * math.sqrt(
                    variance[0] / 2)
                received[(prb, sym)] = quantize(s @ h.T + noise)
                job.write_iq(model, prb, sym, received[(prb, sym)])
    handle = model.job()
    raw = model.expect(0x5000, 16 * 5).astype(np.uint8)
    records = np.frombuffer(raw.tobytes(), dtype=[("sinr", "<f4"), ("mse", "<f4"), ("re", "<u4"), ("prb", "<u4")])
    start = [0, 2, 3, 4]
    for u, (n_layers, qms) in enumerate(ues):
        for v in range(n_layers):
            rec = records[start[u] + v]
            sinrs = []
            samples = []
            for first, count, members in groups:
                if u not in members:
                    continue
                column = sum(ues[w][0] for w in members[:members.index(u)]) + v
                for prb in range(first, first + count):
                    sinrs.append(reference_sinr(channels[prb], variance, 0xFFFFFFFF)[column])
                    for sym in job.symbols:
                        samples += double_evm(channels[prb], variance, received[(prb, sym)], column, qms[v])
            d_q2 = 1.0 / {2: 2, 4: 10, 6: 42, 8: 170}[qms[v]]
            want_sinr = float(np.mean(sinrs))
            want_mse = sum(samples) * d_q2 / (1024.0 * len(samples))
            ok = rec["prb"] == len(sinrs) and rec["re"] == len(samples)
            ok = ok and abs(10 * math.log10(rec["sinr"] / want_sinr)) < 0.25
            ok = ok and abs(rec["mse"] / want_mse - 1.0) < 0.05
            if not ok:
                failures += 1
            log("report ue %d layer %d: sinr %.3f (double %.3f), mse %.5f (double %.5f), prbs %d, res %d" %
                (u, v, rec["sinr"], want_sinr, rec["mse"], want_mse, rec["prb"], rec["re"]))
    model.retire(handle)
    return failures == 0

def check_full_slot(model, rng, log):
    ues = [(8, [8] * 8)]
    job = Job(ues, [(0, 273, [0])], symbol_mask=0x3FFC)
    job.write_tables(model)
    transmit(model, rng, job, 2000.0, 25.0)
    start = time.process_time()
    handle = model.job()
    seconds = time.process_time() - start
    status, detail, llr_bytes, report_count = model.cpl(handle)
    model.retire(handle)
    ok = status == 0 and llr_bytes == 273 * 12 * 12 * 64 and report_count == 8
    log("full slot (273 PRBs, 12 symbols, 8 layers of 256-QAM): model took %.2f s of CPU, completion %s" %
        (seconds, (status, detail, llr_bytes, report_count)))
    return ok


class Cint(ctypes.Structure):
    _fields_ = [("re", ctypes.c_int64), ("im", ctypes.c_int64)]


class LdlOut(ctypes.Structure):
    _fields_ = [("layers", ctypes.c_int), ("em", ctypes.c_int * 8), ("erased", ctypes.c_int * 8),
                ("beta", ctypes.c_uint32 * 8), ("sinr", ctypes.c_float * 8), ("a", ctypes.c_float * 8),
                ("gain", ctypes.c_float * 8), ("lam", ctypes.c_float * 8), ("m16", (Cint * 8) * 8)]


def check_lambda_cap(model, log):
    """lambda of a one-layer PRB in exact mode is min(c_Q s / a, 2^16 / ((2^m - 1) d_Q)) for every modulation."""
    failures = 0
    capped = 0
    prbs = 0
    model.lib.smo_ldl_prb.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_int, ctypes.c_void_p,
                                      ctypes.c_void_p, ctypes.c_uint16, ctypes.c_void_p]
    for qm in QMS:
        levels = (1 << (qm // 2)) - 1
        energy = {2: 2, 4: 10, 6: 42, 8: 170}[qm]
        limit = float(np.float32(2.0 ** 16 * math.sqrt(energy) / levels))
        for sinr_db in (20, 40, 45, 50, 55, 60, 80):
            for llr_scale in (1, 256, 512, 65535):
                gram = ((Cint * 8) * 8)()
                gram[0][0].re = int(round(10 ** (sinr_db / 10) * 4 ** 4))
                out = LdlOut()
                model.lib.smo_ldl_prb(1, ctypes.byref(gram), 4, (ctypes.c_int * 8)(), (ctypes.c_int * 8)(qm, *[2] * 7),
                                      llr_scale, ctypes.byref(out))
                uncapped = 4 / math.sqrt(energy) * llr_scale / 256 / out.a[0]
                want = min(uncapped, limit)
                beta_bound = 2.0 ** 17 / levels * out.gain[0] + 0.5
                near = abs(uncapped / limit - 1) < 1e-4
                prbs += 1
                if uncapped > limit:
                    capped += 1
                if near or (abs(out.lam[0] / want - 1) < 2.0 ** -16 and (uncapped < limit or out.lam[0] == limit)
                            and out.beta[0] <= beta_bound):
                    continue
                failures += 1
                if failures <= 5:
                    log("lambda cap: Qm %d at %d dB, llr_scale %d: lambda %r, beta %d, want %r" %
                        (qm, sinr_db, llr_scale, out.lam[0], out.beta[0], want))
    log("lambda cap check: %d one-layer PRBs, %d at the cap, %d failures" % (prbs, capped, failures))
    return failures == 0 and capped > 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(os.getcwd(), "build", "model"))
    parser.add_argument("--seed", type=int, default=20240611)
    parser.add_argument("--skip-full-slot", action="store_true")
    args = parser.parse_args()

    model = Model(build_library(args.build))
    rng = np.random.default_rng(args.seed)
    results = {}
    results["llr_unit"] = check_llr_unit(model, rng, print)
    results["evm_unit"] = check_evm_unit(model, rng, print)
    results["tables"] = check_tables(model, rng, print)
    results["lambda_cap"] = check_lambda_cap(model, print)
    results["whitening"] = check_whitening(model, rng, print)
    results["validation"] = check_validation(model, print)
    results["identical_columns"] = check_identical_columns(model, rng, print)
    results["sinr"] = check_sinr(model, rng, print)
    results["llr_signs"] = check_llr_signs(model, rng, print)
    results["reports"] = check_reports(model, rng, print)
    if not args.skip_full_slot:
        results["full_slot"] = check_full_slot(model, rng, print)
    failed = [name for name, ok in results.items() if not ok]
    if failed:
        print("TEST FAILED: %s" % ", ".join(failed))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
