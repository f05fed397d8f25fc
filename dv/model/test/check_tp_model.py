"""Transform-precoded jobs in the reference model: IDFT accuracy, twiddles, rules 21 to 25 and 1.0 compatibility."""

import argparse
import ctypes
import math
import os
import struct
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from smo_job import (GROUP_ADDR, LLR_ADDR, REPORT_ADDR, UE_ADDR, Job, Model, build_library,  # noqa: E402
                     qam_map, quantize)

SCRATCH_ADDR = 0x4000_0000
TP_SIZES = sorted({2 ** a * 3 ** b * 5 ** c for a in range(9) for b in range(6) for c in range(4)
                   if 2 ** a * 3 ** b * 5 ** c <= 270})
CORDIC_GAIN = math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(16))
LEAF_GUARD = {2: 1, 3: 2, 4: 2, 5: 2}
ROOT2 = math.sqrt(2.0)

# Twiddle error against the ideal rotation, in units of the twiddle: the last step's angle error (atan 2^-15 plus
# M/2^33 of a turn) at a magnitude below 32,767 gives 1.1, sixteen truncating shifts at 1/16 each turned by a gain
# below 1.65 give 2.4, and the final rounding 0.71
TWIDDLE_BOUND = 4.2


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


class Scalars(ctypes.Structure):
    _fields_ = [("sinr", ctypes.c_float), ("mubar", ctypes.c_float), ("lam", ctypes.c_float),
                ("beta", ctypes.c_uint32), ("x0", ctypes.c_int), ("el", ctypes.c_int)]


class TpModel(Model):
    def __init__(self, library_path):
        super().__init__(library_path)
        lib = self.lib
        i32p = ctypes.POINTER(ctypes.c_int32)
        intp = ctypes.POINTER(ctypes.c_int)
        lib.smo_tp_twiddle.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, i32p, i32p]
        lib.smo_tp_angle_step.restype = ctypes.c_uint32
        lib.smo_tp_start.argtypes = [ctypes.c_float, ctypes.c_int, intp, intp]
        lib.smo_tp_idft.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p,
                                    ctypes.c_void_p]
        lib.smo_tp_trace.argtypes = [ctypes.c_int, intp, intp]
        lib.smo_tp_size_at.argtypes = [ctypes.c_int, intp, intp, intp]
        lib.smo_tp_symbol_bytes.restype = ctypes.c_int64
        lib.smo_tp_scalars_exact.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_int,
                                             ctypes.c_uint16, ctypes.POINTER(Scalars)]
        lib.smo_range_error_count.restype = ctypes.c_ulong

    def twiddle(self, m, start, j):
        re, im = ctypes.c_int32(), ctypes.c_int32()
        self.lib.smo_tp_twiddle(m, start, j, ctypes.byref(re), ctypes.byref(im))
        return re.value, im.value

    def start(self, lam, m):
        x0, el = ctypes.c_int(), ctypes.c_int()
        self.lib.smo_tp_start(lam, m, ctypes.byref(x0), ctypes.byref(el))
        return x0.value, el.value

    def idft(self, prbs, x0, el, words):
        q = np.ascontiguousarray(words, dtype=np.int16)
        x = np.zeros(2 * 12 * prbs, dtype=np.int32)
        w = np.zeros(2 * 12 * prbs, dtype=np.int16)
        ok = self.lib.smo_tp_idft(prbs, x0, el, q.ctypes.data, x.ctypes.data, w.ctypes.data)
        return ok, x, w

    def trace(self, block):
        shifts = (ctypes.c_int * 8)()
        sigma = ctypes.c_int()
        count = self.lib.smo_tp_trace(block, shifts, ctypes.byref(sigma))
        return list(shifts[:count]), sigma.value

    def sizes(self):
        out = []
        n, m1, m2 = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
        index = 0
        while self.lib.smo_tp_size_at(index, ctypes.byref(n), ctypes.byref(m1), ctypes.byref(m2)):
            out.append((n.value, m1.value, m2.value))
            index += 1
        return out

    def release(self, major, minor):
        self.lib.smo_model_set_release(major, minor)


# Plans as the arithmetic writes them; a chain splits its first factor against the rest

def parse_plan(text):
    tokens = text.replace("(", " ( ").replace(")", " ) ").split()
    position = 0

    def term():
        nonlocal position
        token = tokens[position]
        position += 1
        if token == "(":
            node = expression()
            assert tokens[position] == ")"
            position += 1
            return node
        return ("leaf", int(token))

    def expression():
        nonlocal position
        first = term()
        if position < len(tokens) and tokens[position] in ("x", "*"):
            op = tokens[position]
            position += 1
            return (op, first, expression())
        return first

    return expression()


def plan_steps(node):
    if node[0] == "leaf":
        return [("leaf", node[1])]
    inner = [("twiddle", 0)] if node[0] == "*" else []
    return plan_steps(node[1]) + inner + plan_steps(node[2])


def plan_points(node):
    return node[1] if node[0] == "leaf" else plan_points(node[1]) * plan_points(node[2])


def leaf_guard(q):
    return LEAF_GUARD.get(q, 3 if q <= 11 else 4)


def propagate(steps, shifts, error, magnitude, last):
    """Largest complex error of a block through its steps, in the units of its stored values (of acc when last)."""
    leaves = iter(shifts)
    for index, (kind, q) in enumerate(steps):
        if kind == "twiddle":
            error = (error * (2 ** 15 + TWIDDLE_BOUND) + magnitude * TWIDDLE_BOUND) / 2 ** 15 + ROOT2 / 2
            continue
        shift = next(leaves)
        if last and index == len(steps) - 1:
            return q * (error * (2 ** 14 + ROOT2 / 2) + (magnitude + error) * ROOT2 / 2)

        # The shift is the input's bit length plus the guard, which bounds the input
        magnitude = ROOT2 * 2 ** (shift - leaf_guard(q))
        spread = q * (error * (2 ** 14 + ROOT2 / 2) + (magnitude + error) * ROOT2 / 2)
        error = spread / 2 ** shift + ROOT2 / 2
        magnitude = 2 ** 15
    return error


SPEC_PLANS = {
    1: ("", "12"), 2: ("", "3 x 8"), 3: ("", "6 * 6"), 4: ("", "6 * 8"), 5: ("", "3 x 4 x 5"), 6: ("6", "12"),
    8: ("6", "16"), 9: ("12", "9"), 10: ("8", "15"), 12: ("12", "12"), 15: ("12", "15"), 16: ("12", "16"),
    18: ("3 x 8", "9"), 20: ("16", "15"), 24: ("3 x 8", "12"), 25: ("4 x 5", "15"), 27: ("6 * 6", "9"),
    30: ("3 x 8", "15"), 32: ("8", "6 * 8"), 36: ("12", "6 * 6"), 40: ("16", "5 x 6"), 45: ("15", "6 * 6"),
    48: ("16", "6 * 6"), 50: ("15", "5 x 8"), 54: ("12", "3 * (3 * 6)"), 60: ("15", "6 * 8"),
    64: ("16", "6 * 8"), 72: ("3 x 8", "6 * 6"), 75: ("15", "3 x 4 x 5"), 80: ("16", "3 x 4 x 5"),
    81: ("3 * (3 * 3)", "6 * 6"), 90: ("5 x 6", "6 * 6"), 96: ("3 x 8", "6 * 8"), 100: ("5 x 8", "5 x 6"),
    108: ("3 x 8", "3 * (3 * 6)"), 120: ("5 x 6", "6 * 8"), 125: ("5 x 6", "2 x (5 * 5)"),
    128: ("3 x 8", "8 * 8"), 135: ("5 x 6", "3 * (3 * 6)"), 144: ("6 * 8", "6 * 6"), 150: ("5 x 6", "3 x 4 x 5"),
    160: ("5 x 8", "6 * 8"), 162: ("6 * 6", "3 * (3 * 6)"), 180: ("3 x 4 x 5", "6 * 6"),
    192: ("6 * 8", "6 * 8"), 200: ("5 x 8", "3 x 4 x 5"), 216: ("6 * 8", "3 * (3 * 6)"),
    225: ("3 x 4 x 5", "3 * (3 x 5)"), 240: ("6 * 8", "3 x 4 x 5"), 243: ("3 * (3 * 6)", "3 * (3 * 6)"),
    250: ("3 x 4 x 5", "2 x (5 * 5)"), 256: ("8 * 8", "6 * 8"), 270: ("3 x 4 x 5", "3 * (3 * 6)"),
}


def idft_bound(model, prbs, m1, m2, x0, el):
    """Bound on |x - x_ref| for every sample of the last symbol, from the roundings the steps made."""
    pass1 = plan_steps(parse_plan(SPEC_PLANS[prbs][0])) if m2 > 1 else []
    pass2 = plan_steps(parse_plan(SPEC_PLANS[prbs][1]))
    groups = (m1 + 15) // 16
    twiddle_magnitude = x0 * CORDIC_GAIN
    panel_error, panel_sigma = [], []
    for g in range(groups):
        shifts, sigma = model.trace(g)
        error = propagate(pass1, shifts, 0.0, ROOT2 * 32768, False)
        magnitude = 2 ** 15 if m2 > 1 else ROOT2 * 32768
        error = (error * (twiddle_magnitude + TWIDDLE_BOUND) + magnitude * TWIDDLE_BOUND) / 2 ** 15 + ROOT2 / 2
        panel_error.append(error)
        panel_sigma.append(sigma)
    smin = min(panel_sigma)
    aligned = max(e / 2 ** (s - smin) + (ROOT2 / 2 if s > smin else 0.0) for e, s in zip(panel_error, panel_sigma))
    bounds = np.zeros(12 * prbs)
    for n2 in range(m2):
        shifts, sigma = model.trace(4 + n2)
        acc_error = propagate(pass2, shifts, aligned, ROOT2 * 32768, True)
        s = sigma + 13
        bound = acc_error / 2 ** s + (ROOT2 / 2 if s > 0 else 0.0)
        bounds[np.arange(m1) * m2 + n2] = bound
    return bounds


def check_sizes(model, log):
    failures = 0
    sizes = model.sizes()
    if [n for n, _, _ in sizes] != TP_SIZES or len(sizes) != 53:
        log("size table holds %s, not the 53 sizes 2^a 3^b 5^c up to 270" % [n for n, _, _ in sizes])
        failures += 1
    for n, m1, m2 in sizes:
        if m1 * m2 != 12 * n or m1 > 64 or m2 > 64 or plan_points(parse_plan(SPEC_PLANS[n][1])) != m1:
            log("size %d: split %d x %d" % (n, m1, m2))
            failures += 1
        if m2 > 1 and plan_points(parse_plan(SPEC_PLANS[n][0])) != m2:
            log("size %d: first-pass plan does not cover %d points" % (n, m2))
            failures += 1
        if model.lib.smo_tp_symbol_bytes(n) != 64 * m2 * ((m1 + 15) // 16):
            log("size %d: symbol bytes %d" % (n, model.lib.smo_tp_symbol_bytes(n)))
            failures += 1
    for n, h in ((1, 64), (5, 256), (100, 5120), (270, 15360)):
        if model.lib.smo_tp_symbol_bytes(n) != h:
            failures += 1
    log("sizes: %d sizes, %d failures" % (len(sizes), failures))
    return failures == 0


def check_twiddles(model, rng, log):
    failures = 0
    examples = [((3240, 13972, 1000), (-8287, 21464)), ((3240, 13972, 0), (23009, 0)),
                ((3240, 19897, 180), (30790, 11206)), ((12, 17465, 0), (28761, 0))]
    for args, want in examples:
        if model.twiddle(*args) != want:
            log("twiddle %s gives %s, the arithmetic's example %s" % (args, model.twiddle(*args), want))
            failures += 1
    if model.lib.smo_tp_angle_step(3240) != 1325607:
        failures += 1
    worst = 0.0
    for n in TP_SIZES:
        m = 12 * n
        for start in (19897, int(rng.integers(9949, 19898))):
            ideal = start * CORDIC_GAIN
            for j in range(m):
                re, im = model.twiddle(m, start, j)
                error = abs(complex(re, im) - ideal * np.exp(2j * math.pi * j / m))
                worst = max(worst, error)
                if error > TWIDDLE_BOUND:
                    failures += 1
    log("twiddles: worst error %.3f against the bound %.1f, %d failures" % (worst, TWIDDLE_BOUND, failures))
    return failures == 0


def check_shifts(model, prbs, m1, m2, el, words, log):
    """The first leaf of every panel shifts by the words' bit length plus its guard, and single-leaf passes end
    with the scales of the arithmetic's example."""
    if m2 == 1:
        return 0
    failures = 0
    first = plan_steps(parse_plan(SPEC_PLANS[prbs][0]))[0][1]
    single = SPEC_PLANS[prbs][0].isdigit() and SPEC_PLANS[prbs][1].isdigit()
    panel_shift = []
    for g in range((m1 + 15) // 16):
        columns = [k1 + m1 * k2 for k1 in range(16 * g, min(16 * g + 16, m1)) for k2 in range(m2)]
        largest = int(np.max(np.abs(words[columns]))) if columns else 0
        shifts, sigma = model.trace(g)
        want = largest.bit_length() + leaf_guard(first)
        panel_shift.append(shifts[0])
        if shifts[0] != want or (single and sigma != el - 1 - want):
            log("size %d panel %d: first shift %d (want %d), scale %d" % (prbs, g, shifts[0], want, sigma))
            failures += 1
    if single:
        for n2 in range(m2):
            _, sigma = model.trace(4 + n2)
            if sigma + 13 != 26 + el - max(panel_shift):
                log("size %d vector %d: S %d, the example gives %d" % (prbs, n2, sigma + 13,
                                                                       26 + el - max(panel_shift)))
                failures += 1
    return failures


def check_idft(model, rng, log):
    failures = 0
    compared = 0
    worst_ratio = 0.0
    for n, m1, m2 in model.sizes():
        m = 12 * n
        for trial in range(4):
            if trial == 3:
                words = np.zeros((m, 2))
                words[int(rng.integers(0, m))] = (8192, 0)
            else:
                std = (400.0, 3000.0, 9000.0)[trial]
                words = np.clip(np.round(rng.standard_normal((m, 2)) * std), -32767, 32767)
            rms = max(1.0, float(np.sqrt(np.mean(np.sum(words ** 2, axis=1)))))
            lam = float(np.float32(math.exp(rng.uniform(0.0, math.log(20000.0 * 8192.0 / rms)))))
            x0, el = model.start(lam, m)
            scale = x0 * CORDIC_GAIN * 2.0 ** -el
            if abs(scale - lam / math.sqrt(m)) > 2.0 ** -12 * lam / math.sqrt(m):
                log("size %d: twiddle scale %.6g for lambda %.6g" % (n, scale, lam))
                failures += 1
            ok, x, _ = model.idft(n, x0, el, words.reshape(-1))
            if not ok:
                log("size %d: no plan" % n)
                failures += 1
                continue
            q = words[:, 0] + 1j * words[:, 1]
            want = np.fft.ifft(q) * m * scale * 2.0 ** -13
            got = x[0::2] + 1j * x[1::2]
            if np.any(np.abs(x) >= 131071):
                log("size %d: saturated output, lambda too large for the check" % n)
                failures += 1
                continue
            failures += check_shifts(model, n, m1, m2, el, words, log)
            bound = idft_bound(model, n, m1, m2, x0, el)
            error = np.abs(got - want)
            compared += m
            worst_ratio = max(worst_ratio, float(np.max(error / bound)))
            bad = int(np.sum(error > bound))
            if bad:
                failures += bad
                log("size %d trial %d: %d samples beyond the bound, worst error %.3f against %.3f" %
                    (n, trial, bad, float(np.max(error)), float(bound[np.argmax(error)])))
    log("idft: %d samples of all 53 sizes, largest error %.3f of its bound, %d failures" %
        (compared, worst_ratio, failures))
    return failures == 0 and compared > 0


def check_examples(model, log):
    failures = 0
    a = (ctypes.c_float * 100)(*([bits_float(0x3A83126F)] * 100))
    erased = (ctypes.c_int * 100)(*([1] * 10 + [0] * 90))
    s = Scalars()
    model.lib.smo_tp_scalars_exact(100, a, erased, 8, 4096, ctypes.byref(s))
    got = (float_bits(s.lam), s.beta, s.x0, s.el, round(s.sinr, 5), round(s.mubar, 6))
    want = (0x4242975D, 7, 13972, 14, 8.91078, 0.8991)
    if got != want:
        log("scalars example: %s, the arithmetic gives %s" % (got, want))
        failures += 1
    # The sums depend on where the erased PRBs lie
    erased = (ctypes.c_int * 100)(*([0] * 40 + [1] * 10 + [0] * 50))
    model.lib.smo_tp_scalars_exact(100, a, erased, 8, 4096, ctypes.byref(s))
    got = (float_bits(s.lam), s.beta, s.x0, s.el, round(s.sinr, 6))
    want = (0x42429771, 7, 13972, 14, 8.910795)
    if got != want:
        log("scalars example, PRBs 40 to 49 erased: %s, the arithmetic gives %s" % (got, want))
        failures += 1

    erased = (ctypes.c_int * 100)(*([1] * 100))
    model.lib.smo_tp_scalars_exact(100, a, erased, 8, 4096, ctypes.byref(s))
    if (s.sinr, s.mubar, s.beta) != (0.0, 0.0, 0):
        log("every PRB erased: SINR %g, mubar %g, beta %d, the arithmetic gives zeros" % (s.sinr, s.mubar, s.beta))
        failures += 1

    x0, el = model.start(bits_float(0x4242975D), 12)
    words = np.zeros(24)
    words[0] = 8192
    ok, x, _ = model.idft(1, x0, el, words)
    if (x0, el) != (17465, 11) or list(x[0::2]) != [14] * 12 or any(x[1::2]):
        log("one-PRB example: x0 %d eL %d x %s" % (x0, el, list(x[0::2])))
        failures += 1
    # The cap of lambda_TP per modulation, QPSK's for pi/2-BPSK
    caps = {1: 0x47B504F3, 2: 0x47B504F3, 4: 0x4786EC81, 6: 0x476D028C, 8: 0x475E85A9}
    a = (ctypes.c_float * 4)(*([1e-4] * 4))
    erased = (ctypes.c_int * 4)(*([0] * 4))
    for qm, cap in caps.items():
        model.lib.smo_tp_scalars_exact(4, a, erased, qm, 65535, ctypes.byref(s))
        if float_bits(s.lam) != cap:
            log("qm %d: lambda_TP 0x%08x at 40 dB and llr_scale 65535, the cap is 0x%08x" %
                (qm, float_bits(s.lam), cap))
            failures += 1
    log("worked examples: %d failures" % failures)
    return failures == 0


class TpJob(Job):
    """A detection job of type 2: tp flags per UE, and the scratch entry after the UE table."""

    def __init__(self, ues, groups, tp, scratch_size=None, job_type=2, **kwargs):
        super().__init__(ues, groups, **kwargs)
        self.tp = tp
        self.mode = (self.mode & ~3) | job_type
        self.scratch_size = scratch_size

    def area_bytes(self, u, model):
        return 2 * len(self.symbols) * model.lib.smo_tp_symbol_bytes(self.prb_total[u])

    def write_tables(self, model, n_groups=None, n_ues=None, prb_total=None):
        super().write_tables(model, n_groups, n_ues, prb_total)
        for u, flag in enumerate(self.tp):
            model.write(UE_ADDR + 16 * u + 0xB, bytes([flag]))
        size = self.scratch_size
        if size is None:
            size = sum(self.area_bytes(u, model) for u in range(len(self.ues)) if self.tp[u] & 1)
        model.write(UE_ADDR + 16 * len(self.ues), struct.pack("<QII", SCRATCH_ADDR, size, 0))


def run_rule(model, job, variance=None):
    job.write_tables(model)
    job.write_noise(model, variance if variance is not None else np.full(32, 100))
    handle = model.job()
    status, detail, llr_bytes, reports = model.cpl(handle)
    mask = [r for r in range(1, 32) if model.lib.smo_model_detail_ok(handle, r)]
    stray = model.has_expect(LLR_ADDR) or model.has_expect(REPORT_ADDR) or model.has_expect(SCRATCH_ADDR)
    model.retire(handle)
    return status, detail, llr_bytes, reports, mask, stray


def check_rules(model, log):
    failures = 0
    model.release(1, 1)
    cases = [
        ("rule 21, TP UE of two layers", TpJob([(2, [4, 4])], [(0, 4, [0])], [1]), 21),
        ("rule 22, code 1 without the TP flag", TpJob([(1, [4]), (1, [1])], [(0, 4, [0, 1])], [1, 0]), 22),
        ("rule 23, seven PRBs", TpJob([(1, [2])], [(0, 7, [0])], [1]), 23),
        ("rule 23, 288 PRBs", TpJob([(1, [2])], [(0, 273, [0])], [1]), 23),
        ("rule 24, scratch one byte short", TpJob([(1, [6]), (1, [2])], [(0, 4, [0]), (4, 6, [1])], [1, 1],
                                                   scratch_size=0), 24),
        ("rule 25, gap in the run", TpJob([(1, [8]), (1, [2])], [(0, 2, [0, 1]), (3, 2, [0])], [1, 0]), 25),
    ]
    short = cases[4][1]
    short.scratch_size = short.area_bytes(0, model) + short.area_bytes(1, model) - 1
    cases[3][1].prb_total = [288]
    for name, job, rule in cases:
        status, detail, llr_bytes, reports, mask, stray = run_rule(model, job)
        if status != 1 or detail != rule or llr_bytes or reports or stray:
            log("%s: status %d detail %d (may report %s), llr_bytes %d, reports %d, expected bytes %s" %
                (name, status, detail, mask, llr_bytes, reports, stray))
            failures += 1

    # The same jobs one step away from failing run
    passing = [
        ("one TP UE of pi/2-BPSK beside a QPSK UE", TpJob([(1, [1]), (1, [2])], [(0, 4, [0, 1])], [1, 0])),
        ("TP flag bits 7:1 ignored", TpJob([(1, [2])], [(0, 5, [0])], [0xFF])),
        ("scratch exactly full", TpJob([(1, [6]), (1, [2])], [(0, 4, [0]), (4, 6, [1])], [1, 1])),
        ("run continued over three groups", TpJob([(1, [8]), (1, [2])], [(0, 2, [0, 1]), (2, 2, [0]),
                                                                          (4, 2, [0, 1])], [1, 0])),
    ]
    for name, job in passing:
        status, detail, *_ = run_rule(model, job)
        if status != 0:
            log("%s: status %d detail %d" % (name, status, detail))
            failures += 1

    # Code 1 above layer 0 of a TP UE is rule 11, beside rule 21
    status, detail, _, _, mask, _ = run_rule(model, TpJob([(2, [4, 1])], [(0, 4, [0])], [1]))
    if status != 1 or 11 not in mask or 21 not in mask:
        log("code 1 on layer 1 of a TP UE: detail %d, may report %s" % (detail, mask))
        failures += 1

    # Type 2 before release 1.1, alone and beside another descriptor rule
    model.release(1, 0)
    status, detail, llr_bytes, reports, mask, stray = run_rule(model, TpJob([(1, [2])], [(0, 4, [0])], [1]))
    if (status, detail, llr_bytes, reports, stray) != (1, 17, 0, 0, False):
        log("type 2 in release 1.0.1: status %d detail %d" % (status, detail))
        failures += 1
    job = TpJob([(1, [2])], [(0, 4, [0])], [1], symbol_mask=0)
    status, detail, _, _, mask, _ = run_rule(model, job)
    if status != 1 or 16 not in mask or 17 not in mask:
        log("type 2 without symbols in release 1.0.1: detail %d, may report %s" % (detail, mask))
        failures += 1
    model.release(1, 1)
    job = TpJob([(1, [2])], [(0, 4, [0])], [1], job_type=3)
    if run_rule(model, job)[:2] != (1, 17):
        log("type 3 in release 1.1 is not rule 17")
        failures += 1
    model.release(1, 0)
    log("rules 21 to 25 and job type 2: %d failures" % failures)
    return failures == 0


def tp_symbols(rng, qm, m, symbols):
    """Time-domain symbols of a TP UE and their bits, pi/2-BPSK turned on odd samples."""
    if qm == 1:
        bits = rng.integers(0, 2, (symbols, m, 1))
        s = (1 - 2 * bits[..., 0]) * (1 + 1j) / ROOT2
        s = s * np.where(np.arange(m) % 2 == 1, 1j, 1.0)
    else:
        bits = rng.integers(0, 2, (symbols, m, qm))
        s = qam_map(bits, qm)
    return s, bits


def send_tp_job(model, rng, job, tp_ue, amplitude, port_snr_db, identical=False):
    """Writes channel, noise and IQ of a job whose UE tp_ue is a one-layer TP UE; returns its bits and channels."""
    variance = np.full(32, round(amplitude ** 2 * 10 ** (-port_snr_db / 10.0)))
    job.write_noise(model, variance)
    qm = job.ues[tp_ue][1][0]
    m = 12 * job.prb_total[tp_ue]
    time_symbols, bits = tp_symbols(rng, qm, m, len(job.symbols))
    freq = np.fft.fft(time_symbols, axis=1) / math.sqrt(m)
    tp_prbs = [p for first, count, members in job.groups if tp_ue in members for p in range(first, first + count)]
    channels = {}
    for first, count, members in job.groups:
        layers = job.group_layers(members)
        for prb in range(first, first + count):
            h = quantize((rng.standard_normal((32, layers)) + 1j * rng.standard_normal((32, layers))) *
                         amplitude / ROOT2)
            if identical:
                h[:, :] = h[:, :1]
            iq = np.zeros((len(job.symbols), 12, 32), dtype=np.complex128)
            channels[prb] = (h, members, iq)
            job.write_channel(model, prb, h)
            for l, sym in enumerate(job.symbols):
                s = np.zeros((12, layers), dtype=np.complex128)
                column = 0
                for u in members:
                    if u == tp_ue:
                        k0 = 12 * tp_prbs.index(prb)
                        s[:, column] = freq[l, k0:k0 + 12]
                    else:
                        s[:, column] = qam_map(rng.integers(0, 2, (12, job.ues[u][1][0])), job.ues[u][1][0])
                    column += job.ues[u][0]
                noise = (rng.standard_normal((12, 32)) + 1j * rng.standard_normal((12, 32))) * math.sqrt(
                    variance[0] / 2)
                iq[l] = quantize(s @ h.T + noise)
                job.write_iq(model, prb, sym, iq[l])
    return bits, channels, variance, tp_prbs


def tp_reference_sinr(channels, variance, tp_prbs, column):
    a = []
    for prb in tp_prbs:
        h = channels[prb][0] / np.sqrt(variance)[:, None]
        inverse = np.linalg.inv(h.conj().T @ h + np.eye(h.shape[1]))
        a.append(float(np.real(inverse[column, column])))
    abar = float(np.mean(a))
    return (1.0 - abar) / abar


def read_record(model, record):
    raw = bytes(model.expect(REPORT_ADDR + 16 * record, 16).astype(np.uint8))
    return struct.unpack("<ffII", raw)


def check_tp_jobs(model, rng, log):
    failures = 0
    model.release(1, 1)
    # Port SNR per modulation, so that the TP layer sits near 20 to 30 dB after MMSE
    port_snr = {1: 2.0, 2: 5.0, 4: 10.0, 6: 14.0, 8: 17.0}
    cases = [(qm, prbs, mode) for qm, prbs in ((1, 5), (2, 16), (4, 24), (6, 45), (8, 100), (8, 270))
             for mode in (0, 4 | (2 << 4))]
    sinr_exact = {}
    for qm, prbs, mode in cases:
        first = 0 if prbs == 270 else 3
        half = prbs // 2
        groups = [(first, half, [1, 0]), (first + half, prbs - half, [1])]
        job = TpJob([(2, [4, 4]), (1, [qm])], groups, [0, 1], symbol_mask=0x0C31, mode=mode, omega=128)
        job.write_tables(model)
        bits, channels, variance, tp_prbs = send_tp_job(model, rng, job, 1, 3000.0, port_snr[qm])
        handle = model.job()
        status, detail, llr_bytes, reports = model.cpl(handle)
        name = "qm %d, %d PRBs, %s" % (qm, prbs, "SSOR" if mode else "exact")
        m = 12 * prbs
        symbols = len(job.symbols)
        width = qm
        want_bytes = m * symbols * width + 12 * job.prb_total[0] * symbols * 8
        if status != 0 or llr_bytes != want_bytes or reports != 3:
            log("%s: status %d detail %d llr_bytes %d reports %d" % (name, status, detail, llr_bytes, reports))
            failures += 1
            model.retire(handle)
            continue
        llr = model.expect(job.llr_base(1), m * symbols * width).astype(np.uint8).view(np.int8)
        if model.has_expect(job.llr_base(1) + m * symbols * width):
            log("%s: byte expected past the TP UE's buffer" % name)
            failures += 1
        decided = (llr.reshape(symbols, m, width) <= 0).astype(int)
        wrong = int(np.sum(decided != bits))
        if wrong > 1e-3 * bits.size:
            log("%s: %d of %d LLR signs differ from the sent bits" % (name, wrong, bits.size))
            failures += 1

        # Phase-1 words everywhere, the unwritten places of the last group never
        size = dict((n, (a, b)) for n, a, b in model.sizes())[prbs]
        area = 2 * symbols * model.lib.smo_tp_symbol_bytes(prbs)
        present = sum(model.has_expect(SCRATCH_ADDR + offset) for offset in range(0, area, 4))
        want_present = (2 if size[1] > 1 else 1) * symbols * m
        if present != want_present or model.has_expect(SCRATCH_ADDR + area):
            log("%s: %d scratch samples expected, %d wanted" % (name, present, want_present))
            failures += 1

        sinr, mse, re_count, prb_count = read_record(model, 2)
        want_sinr = tp_reference_sinr(channels, variance, tp_prbs, 0)
        delta = abs(10 * math.log10(sinr) - 10 * math.log10(want_sinr))
        limit = 0.25 if not mode else 1.0
        log("%s: SINR %.3f dB, double %.3f dB, %d of %d signs wrong" %
            (name, 10 * math.log10(sinr), 10 * math.log10(want_sinr), wrong, bits.size))
        if mode:
            delta = abs(10 * math.log10(sinr) - 10 * math.log10(sinr_exact[(qm, prbs)]))
        else:
            sinr_exact[(qm, prbs)] = sinr
        if delta > limit or re_count != m * symbols or prb_count != prbs or not mse > 0:
            log("%s: record sinr %.3f dB (%s %.3f dB), mse %.4g, re_count %d, prb_count %d" %
                (name, 10 * math.log10(sinr), "exact" if mode else "double",
                 10 * math.log10(sinr_exact[(qm, prbs)] if mode else want_sinr), mse, re_count, prb_count))
            failures += 1
        model.retire(handle)

    model.release(1, 0)
    log("TP jobs: %d cases, %d failures" % (len(cases), failures))
    return failures == 0


def check_erased_ue(model, rng, log):
    """Every PRB of the TP UE erased: zero LLRs, zero words and a record of zeros, as the interface states."""
    failures = 0
    model.release(1, 1)
    job = TpJob([(1, [4]), (1, [8])], [(6, 12, [0, 1])], [0, 1], symbol_mask=0x0003)
    job.write_tables(model)
    send_tp_job(model, rng, job, 1, 3000.0, 40.0, identical=True)
    handle = model.job()
    status = model.cpl(handle)[0]
    llr = model.expect(job.llr_base(1), 144 * 2 * 8)
    phase1 = 2 * model.lib.smo_tp_symbol_bytes(12)
    words = [model.expect(SCRATCH_ADDR + offset, 4) for offset in range(0, phase1, 4)
             if model.has_expect(SCRATCH_ADDR + offset)]
    record = read_record(model, 1)
    if status != 0 or llr.any() or len(words) != 288 or any(w.any() for w in words) or record != (0.0, 0.0, 0, 0):
        log("erased TP UE: status %d, LLRs zero %s, %d words all zero %s, record %s" %
            (status, not llr.any(), len(words), not any(w.any() for w in words), record))
        failures += 1
    model.retire(handle)
    model.release(1, 0)
    log("erased TP UE: %d failures" % failures)
    return failures == 0


def send_random(model, rng, job):
    job.write_noise(model, np.full(32, 30000))
    for first, count, members in job.groups:
        layers = job.group_layers(members)
        for prb in range(first, first + count):
            h = quantize((rng.standard_normal((32, layers)) + 1j * rng.standard_normal((32, layers))) * 3000.0)
            job.write_channel(model, prb, h)
            for sym in job.symbols:
                s = (rng.integers(0, 2, (12, layers)) * 2 - 1) + 1j * (rng.integers(0, 2, (12, layers)) * 2 - 1)
                noise = (rng.standard_normal((12, 32)) + 1j * rng.standard_normal((12, 32))) * 120.0
                job.write_iq(model, prb, sym, quantize(s @ h.T * 0.7 + noise))


def job_bytes(model, job):
    handle = model.job()
    cpl = model.cpl(handle)
    out = [cpl]
    for u in range(len(job.ues)):
        n_bytes = 12 * job.prb_total[u] * len(job.symbols) * job.ue_bytes(u)
        out.append(bytes(model.expect(job.llr_base(u), n_bytes).astype(np.uint8)))
    out.append(bytes(model.expect(REPORT_ADDR, 16 * cpl[3]).astype(np.uint8)))
    out.append(model.has_expect(SCRATCH_ADDR))
    model.retire(handle)
    return out


def check_compatibility(model, rng, log):
    """A 1.0 job with every reserved byte set, and a type 2 job without a TP UE, give the 1.0 results."""
    failures = 0
    for mode in (0, 4 | (2 << 4)):
        job = Job([(2, [4, 6]), (1, [2]), (1, [8])], [(2, 4, [0, 1]), (8, 3, [2, 0])], symbol_mask=0x0C31,
                  mode=mode, omega=100)
        job.write_tables(model)
        send_random(model, rng, job)
        model.release(1, 0)
        clean = job_bytes(model, job)

        # Reserved bytes: UE 0xB, group 0x5 to 0x7, mode bits 3 and 7, and the place of a scratch entry
        job.mode = mode | 0x88
        job.write_tables(model)
        for u in range(len(job.ues)):
            model.write(UE_ADDR + 16 * u + 0xB, b"\xff")
        for g in range(len(job.groups)):
            model.write(GROUP_ADDR + 16 * g + 5, b"\xff\xff\xff")
        model.write(UE_ADDR + 16 * len(job.ues), b"\xff" * 16)
        for major, minor in ((1, 0), (1, 1)):
            model.release(major, minor)
            if job_bytes(model, job) != clean:
                log("mode 0x%x: reserved bytes change the results in release %d.%d" % (mode, major, minor))
                failures += 1

        # The same job as type 2 without a TP UE
        tp_job = TpJob(job.ues, job.groups, [0] * len(job.ues), symbol_mask=job.symbol_mask, mode=mode,
                       omega=100)
        tp_job.write_tables(model)
        model.release(1, 1)
        if job_bytes(model, tp_job) != clean:
            log("mode 0x%x: a type 2 job without a TP UE differs from type 0" % mode)
            failures += 1
        model.release(1, 0)
    log("1.0 compatibility: %d failures" % failures)
    return failures == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(os.getcwd(), "build", "model_tp"))
    parser.add_argument("--seed", type=int, default=20261221)
    parser.add_argument("--erased-ue", action="store_true", help="run only the check of a UE with every PRB erased")
    args = parser.parse_args()

    model = TpModel(build_library(args.build))
    rng = np.random.default_rng(args.seed)
    if args.erased_ue:
        results = {"erased_ue": check_erased_ue(model, rng, print)}
    else:
        results = {
            "sizes": check_sizes(model, print),
            "examples": check_examples(model, print),
            "twiddles": check_twiddles(model, rng, print),
            "idft": check_idft(model, rng, print),
            "rules": check_rules(model, print),
            "tp_jobs": check_tp_jobs(model, rng, print),
            "compatibility": check_compatibility(model, rng, print),
        }
    errors = model.lib.smo_range_error_count()
    if errors:
        print("model reported %d range errors" % errors)
        results["range_errors"] = False
    failed = [name for name, ok in results.items() if not ok]
    if failed:
        print("TEST FAILED: %s" % ", ".join(failed))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
