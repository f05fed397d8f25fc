#!/usr/bin/env python3
"""Checks the bit-accurate transform-precoding model of tp_model.py."""

import hashlib
import itertools
import os
import re
import sys
import time
from pathlib import Path

# The products here are small, and BLAS threads only contend with the other tests run beside this one
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402
import noise_floor  # noqa: E402
import tp_model as tm  # noqa: E402
import tp_reference as tp  # noqa: E402
from ssor_fixed import f32, recip  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
LIMIT_DB = 0.25
SSOR_LIMIT_DB = 1.0
SIGMAS = 3.0
STANDARD_ERROR_LIMIT_DB = 0.05
FULL_SCALE = 0.125
SAMPLES_PER_RUN = 24_000
failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message)
    if not condition:
        failures.append(message)


def rng_for(name):
    return np.random.default_rng(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def db(value):
    return 10.0 * np.log10(value)


# Worked examples of the specification

def spec_examples():
    check(tm.rotation_constant(3240) == 1_325_607, "R_M of M = 3240 is 1,325,607")
    tw_re, tw_im = tm.twiddle(np.array([1000, 0]), 3240, 13972)
    check((tw_re[0], tw_im[0]) == (-8287, 21464), f"TW(1000) of x0 13972 at M 3240: ({tw_re[0]}, {tw_im[0]})")
    check((tw_re[1], tw_im[1]) == (23009, 0), f"TW(0) of x0 13972: ({tw_re[1]}, {tw_im[1]})")
    tw_re, tw_im = tm.twiddle(np.array([540]), 3240, tm.UNIT_START)
    check((tw_re[0], tw_im[0]) == (8192, 14189), f"TW1(540) at M 3240: ({tw_re[0]}, {tw_im[0]})")
    tw_re, tw_im = tm.twiddle(np.array([180]), 3240, tm.UNIT_START)
    check((tw_re[0], tw_im[0]) == (15395, 5603), f"TW1(180) at M 3240: ({tw_re[0]}, {tw_im[0]})")
    plan = tm.parse_plan(tm.SIZES[270][3])
    check(plan.kind == "ct" and plan.second.size == 18 and plan.second.kind == "ct",
          "270 PRBs: the second pass 3 * (3 * 6) has an inner 18-point Cooley-Tukey split")

    # 256-QAM, llr_scale 4096, 100 PRBs of which 10 erased, the others at a(p) = 0x3A83126F
    a = np.full(100, f32(0x3A83126F))
    erased = np.zeros(100, bool)
    erased[:10] = True
    scalars = tm.exact_scalars(a, erased, 8, 4096)
    bits = int(np.float32(scalars.abar).view(np.uint32))
    check(bits == 0x3DCEA4C5, f"abar 0x{bits:08X} with the erased PRBs first")
    bits = int(np.float32(scalars.lam).view(np.uint32))
    check(bits == 0x4242975D, f"lambda_TP 0x{bits:08X}")
    check(abs(float(scalars.sinr) - 8.91077995) < 5e-7 and scalars.beta == 7,
          f"SINR_TP {float(scalars.sinr):.8f} ({db(float(scalars.sinr)):.2f} dB), beta_TP {scalars.beta}")
    check((scalars.x0, scalars.el) == (13972, 14) and abs(float(scalars.lam_c) - 0.852786958) < 1e-8,
          f"lam_m {float(scalars.lam_m):.8f}, lam_c {float(scalars.lam_c):.9f}, x0 {scalars.x0}, eL {scalars.el}")
    erased = np.zeros(100, bool)
    erased[40:50] = True
    moved = tm.exact_scalars(a, erased, 8, 4096)
    print(f"      the same PRBs erased at 40 to 49: abar 0x{int(np.float32(moved.abar).view(np.uint32)):08X}, "
          f"SINR_TP {float(moved.sinr):.8f}")

    # One PRB, a unit symbol on subcarrier 0
    lam_m, lam_c, x0, el = tm.twiddle_scale(f32(0x4242975D), 1)
    check((x0, el) == (8733, 10), f"N = 1: lam_m {float(lam_m):.7f}, lam_c {float(lam_c):.8f}, x0 {x0}, eL {el}")
    words = np.zeros((1, 12), np.int64)
    words[0, 0] = 8192
    result = tm.idft(words, np.zeros_like(words), 1, x0, el)
    check(np.all(result.x_re == 14) and np.all(result.x_im == 0) and result.shift[0, 0] == 22,
          f"N = 1: x(n) = (14, 0) for every n with S = 22 (got {result.x_re[0, :3]}, S {result.shift[0, 0]})")

    # pi/2-BPSK at x = (40, -25)
    llrs, _ = tm.demap(np.array([[40, 40]]), np.array([[-25, -25]]), 20, 1)
    check(llrs[0, 0, 0] == 15 and llrs[0, 1, 0] == -65, f"pi/2-BPSK LLR 15 at even n, -65 at odd n")

    # QPSK LLR is x, 16-QAM sign bit is x inside beta and 2x - beta beyond
    x = np.arange(-300, 301)
    llrs, _ = tm.demap(x[None], -x[None], 100, 2)
    check(np.array_equal(llrs[0, :, 0], np.clip(x, -127, 127)) and np.array_equal(llrs[0, :, 1], np.clip(-x, -127,
                                                                                                          127)),
          "QPSK LLRs are x_I and x_Q")
    llrs, _ = tm.demap(x[None], x[None], 100, 4)
    sign_bit = np.where(np.abs(x) <= 100, x, 2 * x - 100 * np.sign(x))
    check(np.array_equal(llrs[0, :, 0], np.clip(sign_bit, -127, 127)), "16-QAM b0 is x within beta, 2x - beta beyond")

    # EVM samples: the nearest level, ties to the smaller magnitude, and the record's mse
    check(list(tm.nearest_level(np.array([100, -100, 60, 340, 1000]), 100, 4)) == [1, -1, 1, 3, 3],
          "nearest 16-QAM levels of x = 100, -100, 60, 340 and 1000 at beta 100")
    _, samples = tm.demap(np.array([[60, 40]]), np.array([[50, 50]]), 100, 2)
    check(list(samples[0]) == [36, 36], f"QPSK EVM samples of (60, 50) and (40, 50) at beta 100: {samples[0]}")
    scalars = tm.Scalars("exact", 2, tm.ZERO, tm.ZERO, tm.ZERO, 100, tm.ZERO, tm.ZERO, 0, 0, None, None)
    record = tm.report(scalars, samples, np.zeros(1, bool))
    expected = np.float32(np.float32(36.0) * np.float32(recip(np.float32(2048.0))))
    check(record.mse == expected and record.re_count == 2, f"mse of those two samples {record.mse}, 36 recip(2^11)")

    # Scratch area of a 25-PRB UE over two data symbols: every word where the layout puts it
    rng = rng_for("tp-model-scratch-poplar")
    words_re = rng.integers(-32767, 32768, (2, 300))
    words_im = rng.integers(-32767, 32768, (2, 300))
    lam_m, lam_c, x0, el = tm.twiddle_scale(np.float32(500.0), 25)
    transform = tm.idft(words_re, words_im, 25, x0, el)
    area, written = tm.scratch_area(words_re, words_im, transform, 25)
    height = tm.scratch_bytes_per_symbol(25)
    beat = area.reshape(-1, 64)
    k = 37
    k1, k2 = k % 15, k // 15
    offset = height + 64 * (20 * (k1 // 16) + k2) + 4 * (k1 % 16)
    word = area[offset:offset + 4].view("<i2")
    check(area.size == 4 * height and (word[0], word[1]) == (words_re[1, k], words_im[1, k]),
          f"25 PRBs: the phase-1 word of k = 37 in symbol 1 at byte {offset}")
    w_re, w_im = transform.intermediate
    offset = 2 * height + 64 * (20 * (k1 // 16) + 5) + 4 * (k1 % 16)
    word = area[offset:offset + 4].view("<i2")
    check((word[0], word[1]) == (w_re[0, k1, 5], w_im[0, k1, 5]), "25 PRBs: w(k1 = 7, n2 = 5) of symbol 0")
    check(int(np.sum(written)) == 4 * 2 * 2 * 300 and not np.any(written.reshape(-1, 64)[:, 60:]),
          f"25 PRBs: {int(np.sum(written))} bytes written, none in the place of k1 = 15 ({beat.shape[0]} beats)")

    # Scratch offsets
    check(tm.scratch_offset(270, 0, 1000) == 78 * 64 + 48, "k = 1000 of 270 PRBs lies in beat 78 at byte 48")
    check(2 * 12 * tm.scratch_bytes_per_symbol(270) == 368_640, "270 PRBs, 12 data symbols: 368,640 bytes")
    heights = {n: tm.scratch_bytes_per_symbol(n) for n in tm.SIZES}
    check(heights[5] == 256 and heights[81] == 5184 and heights[250] == 15360, "H of 5, 81 and 250 PRBs")


def table_matches_documents():
    """The model's splits and plans against the tables of doc/interface.rst and doc/arithmetic.rst."""
    interface = (ROOT / "doc" / "interface.rst").read_text()
    arithmetic = (ROOT / "doc" / "arithmetic.rst").read_text()
    splits = {int(n): (int(m1), int(m2)) for n, m1, m2 in
              re.findall(r"^(\d+)\s+(\d+)\s+(\d+)\s+[\d,]+\s*$", interface, re.M)}
    plans = {}
    for line in arithmetic.splitlines():
        match = re.match(r"^(\d+)\s{2,}(none|[\dx*() ]+?)\s{2,}([\dx*() ]+?)\s*$", line)
        if match:
            plans[int(match.group(1))] = (None if match.group(2) == "none" else match.group(2), match.group(3))
    check(len(splits) == 53 and len(plans) == 53, f"{len(splits)} splits and {len(plans)} plans read from the docs")
    wrong = [n for n, (m1, m2, first, second) in tm.SIZES.items()
             if splits.get(n) != (m1, m2) or plans.get(n) != (first, second)]
    check(not wrong and len(tm.SIZES) == 53, f"the model's 53 sizes equal the documents' tables (differ: {wrong})")
    for n, (m1, m2, first, second) in tm.SIZES.items():
        if tm.parse_plan(second).size != m1 or (first and tm.parse_plan(first).size != m2) or m1 * m2 != 12 * n:
            check(False, f"{n} PRBs: plan sizes do not match M1 {m1}, M2 {m2}")
    for text in ("3 * 3 * 6", "(3 * 6", "3 x 4 *"):
        try:
            tm.parse_plan(text)
            check(False, f"plan '{text}' is refused")
        except (ValueError, IndexError):
            check(True, f"plan '{text}' is refused")


# IDFT against numpy.fft

def coefficient_error(record, size, lam_m_ideal, x0, el):
    """Relative error of the products of one step against their exact values, as an operator norm."""
    if record.kind in ("leaf", "exact leaf"):
        r = record.size
        c_re, c_im = tm.leaf_coefficients(r)
        t = np.arange(r)
        exact = np.exp(2j * np.pi * (np.outer(t, t) % r) / r)
        return float(np.linalg.norm((c_re + 1j * c_im) / 2.0 ** 14 - exact, 2) / np.sqrt(r))
    phases = np.arange(size)
    if record.kind == "twiddle":
        tw_re, tw_im = tm.twiddle(phases, size, tm.UNIT_START)
        return float(np.max(np.abs((tw_re + 1j * tw_im) / 2.0 ** 14 - np.exp(2j * np.pi * phases / size))))
    if record.kind == "UE twiddle":
        tw_re, tw_im = tm.twiddle(phases, size, x0)
        ideal = lam_m_ideal * 2.0 ** el * np.exp(2j * np.pi * phases / size)
        return float(np.max(np.abs(tw_re + 1j * tw_im - ideal)) / (lam_m_ideal * 2.0 ** el))
    return 0.0


def error_bound(result, prbs, lam, x0, el, symbols, signal_rms):
    """RMS bound on x(n) - lambda ifft(q / 2^13, norm="ortho") from the roundings of every step.

    A rounding leaves at most half an LSB per part, so a step adds an error vector of energy at most
    (elements) LSB^2 / 2 (plus what sat_16 took off). The rest of the IDFT is P_rest times a unitary map, where
    P_rest is the product of the leaf sizes still to come, so that energy reaches the output times P_rest, and the
    errors of the steps add at most as their norms do. A product with inexact coefficients adds its relative
    coefficient error times the signal. The last rounding of x adds half an LSB per part. Terms of second order in
    the coefficient errors are left out."""
    size = 12 * prbs
    lam_m_ideal = float(lam) / np.sqrt(size)
    done = 1
    rounding = 0.0
    relative = 0.0
    for record in result.records:
        if record.kind in ("leaf", "exact leaf"):
            done *= record.size
        rest = size // done
        relative += coefficient_error(record, size, lam_m_ideal, x0, el)
        if record.kind == "exact leaf":
            continue
        after = record.kind == "UE twiddle" or not record.before_twiddle
        lsb = 2.0 ** (-(record.sigma.astype(np.float64) + 13)) * (1.0 if after else lam_m_ideal)
        lsb = np.where(record.sigma >= 1 << 19, 0.0, lsb)
        energy = np.sqrt(np.sum(record.elements * lsb ** 2 / 2.0)) + np.sqrt(np.sum(record.excess * lsb ** 2))
        rounding += np.sqrt(rest) * energy / np.sqrt(symbols * size)
    return rounding + relative * signal_rms + np.sqrt(0.5)


def idft_case(prbs, rng, symbols=2, lam=np.float32(3000.0)):
    size = 12 * prbs
    words_re = rng.integers(-tm.WORD_MAX, tm.WORD_MAX + 1, (symbols, size))
    words_im = rng.integers(-tm.WORD_MAX, tm.WORD_MAX + 1, (symbols, size))
    lam_m, lam_c, x0, el = tm.twiddle_scale(lam, prbs)
    result = tm.idft(words_re, words_im, prbs, x0, el)
    ideal = float(lam) * np.fft.ifft((words_re + 1j * words_im) / 2.0 ** 13, axis=-1, norm="ortho")
    error = result.x_re + 1j * result.x_im - ideal
    signal_rms = float(np.sqrt(np.mean(np.abs(ideal) ** 2)))
    error_rms = float(np.sqrt(np.mean(np.abs(error) ** 2)))
    bound = error_bound(result, prbs, lam, x0, el, symbols, signal_rms)
    return result, signal_rms, error_rms, bound, float(np.max(np.abs(error)))


def idft_all_sizes():
    rng = rng_for("tp-model-idft-juniper")
    worst_snr = np.inf
    for prbs in tm.SIZES:
        result, signal_rms, error_rms, bound, peak = idft_case(prbs, rng)
        snr = db(signal_rms ** 2 / error_rms ** 2)
        worst_snr = min(worst_snr, snr)
        print(f"      {prbs:3} PRBs: error {error_rms:.3f} LSB rms, peak {peak:.2f} LSB, bound {bound:.3f} LSB "
              f"({error_rms / bound:.2f} of it), SNR {snr:.1f} dB, sat_16 clipped {result.saturated} "
              f"| {' '.join(result.steps)}")
        check(error_rms <= bound, f"{prbs} PRBs: IDFT error within the bound of the specified roundings")
    print(f"      worst SNR of the IDFT over 53 sizes on full-scale words: {worst_snr:.1f} dB")

    # A wrong twiddle sign must break the bound
    lam_m, lam_c, x0, el = tm.twiddle_scale(np.float32(3000.0), 25)
    words = rng.integers(-tm.WORD_MAX, tm.WORD_MAX + 1, (2, 300))
    result = tm.idft(words, np.zeros_like(words), 25, x0, el)
    ideal = 3000.0 * np.fft.fft(words / 2.0 ** 13, axis=-1, norm="ortho")
    error_rms = float(np.sqrt(np.mean(np.abs(result.x_re + 1j * result.x_im - ideal) ** 2)))
    bound = error_bound(result, 25, np.float32(3000.0), x0, el, 2, float(np.sqrt(np.mean(np.abs(ideal) ** 2))))
    check(error_rms > 10 * bound, "the forward DFT lies far outside the bound, so the bound can fail")


def idft_no_saturation():
    """The specification says that no step saturates. We try the largest twiddles (x0 near 2^14) on words at the
    corners of the 16-bit square, whose magnitude is largest, as well as random full-scale words."""
    rng = rng_for("tp-model-saturation-elm")
    clipped = {}
    starts = []
    for prbs in tm.SIZES:
        size = 12 * prbs
        lam = np.float32(1.9999 * 2.0 ** 6 / float(tm.KINV) * np.sqrt(size))
        lam_m, lam_c, x0, el = tm.twiddle_scale(lam, prbs)
        starts.append(x0)
        corners = tm.WORD_MAX * (1 - 2 * rng.integers(0, 2, (2, 2, size)))
        random = rng.integers(-tm.WORD_MAX, tm.WORD_MAX + 1, (2, 2, size))
        for words in (corners, random):
            result = tm.idft(words[0], words[1], prbs, x0, el)
            if result.saturated:
                clipped[prbs] = clipped.get(prbs, 0) + result.saturated
    print(f"      x0 from {min(starts)} to {max(starts)}")
    check(min(starts) > 16300, "every size ran with x0 above 16,300")
    check(not clipped, f"no sat_16 clips on corner and random full-scale words (clipped parts by size: {clipped})")


# A second IDFT in plain integers, written from the text step by step

def rnd_int(v, s):
    return (v + (1 << (s - 1))) >> s if s > 0 else v << -s


def sat_int(v, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top, min(top, v))


def twiddle_int(j, size, start):
    r_m = ((1 << 32) + size // 2) // size
    angle = (j * r_m) % (1 << 32)
    quarter = ((angle + (1 << 29)) // (1 << 30)) % 4
    z = ((angle + (1 << 29)) % (1 << 30)) - (1 << 29)
    x, y = 16 * start, 0
    for i, step in enumerate(tm.ROTATION_ANGLES):
        d = 1 if z >= 0 else -1
        x, y, z = x - d * (y >> i), y + d * (x >> i), z - d * step
    tr, ti = rnd_int(x, 4), rnd_int(y, 4)
    for _ in range(quarter):
        tr, ti = -ti, tr
    return tr, ti


def guard_int(q):
    return 2 if q == 2 else 3 if q <= 5 else 4 if q <= 11 else 5


def bits_int(vectors):
    peak = max((max(abs(re), abs(im)) for vector in vectors for re, im in vector), default=0)
    return peak.bit_length()


class PanelIdft:
    """Steps a list of vectors (lists of (re, im)) of one panel together; sigma is the panel's scale."""

    def __init__(self, size):
        self.size = size

    def run(self, plan, vectors, sigma, last):
        if isinstance(plan, tm.Leaf):
            return self.leaf(plan.size, vectors, sigma, last)
        first, second, whole = plan.first.size, plan.second.size, plan.size
        if plan.kind == "ct":
            columns = [[vector[ks + second * kf] for kf in range(first)] for vector in vectors for ks in range(second)]
        else:
            columns = [[vector[(second * kf + first * ks) % whole] for kf in range(first)] for vector in vectors
                       for ks in range(second)]
        columns, sigma = self.run(plan.first, columns, sigma, False)
        rows = [[columns[v * second + ks][nf] for ks in range(second)] for v in range(len(vectors))
                for nf in range(first)]
        if plan.kind == "ct":
            for index, row in enumerate(rows):
                nf = index % first
                for ks, (re, im) in enumerate(row):
                    tr, ti = twiddle_int((nf * ks % whole) * (self.size // whole), self.size, tm.UNIT_START)
                    row[ks] = (sat_int(rnd_int(re * tr - im * ti, 15), 16), sat_int(rnd_int(re * ti + im * tr, 15), 16))
            sigma -= 1
        rows, sigma = self.run(plan.second, rows, sigma, last)
        out = []
        for v in range(len(vectors)):
            block = rows[v * first:(v + 1) * first]
            if plan.kind == "ct":
                out.append([block[n % first][n // first] for n in range(whole)])
            else:
                out.append([block[n % first][n % second] for n in range(whole)])
        return out, sigma

    def leaf(self, r, vectors, sigma, last):
        coefficients = [(int(np.floor(2 ** 14 * np.cos(2 * np.pi * t / r) + 0.5)),
                         int(np.floor(2 ** 14 * np.sin(2 * np.pi * t / r) + 0.5))) for t in range(r)]
        shift = bits_int(vectors) + guard_int(r)
        out = []
        for vector in vectors:
            sums = []
            for n in range(r):
                re = sum(a_re * coefficients[n * k % r][0] - a_im * coefficients[n * k % r][1]
                         for k, (a_re, a_im) in enumerate(vector))
                im = sum(a_re * coefficients[n * k % r][1] + a_im * coefficients[n * k % r][0]
                         for k, (a_re, a_im) in enumerate(vector))
                sums.append((re, im) if last else (rnd_int(re, shift), rnd_int(im, shift)))
            out.append(sums)
        return out, sigma + 14 if last else sigma + 14 - shift


def idft_int(words, prbs, x0, el):
    """x(n) of one data symbol from its words (a list of (re, im) by subcarrier k)."""
    m1, m2, first_text, second_text = tm.SIZES[prbs]
    size = 12 * prbs
    engine = PanelIdft(size)
    w = [[None] * m2 for _ in range(m1)]
    sigma_of = [0] * m1
    for start in range(0, m1, 16):
        group = range(start, min(start + 16, m1))
        vectors = [[words[k1 + m1 * k2] for k2 in range(m2)] for k1 in group]
        sigma = 0
        if first_text is not None:
            vectors, sigma = engine.run(tm.parse_plan(first_text), vectors, 0, False)
        for vector, k1 in zip(vectors, group):
            for n2, (re, im) in enumerate(vector):
                tr, ti = twiddle_int(n2 * k1 % size, size, x0)
                w[k1][n2] = (sat_int(rnd_int(re * tr - im * ti, 15), 16), sat_int(rnd_int(re * ti + im * tr, 15), 16))
            sigma_of[k1] = sigma + el - 15
    smin = min(sigma_of)
    x = [None] * size
    for n2 in range(m2):
        vector = [(rnd_int(w[k1][n2][0], sigma_of[k1] - smin), rnd_int(w[k1][n2][1], sigma_of[k1] - smin))
                  for k1 in range(m1)]
        (out,), sigma = engine.run(tm.parse_plan(second_text), [vector], smin, True)
        shift = sigma + 13
        for n1, (re, im) in enumerate(out):
            x[m2 * n1 + n2] = (sat_int(rnd_int(re, shift), 18), sat_int(rnd_int(im, shift), 18))
    return x


def idft_second_implementation():
    """The vectorized IDFT against the plain-integer one, bit for bit, for every size."""
    rng = rng_for("tp-model-idft-second-maple")
    differing = []
    for prbs in tm.SIZES:
        size = 12 * prbs
        lam = np.float32(10.0 ** rng.uniform(1.0, 4.5))
        lam_m, lam_c, x0, el = tm.twiddle_scale(lam, prbs)
        scale = rng.choice([300, 3000, 12000, 32767])
        words_re = np.clip(np.round(rng.standard_normal(size) * scale / 3), -32767, 32767).astype(np.int64)
        words_im = np.clip(np.round(rng.standard_normal(size) * scale / 3), -32767, 32767).astype(np.int64)
        result = tm.idft(words_re[None], words_im[None], prbs, x0, el)
        x = idft_int([(int(re), int(im)) for re, im in zip(words_re, words_im)], prbs, x0, el)
        same = (all(int(result.x_re[0, n]) == x[n][0] and int(result.x_im[0, n]) == x[n][1] for n in range(size)))
        if not same:
            differing.append(prbs)
    check(not differing, f"x(n) of the model equals the plain-integer IDFT for all 53 sizes (differ: {differing})")

    # The plain-integer twiddles against the model's, over every phase of the largest size
    phases = np.arange(3240)
    tw_re, tw_im = tm.twiddle(phases, 3240, 13972)
    check(all((int(tw_re[j]), int(tw_im[j])) == twiddle_int(j, 3240, 13972) for j in range(3240)),
          "every TW(j) of M = 3240 equals the plain-integer rotation")


# End to end against the double-precision reference

def phase1_stand_in(run_rows, received, erased):
    """Phase-1 words from the double-precision MMSE rows at the scale T1, rounded and saturated to 16 bits."""
    estimates = tp.equalize(run_rows, received, erased)
    scaled = estimates * float(tm.T1)
    words_re = np.clip(np.floor(scaled.real + 0.5), -tm.WORD_MAX, tm.WORD_MAX).astype(np.int64)
    words_im = np.clip(np.floor(scaled.imag + 0.5), -tm.WORD_MAX, tm.WORD_MAX).astype(np.int64)
    return words_re, words_im, estimates


def tp_job(rng, channel, snr_db, prbs, lanes, modulation, symbols, reuse=1):
    """A TP UE on lane 0 of every PRB beside lanes - 1 16-QAM layers; each drawn channel serves reuse PRBs."""
    drawn = tp.draw_channels(rng, channel, -(-prbs // reuse), lanes)
    channels = [drawn[p // reuse] for p in range(prbs)]
    variance = case_image.noise_profile({"snr_db": snr_db, "noise_spread_db": 4.0}, rng)
    hq, table, _ = tp.quantize_job(channels, variance, FULL_SCALE)
    sent = tp.draw_symbols(rng, modulation, prbs, symbols)
    received, clipped = [], 0
    for position, h in enumerate(hq):
        x = np.zeros((symbols, lanes, 12), complex)
        if lanes > 1:
            others = case_image.modulate(rng, 4, "16QAM", symbols * 12 * (lanes - 1))[0]
            x[:, 1:, :] = others.reshape(symbols, lanes - 1, 12)
        x[:, 0, :] = tp.prb_symbols(sent, position)
        y, count = tp.receive(rng, h, x, table)
        received.append(y)
        clipped += count
    a, rows, flags = [], [], []
    filters = {}
    for position, h in enumerate(hq):
        drawn_index = position // reuse
        if drawn_index not in filters:
            a_prb, w = tp.mmse(h, table)
            filters[drawn_index] = (a_prb[0], w[0], tp.erasures(h, table)[0])
        a.append(filters[drawn_index][0])
        rows.append(filters[drawn_index][1])
        flags.append(filters[drawn_index][2])
    return dict(sent=sent, received=received, clipped=clipped, a=np.array(a), rows=rows, flags=flags, hq=hq,
                table=table)


def run_model(job, qm, llr_scale, erased=None):
    prbs = len(job["rows"])
    erased = np.zeros(prbs, bool) if erased is None else erased
    words_re, words_im, estimates = phase1_stand_in(job["rows"], job["received"], erased)
    scalars = tm.exact_scalars(np.asarray(job["a"], np.float32), erased, qm, llr_scale)
    result = tm.phase2(words_re, words_im, scalars, erased, prbs)
    return result, estimates


def delivered_check(label, result, estimates, job, reference):
    x = result.idft.x_re + 1j * result.idft.x_im
    delivered = tp.delivered_sinr(x, job["sent"].time)
    float_path = tp.delivered_sinr(tp.transform_deprecode(estimates), job["sent"].time)
    se_db = float(db(1.0 + delivered.error_se))
    reported = float(db(float(result.scalars.sinr) / reference.sinr))
    deviation = float(db(delivered.sinr / reference.sinr))
    model_loss = float(db(float_path.sinr / delivered.sinr))
    print(f"      {label}: reference {db(reference.sinr):6.2f} dB, reported {reported:+.4f} dB, delivered "
          f"{deviation:+.3f} dB (se {se_db:.3f}), loss against the double-precision IDFT {model_loss:+.3f} dB, "
          f"sat_16 {result.idft.saturated}")
    check(abs(reported) <= LIMIT_DB, f"{label}: reported SINR within {LIMIT_DB} dB of the reference")
    check(se_db <= STANDARD_ERROR_LIMIT_DB, f"{label}: standard error {se_db:.3f} dB small enough to measure")
    check(abs(deviation) <= LIMIT_DB + SIGMAS * se_db,
          f"{label}: delivered SINR within {LIMIT_DB} dB (+{SIGMAS:g} se) of the reference")
    return deviation, model_loss


SIZES_END_TO_END = (1, 2, 3, 5, 25, 27, 64, 75, 128, 243, 270)
MODULATIONS = ("pi/2-BPSK", "QPSK", "16QAM", "64QAM", "256QAM")
CHANNELS = {"rayleigh": {"model": "rayleigh"}, "corr07": {"model": "exponential", "rho": 0.7}}


def end_to_end(channel_name, points):
    worst = (0.0, "")
    worst_loss = (0.0, "")
    for index, prbs in enumerate(SIZES_END_TO_END):
        for snr_db in points:
            modulation = MODULATIONS[(index + snr_db // 10) % len(MODULATIONS)]
            lanes = 1 if (index + snr_db // 10) % 2 == 0 else 4
            symbols = max(4, -(-SAMPLES_PER_RUN // (12 * prbs)))
            label = f"{channel_name} {snr_db:2} dB {prbs:3} PRBs {lanes} lanes {modulation}"
            rng = rng_for(f"tp-model-{channel_name}-{snr_db}db-{prbs}prb")
            job = tp_job(rng, CHANNELS[channel_name], snr_db, prbs, lanes, modulation, symbols,
                         reuse=max(1, prbs // 16))
            if job["clipped"] or any(flag != "0" for flag in job["flags"]):
                check(False, f"{label}: {job['clipped']} IQ parts clipped, erasure flags {set(job['flags'])}")
                continue
            qm = tp.MODULATIONS[modulation]
            result, estimates = run_model(job, qm, 65535)
            reference = tp.exact_reference(job["a"])
            deviation, loss = delivered_check(label, result, estimates, job, reference)
            worst = max(worst, (abs(deviation), label))
            worst_loss = max(worst_loss, (loss, label))
    print(f"      largest delivered deviation {worst[0]:.3f} dB ({worst[1]}), largest loss against the "
          f"double-precision IDFT {worst_loss[0]:.3f} dB ({worst_loss[1]})")


def end_to_end_rayleigh():
    end_to_end("rayleigh", (0, 10, 20))


def end_to_end_corr07():
    end_to_end("corr07", (0, 10, 20))


def end_to_end_rayleigh_30db():
    end_to_end("rayleigh", (30,))


def end_to_end_corr07_30db():
    end_to_end("corr07", (30,))


# Erased PRBs

def erased_prbs():
    """90 PRBs at 30 dB and 10 where two identical 16-QAM columns beside the TP layer erase it."""
    rng = rng_for("tp-model-erased-hawthorn")
    alone = {"model": "gram", "gram": "columns", "diag": 1000.0, "columns": [[1]]}
    beside = {"model": "gram", "gram": "columns", "diag": 1000.0, "columns": [[1, 0], [0, 1], [0, 1]]}
    blocks = [(alone, 40, 1, None), (beside, 10, 3, [0.0, 15.0, 15.0]), (alone, 50, 1, None)]
    channels, layouts = [], []
    for channel, prbs, lanes, gain_db in blocks:
        channels += tp.draw_channels(rng, channel, prbs, lanes, lane_gain_db=gain_db)
        layouts += [lanes] * prbs
    variance = case_image.noise_profile({"snr_db": 0.0}, rng)
    hq, table, _ = tp.quantize_job(channels, variance, FULL_SCALE / 4)
    symbols = 200
    sent = tp.draw_symbols(rng, "256QAM", 100, symbols)
    received, clipped = [], 0
    for position, (h, lanes) in enumerate(zip(hq, layouts)):
        x = np.zeros((symbols, lanes, 12), complex)
        if lanes == 3:
            x[:, 1:, :] = case_image.modulate(rng, 4, "16QAM", symbols * 24)[0].reshape(symbols, 2, 12)
        x[:, 0, :] = tp.prb_symbols(sent, position)
        y, count = tp.receive(rng, h, x, table)
        received.append(y)
        clipped += count
    check(clipped == 0, f"{clipped} IQ parts clipped")
    flags = [tp.erasures(h, table)[0] for h in hq]
    erased = np.array([flag == "1" for flag in flags])
    check(list(np.flatnonzero(erased)) == list(range(40, 50)) and "a" not in flags,
          "the reference's pivot rule erases the TP layer on PRBs 40 to 49 and no other")
    job = dict(sent=sent, received=received, a=np.array([tp.mmse(h, table)[0][0] for h in hq]),
               rows=[tp.mmse(h, table)[1][0] for h in hq])
    result, estimates = run_model(job, 8, 4096, erased)
    reference = tp.exact_reference(job["a"], erased)
    delivered_check("90 PRBs at 30 dB, 10 erased", result, estimates, job, reference)
    check(abs(db(float(result.scalars.sinr)) - 9.5) < 0.05, f"reported {db(float(result.scalars.sinr)):.3f} dB, "
          "about 9.5 dB and not the 30.5 dB of a(p) = 0")
    check(result.report.prb_count == 90 and result.report.re_count == 1200 * symbols,
          f"record counts 90 PRBs and {1200 * symbols} REs ({result.report.prb_count}, {result.report.re_count})")


def all_prbs_erased():
    """A UE with every PRB erased writes zero LLRs and a record of zeros, in exact and SSOR mode."""
    for prbs in (1, 25, 270):
        words = np.zeros((2, 12 * prbs), np.int64)
        erased = np.ones(prbs, bool)
        for mode in ("exact", "ssor"):
            for qm in (1, 2, 8):
                if mode == "exact":
                    scalars = tm.exact_scalars(np.full(prbs, 0.01, np.float32), erased, qm, 65535)
                else:
                    scalars = tm.ssor_scalars(np.full(prbs, 0.9, np.float32), np.full(prbs, 0.01, np.float32),
                                              erased, qm, 65535)
                result = tm.phase2(words, words, scalars, erased, prbs)
                record = result.report
                label = f"{prbs} PRBs {mode} Qm {qm}"
                check(np.all(result.llrs == 0) and result.llrs.size == 2 * 12 * prbs * qm,
                      f"{label}: {result.llrs.size} LLRs, all zero")
                check(float(scalars.sinr) == 0.0 and scalars.beta == 0,
                      f"{label}: SINR_TP {float(scalars.sinr):.3g} and beta_TP {scalars.beta} are zero")
                check(float(record.sinr) == 0.0 and float(record.mse) == 0.0 and record.re_count == 0
                      and record.prb_count == 0, f"{label}: record of zeros ({record})")


# LLR signs

def llr_signs():
    """Every LLR at high SINR carries the transmitted bit, in buffer order, for every modulation."""
    for modulation in MODULATIONS:
        qm = tp.MODULATIONS[modulation]
        for prbs in (5, 27):
            label = f"{modulation} {prbs} PRBs 30 dB"
            rng = rng_for(f"tp-model-signs-{modulation}-{prbs}")
            job = tp_job(rng, CHANNELS["rayleigh"], 30, prbs, 1, modulation, 40, reuse=1)
            result, _ = run_model(job, qm, 256)
            bits = job["sent"].bits.reshape(-1)
            check(result.llrs.size == bits.size, f"{label}: {result.llrs.size} LLRs for {bits.size} bits")
            wrong = int(np.sum((result.llrs > 0) != (bits == 0)) + np.sum(result.llrs == 0))
            saturated = float(np.mean(np.abs(result.llrs) == 127))
            check(wrong == 0, f"{label}: {wrong} LLRs of the wrong sign or zero ({saturated:.0%} at +-127, "
                              f"SINR {db(float(result.scalars.sinr)):.1f} dB, beta {result.scalars.beta})")
            check(result.report.re_count == bits.size // qm and result.report.prb_count == prbs,
                  f"{label}: record counts {result.report.re_count} REs and {result.report.prb_count} PRBs "
                  f"(mse {float(result.report.mse):.2e})")

    # Bits flipped in the transmitted codeword must show up as wrong signs
    rng = rng_for("tp-model-signs-flipped")
    job = tp_job(rng, CHANNELS["rayleigh"], 30, 5, 1, "16QAM", 8)
    result, _ = run_model(job, 4, 256)
    bits = job["sent"].bits.reshape(-1).copy()
    bits[::7] ^= 1
    wrong = int(np.sum((result.llrs > 0) != (bits == 0)))
    check(wrong == bits[::7].size, f"flipping every seventh bit gives {wrong} wrong signs ({bits[::7].size} flipped)")


def ssor_end_to_end(channel_name):
    """Phase 1 of the TP row in SSOR mode (two sweeps, omega 1.0) through phase 2, against the exact reference."""
    worst = (0.0, "")
    runs = [(prbs, snr_db) for prbs in (2, 25, 64) for snr_db in (0, 10, 20, 30)] + [(270, 30)]
    for index, (prbs, snr_db) in enumerate(runs):
        modulation = MODULATIONS[index % len(MODULATIONS)]
        qm = tp.MODULATIONS[modulation]
        lanes = 1 if index % 2 == 0 else 3
        symbols = max(4, -(-SAMPLES_PER_RUN // (12 * prbs)))
        label = f"SSOR {channel_name} {snr_db:2} dB {prbs:3} PRBs {lanes} lanes {modulation}"
        rng = rng_for(f"tp-model-ssor-{channel_name}-{snr_db}db-{prbs}prb")
        job = tp_job(rng, CHANNELS[channel_name], snr_db, prbs, lanes, modulation, symbols, reuse=max(1, prbs // 16))
        prb_words = [tm.phase1_ssor_prb(h, job["table"], y, [qm] + [4] * (lanes - 1), 0, 128, 2, 65535)
                     for h, y in zip(job["hq"], job["received"])]
        erased = np.array([prb.erased for prb in prb_words])
        words_re = np.concatenate([prb.words_re for prb in prb_words], axis=1)
        words_im = np.concatenate([prb.words_im for prb in prb_words], axis=1)
        scalars = tm.ssor_scalars([prb.gain for prb in prb_words], [prb.noise for prb in prb_words], erased, qm,
                                  65535)
        result = tm.phase2(words_re, words_im, scalars, erased, prbs)
        reference = tp.exact_reference(job["a"])
        x = result.idft.x_re + 1j * result.idft.x_im
        delivered = tp.delivered_sinr(x, job["sent"].time)
        words = tp.delivered_sinr(tp.transform_deprecode(words_re + 1j * words_im), job["sent"].time)
        se_db = float(db(1.0 + delivered.error_se))
        reported = float(db(float(scalars.sinr) / reference.sinr))
        deviation = float(db(delivered.sinr / reference.sinr))
        print(f"      {label}: reference {db(reference.sinr):6.2f} dB, reported {reported:+.3f} dB, delivered "
              f"{deviation:+.3f} dB (se {se_db:.3f}), phase-1 words alone {db(words.sinr / reference.sinr):+.3f} dB, "
              f"{int(np.sum(erased))} erased")
        check(not np.any(erased), f"{label}: no PRB erased")
        check(abs(reported) <= SSOR_LIMIT_DB, f"{label}: reported SINR within {SSOR_LIMIT_DB} dB of exact MMSE")
        check(abs(deviation) <= SSOR_LIMIT_DB + SIGMAS * se_db,
              f"{label}: delivered SINR within {SSOR_LIMIT_DB} dB (+{SIGMAS:g} se) of exact MMSE")
        worst = max(worst, (abs(deviation), label))
    print(f"      largest delivered deviation {worst[0]:.3f} dB ({worst[1]})")


def ssor_end_to_end_rayleigh():
    ssor_end_to_end("rayleigh")


def ssor_end_to_end_corr07():
    ssor_end_to_end("corr07")


def exact_phase1(points):
    """One-layer TP UEs in exact mode with phase 1 modelled bit for bit, a(p) from the reference model's factorization."""
    lib = noise_floor.load_model(ROOT / "build" / "gen" / "tp_model")
    worst = (0.0, "")
    for channel_name in CHANNELS:
        for prbs, modulation in ((1, "QPSK"), (25, "pi/2-BPSK"), (270, "256QAM")):
            for snr_db in points:
                qm = tp.MODULATIONS[modulation]
                symbols = max(4, -(-SAMPLES_PER_RUN // (12 * prbs)))
                label = f"exact phase 1 {channel_name} {snr_db:2} dB {prbs:3} PRBs {modulation}"
                rng = rng_for(f"tp-model-exact-phase1-{channel_name}-{snr_db}db-{prbs}prb")
                job = tp_job(rng, CHANNELS[channel_name], snr_db, prbs, 1, modulation, symbols,
                             reuse=max(1, prbs // 16))
                prb_words = [tm.phase1_exact_single_layer(lib, h, job["table"], y)
                             for h, y in zip(job["hq"], job["received"])]
                erased = np.array([prb.erased for prb in prb_words])
                a = np.array([prb.a for prb in prb_words], np.float32)
                words_re = np.concatenate([prb.words_re for prb in prb_words], axis=1)
                words_im = np.concatenate([prb.words_im for prb in prb_words], axis=1)
                scalars = tm.exact_scalars(a, erased, qm, 65535)
                result = tm.phase2(words_re, words_im, scalars, erased, prbs)
                reference = tp.exact_reference(job["a"])
                check(not np.any(erased), f"{label}: no PRB erased")
                check(np.max(np.abs(a / job["a"] - 1.0)) < 1e-3,
                      f"{label}: a(p) of the factorization within 0.1% of double precision")
                words = tp.delivered_sinr(tp.transform_deprecode(words_re + 1j * words_im), job["sent"].time)
                print(f"      {label}: phase-1 words alone {db(words.sinr / reference.sinr):+.3f} dB")
                estimates = (words_re + 1j * words_im) / float(tm.T1)
                deviation, _ = delivered_check(label, result, estimates, job, reference)
                worst = max(worst, (abs(deviation), label))
    print(f"      largest delivered deviation {worst[0]:.3f} dB ({worst[1]})")


def exact_phase1_0to20db():
    exact_phase1((0, 10, 20))


def exact_phase1_30db():
    exact_phase1((30,))


def llr_second_implementation():
    """LLRs and EVM samples of the model against the two-dimensional max-log rule on py3gpp's constellations."""
    rng = rng_for("tp-model-llr-second-rowan")
    for modulation in ("QPSK", "16QAM", "64QAM", "256QAM"):
        qm = tp.MODULATIONS[modulation]
        patterns = np.array(list(itertools.product((0, 1), repeat=qm)), np.int64)
        points = tp.map_bits(patterns.ravel(), modulation)
        spacing = float(np.min(np.abs(points.real)))
        levels = [(int(round(p.real / spacing)), int(round(p.imag / spacing))) for p in points]
        count = 400
        x_re = rng.integers(-131071, 131072, count) // rng.choice([1, 16, 256, 4096], count)
        x_im = rng.integers(-131071, 131072, count) // rng.choice([1, 16, 256, 4096], count)
        wrong_llrs = wrong_samples = 0
        for beta in (1, 7, 100, 4000, 131071, 262143):
            llrs, samples = tm.demap(x_re[None], x_im[None], beta, qm)
            for n in range(count):
                xi, xq = int(x_re[n]), int(x_im[n])
                distance = [(2 * xi - ti * beta) ** 2 + (2 * xq - tq * beta) ** 2 for ti, tq in levels]
                for b in range(qm):
                    ones = min(d for d, bits in zip(distance, patterns) if bits[b] == 1)
                    zeros = min(d for d, bits in zip(distance, patterns) if bits[b] == 0)
                    assert (ones - zeros) % (8 * beta) == 0
                    expected = max(-127, min(127, (ones - zeros) // (8 * beta)))
                    wrong_llrs += int(llrs[0, n, b]) != expected
                errors = []
                for value, axis in ((xi, 0), (xq, 1)):
                    candidates = sorted({level[axis] for level in levels}, key=lambda t: (abs(2 * value - t * beta),
                                                                                         abs(t)))
                    errors.append(min(63, 32 * abs(2 * value - candidates[0] * beta) // beta))
                wrong_samples += int(samples[0, n]) != errors[0] ** 2 + errors[1] ** 2
        check(wrong_llrs == 0 and wrong_samples == 0,
              f"{modulation}: {wrong_llrs} LLRs and {wrong_samples} EVM samples differ from the 2-D rule")

    # pi/2-BPSK: both bits of a sample against the rotated points of py3gpp
    x_re = rng.integers(-131071, 131072, 400) // 64
    x_im = rng.integers(-131071, 131072, 400) // 64
    zero = tp.map_bits(np.zeros(400, np.int64), "pi/2-BPSK")
    one = tp.map_bits(np.ones(400, np.int64), "pi/2-BPSK")
    beta = 5000
    llrs, samples = tm.demap(x_re[None], x_im[None], beta, 1)
    wrong = 0
    for n in range(400):
        xi, xq = int(x_re[n]), int(x_im[n])
        d0, d1 = ((2 * xi - round(p.real * np.sqrt(2)) * beta) ** 2 + (2 * xq - round(p.imag * np.sqrt(2)) * beta) ** 2
                  for p in (zero[n], one[n]))
        wrong += int(llrs[0, n, 0]) != max(-127, min(127, (d1 - d0) // (8 * beta)))
    check(wrong == 0, f"pi/2-BPSK: {wrong} of 400 LLRs differ from the rotated points' distances")


def ssor_scalars_match_exact():
    """For an exact inverse, g = 1 - a and v = a (1 - a) give the exact-mode scalars within a few ulps."""
    rng = rng_for("tp-model-ssor-birch")
    a = (10.0 ** -rng.uniform(0.5, 4.0, 60)).astype(np.float32)
    erased = np.zeros(60, bool)
    erased[7:11] = True
    exact = tm.exact_scalars(a, erased, 6, 1024)
    g = (1.0 - a.astype(np.float64)).astype(np.float32)
    v = (a.astype(np.float64) * (1.0 - a.astype(np.float64))).astype(np.float32)
    ssor = tm.ssor_scalars(g, v, erased, 6, 1024)
    reference = tp.ssor_reference(g.astype(np.float64), v.astype(np.float64), erased)
    print(f"      exact {db(float(exact.sinr)):.5f} dB, SSOR {db(float(ssor.sinr)):.5f} dB, double "
          f"{db(reference.sinr):.5f} dB")
    check(abs(db(float(ssor.sinr) / float(exact.sinr))) < 0.01, "SSOR-mode SINR_TP equals exact mode's within 0.01 dB")
    check(abs(db(float(ssor.sinr) / reference.sinr)) < 0.01, "SSOR-mode SINR_TP within 0.01 dB of double precision")
    check(abs(float(ssor.lam) / float(exact.lam) - 1.0) < 1e-3, "lambda_TP of both modes within 0.1%")


CASES = {
    "spec_examples": spec_examples,
    "tables": table_matches_documents,
    "idft_all_sizes": idft_all_sizes,
    "idft_no_saturation": idft_no_saturation,
    "idft_second_implementation": idft_second_implementation,
    "end_to_end_rayleigh": end_to_end_rayleigh,
    "end_to_end_corr07": end_to_end_corr07,
    "end_to_end_rayleigh_30db": end_to_end_rayleigh_30db,
    "end_to_end_corr07_30db": end_to_end_corr07_30db,
    "erased_prbs": erased_prbs,
    "all_prbs_erased": all_prbs_erased,
    "llr_signs": llr_signs,
    "llr_second_implementation": llr_second_implementation,
    "ssor_scalars": ssor_scalars_match_exact,
    "exact_phase1": exact_phase1_0to20db,
    "exact_phase1_30db": exact_phase1_30db,
    "ssor_end_to_end_rayleigh": ssor_end_to_end_rayleigh,
    "ssor_end_to_end_corr07": ssor_end_to_end_corr07,
}


def main():
    names = sys.argv[1:] or list(CASES)
    for name in names:
        if name not in CASES:
            sys.exit(f"unknown case {name}; cases: {' '.join(CASES)}")
        start = time.time()
        print(f"{name}:")
        CASES[name]()
        print(f"      {time.time() - start:.1f} s")
    if failures:
        print(f"{len(failures)} check(s) failed")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
