#!/usr/bin/env python3
"""Bit-accurate model of transform-precoding phase 2: UE scalars, the two IDFT passes, LLRs, EVM and report."""

import argparse
import ctypes
import re
import sys
from collections import namedtuple
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import noise_floor  # noqa: E402
import ssor_fixed  # noqa: E402
from ssor_fixed import f32, recip, rsqrt, shift_round, to_f32  # noqa: E402

SUBCARRIERS = 12
PANEL = 16
WORD_MAX = 32767
X_MAX = 131071
LLR_MAX = 127
BETA_MAX = (1 << 18) - 1
T1 = np.float32(2.0 ** 13)
KINV = f32(0x3F1B74EE)
UNIT_START = 9949
ONE = np.float32(1.0)
ZERO = np.float32(0.0)

# Modulation constants by Qm; pi/2-BPSK (Qm 1) takes QPSK's
C_Q = {q: f32(bits) for q, bits in ssor_fixed.C_Q.items()}
E_Q = {q: f32(bits) for q, bits in ssor_fixed.E_Q.items()}
DD_Q = {2: f32(0x3F000000), 4: f32(0x3DCCCCCD), 6: f32(0x3CC30C31), 8: f32(0x3BC0C0C1)}
LAMBDA_MAX = {2: f32(0x47B504F3), 4: f32(0x4786EC81), 6: f32(0x476D028C), 8: f32(0x475E85A9)}

ROTATION_ANGLES = (536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245,
                   2670163, 1335087, 667544, 333772, 166886, 83443, 41722, 20861)

# N: M1, M2, first-pass plan, second-pass plan
SIZES = {
    1: (12, 1, None, "12"), 2: (24, 1, None, "3 x 8"), 3: (36, 1, None, "6 * 6"), 4: (48, 1, None, "6 * 8"),
    5: (60, 1, None, "3 x 4 x 5"), 6: (12, 6, "6", "12"), 8: (16, 6, "6", "16"), 9: (9, 12, "12", "9"),
    10: (15, 8, "8", "15"), 12: (12, 12, "12", "12"), 15: (15, 12, "12", "15"), 16: (16, 12, "12", "16"),
    18: (9, 24, "3 x 8", "9"), 20: (15, 16, "16", "15"), 24: (12, 24, "3 x 8", "12"), 25: (15, 20, "4 x 5", "15"),
    27: (9, 36, "6 * 6", "9"), 30: (15, 24, "3 x 8", "15"), 32: (48, 8, "8", "6 * 8"), 36: (36, 12, "12", "6 * 6"),
    40: (30, 16, "16", "5 x 6"), 45: (36, 15, "15", "6 * 6"), 48: (36, 16, "16", "6 * 6"),
    50: (40, 15, "15", "5 x 8"), 54: (54, 12, "12", "3 * (3 * 6)"), 60: (48, 15, "15", "6 * 8"),
    64: (48, 16, "16", "6 * 8"), 72: (36, 24, "3 x 8", "6 * 6"), 75: (60, 15, "15", "3 x 4 x 5"),
    80: (60, 16, "16", "3 x 4 x 5"), 81: (36, 27, "3 * (3 * 3)", "6 * 6"), 90: (36, 30, "5 x 6", "6 * 6"),
    96: (48, 24, "3 x 8", "6 * 8"), 100: (30, 40, "5 x 8", "5 x 6"), 108: (54, 24, "3 x 8", "3 * (3 * 6)"),
    120: (48, 30, "5 x 6", "6 * 8"), 125: (50, 30, "5 x 6", "2 x (5 * 5)"), 128: (64, 24, "3 x 8", "8 * 8"),
    135: (54, 30, "5 x 6", "3 * (3 * 6)"), 144: (36, 48, "6 * 8", "6 * 6"), 150: (60, 30, "5 x 6", "3 x 4 x 5"),
    160: (48, 40, "5 x 8", "6 * 8"), 162: (54, 36, "6 * 6", "3 * (3 * 6)"), 180: (36, 60, "3 x 4 x 5", "6 * 6"),
    192: (48, 48, "6 * 8", "6 * 8"), 200: (60, 40, "5 x 8", "3 x 4 x 5"), 216: (54, 48, "6 * 8", "3 * (3 * 6)"),
    225: (45, 60, "3 x 4 x 5", "3 * (3 x 5)"), 240: (60, 48, "6 * 8", "3 x 4 x 5"),
    243: (54, 54, "3 * (3 * 6)", "3 * (3 * 6)"), 250: (50, 60, "3 x 4 x 5", "2 x (5 * 5)"),
    256: (48, 64, "8 * 8", "6 * 8"), 270: (54, 60, "3 x 4 x 5", "3 * (3 * 6)"),
}


def leaf_guard(q):
    if q == 2:
        return 2
    if q <= 5:
        return 3
    if q <= 11:
        return 4
    return 5


# Plans

Leaf = namedtuple("Leaf", "size")
Split = namedtuple("Split", "kind first second size")


def parse_plan(text):
    """Plan text of the specification's table. A chain of 'x' splits nests to the right, and '*' needs parentheses."""
    tokens = re.findall(r"\d+|[x*()]", text)
    position = 0

    def term():
        nonlocal position
        token = tokens[position]
        position += 1
        if token != "(":
            return Leaf(int(token))
        inner = chain()
        if position >= len(tokens) or tokens[position] != ")":
            raise ValueError(f"unbalanced plan {text}")
        position += 1
        return inner

    def chain():
        nonlocal position
        parts = [term()]
        kinds = []
        while position < len(tokens) and tokens[position] in ("x", "*"):
            kinds.append(tokens[position])
            position += 1
            parts.append(term())
        if len(set(kinds)) > 1 or kinds.count("*") > 1:
            raise ValueError(f"plan {text} needs parentheses")
        plan = parts[-1]
        for part in reversed(parts[:-1]):
            plan = Split("pfa" if kinds[0] == "x" else "ct", part, plan, part.size * plan.size)
        return plan

    plan = chain()
    if position != len(tokens):
        raise ValueError(f"trailing text in plan {text}")
    return plan


def plan_steps(plan):
    """The step names of a plan in order, for printing."""
    if isinstance(plan, Leaf):
        return [f"leaf {plan.size}"]
    middle = ["twiddle"] if plan.kind == "ct" else []
    return plan_steps(plan.first) + middle + plan_steps(plan.second)


def leaf_coefficients(r):
    t = np.arange(r)
    angle = 2.0 * np.pi * (np.outer(t, t) % r) / r
    return (np.floor(2.0 ** 14 * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(2.0 ** 14 * np.sin(angle) + 0.5).astype(np.int64))


# Twiddle generator

def rotation_constant(size):
    return ((1 << 32) + size // 2) // size


def twiddle(phase, size, start):
    """(re, im) of the rotation of (start, 0) by 2 pi phase / size, for integer phase indices below size."""
    phase = np.asarray(phase, np.int64)
    assert np.all((phase >= 0) & (phase < size)), "phase index outside 0..M-1"
    angle = (phase * rotation_constant(size)) & 0xFFFFFFFF
    quarter = ((angle + (1 << 29)) >> 30) & 3
    z = ((angle + (1 << 29)) & ((1 << 30) - 1)) - (1 << 29)
    x = np.broadcast_to(np.asarray(start, np.int64) * 16, phase.shape).copy()
    y = np.zeros_like(x)
    for i, step in enumerate(ROTATION_ANGLES):
        d = np.where(z >= 0, 1, -1)
        x, y, z = x - d * (y >> i), y + d * (x >> i), z - d * step
    assert np.all(np.abs(x) < (1 << 19)) and np.all(np.abs(y) < (1 << 19)), "rotation outside 20 bits"
    tr = shift_round(x, 4)
    ti = shift_round(y, 4)
    for turn in range(1, 4):
        move = quarter >= turn
        tr, ti = np.where(move, -ti, tr), np.where(move, tr, ti)
    return tr, ti


# Scalars

Scalars = namedtuple("Scalars", "mode qm sinr mubar lam beta lam_m lam_c x0 el abar npi")


def table_qm(qm):
    return 2 if qm == 1 else qm


def fixed_start(lam_c):
    """x0 and eL of a binary32 lam_c: x0 in [2^13, 2^14) with lam_c = x0 * 2^-eL up to rounding."""
    lam_c = np.float32(lam_c)
    if lam_c == 0:
        return 0, 0
    p = int(ssor_fixed.exponent_of(lam_c))
    x0 = int(np.floor(np.ldexp(np.float64(lam_c), 13 - p) + 0.5))
    el = 13 - p
    if x0 == 1 << 14:
        x0, el = 1 << 13, 12 - p
    return x0, el


def finish_scalars(mode, qm, prbs, llr_scale, mubar, ratio, sinr, abar=None, npi=None):
    key = table_qm(qm)
    k = np.float32(C_Q[key] * np.float32(llr_scale / 256.0))
    lam = np.float32(k * ratio)
    lam = min(lam, LAMBDA_MAX[key])
    beta = min(BETA_MAX, int(np.floor(np.float64(np.float32(np.float32(lam * mubar) * E_Q[key])) + 0.5)))
    lam_m, lam_c, x0, el = twiddle_scale(lam, prbs)
    return Scalars(mode, qm, np.float32(sinr), np.float32(mubar), np.float32(lam), beta, lam_m, lam_c, x0, el, abar,
                   npi)


def twiddle_scale(lam, prbs):
    """lam_m, lam_c and the start x0 with its exponent eL of the UE's twiddles."""
    lam_m = np.float32(np.float32(lam) * rsqrt(to_f32(SUBCARRIERS * prbs)))
    lam_c = np.float32(lam_m * KINV)
    x0, el = fixed_start(lam_c)
    return lam_m, lam_c, x0, el


def exact_scalars(a, erased, qm, llr_scale):
    """Scalars of exact mode from the binary32 a(p) of every PRB of the UE in ascending order."""
    a = np.asarray(a, np.float32)
    erased = np.asarray(erased, bool)
    prbs = a.size
    asum = ZERO
    for value, gone in zip(a, erased):
        asum = np.float32(asum + (ONE if gone else value))
    rn = np.float32(recip(to_f32(prbs)))
    abar = min(np.float32(asum * rn), ONE)
    mubar = np.float32(ONE - abar)
    ra = np.float32(recip(abar))
    sinr = np.float32(mubar * ra)
    return finish_scalars("exact", qm, prbs, llr_scale, mubar, ra, sinr, abar=abar)


def ssor_scalars(g, v, erased, qm, llr_scale):
    """Scalars of SSOR mode from the binary32 g(p) and v(p) of every PRB of the UE in ascending order."""
    g = np.asarray(g, np.float32)
    v = np.asarray(v, np.float32)
    erased = np.asarray(erased, bool)
    prbs = g.size
    gsum = qsum = vsum = ZERO
    for gain, noise, gone in zip(g, v, erased):
        if gone:
            gain = noise = ZERO
        gsum = np.float32(gsum + gain)
        qsum = np.float32(qsum + np.float32(gain * gain))
        vsum = np.float32(vsum + noise)
    rn = np.float32(recip(to_f32(prbs)))
    mubar = np.float32(gsum * rn)
    spread = max(ZERO, np.float32(np.float32(qsum * rn) - np.float32(mubar * mubar)))
    npi = np.float32(np.float32(vsum * rn) + spread)
    gr = np.float32(mubar * np.float32(recip(npi)))
    sinr = np.float32(mubar * gr)
    return finish_scalars("ssor", qm, prbs, llr_scale, mubar, gr, sinr, npi=npi)


# IDFT steps
#
# A block is (re, im) of shape (scales, ..., length) with one sigma per entry of the first axis, which is a panel of
# sixteen k1 in the first pass and one n2 in the second. A leaf step takes its bit length over all other axes.

class Block:
    def __init__(self, re, im, sigma):
        self.re = re
        self.im = im
        self.sigma = sigma

    def panel_axes(self):
        return tuple(range(1, self.re.ndim))


def expand(values, ndim):
    return values.reshape(values.shape + (1,) * (ndim - values.ndim))


class Counters:
    """Saturations and one record per rounding step, from which the error bound of the IDFT is formed."""

    def __init__(self):
        self.saturated = 0
        self.steps = []
        self.records = []
        self.before_twiddle = True

    def record(self, kind, size, sigma, elements, excess=None):
        sigma = np.asarray(sigma, np.int64).ravel()
        excess = np.zeros(sigma.shape) if excess is None else np.asarray(excess, np.float64).ravel()
        self.records.append(Record(kind, size, sigma, elements, self.before_twiddle, excess))


def leaf_step(block, r, last, counters):
    c_re, c_im = leaf_coefficients(r)
    u_re = block.re @ c_re.T - block.im @ c_im.T
    u_im = block.re @ c_im.T + block.im @ c_re.T
    elements = int(np.prod(block.re.shape[1:]))
    if last:
        counters.steps.append(f"leaf {r} exact")
        counters.record("exact leaf", r, block.sigma + 14, elements)
        return Block(u_re, u_im, block.sigma + 14)
    magnitude = np.maximum(np.abs(block.re), np.abs(block.im)).max(axis=block.panel_axes())
    length = ssor_fixed.bit_length(magnitude)
    shift = length + leaf_guard(r)
    shaped = expand(shift, block.re.ndim)
    out_re = shift_round(u_re, shaped)
    out_im = shift_round(u_im, shaped)
    assert np.all(np.abs(out_re) <= 1 << 14) and np.all(np.abs(out_im) <= 1 << 14), "leaf output above 2^14"
    counters.steps.append(f"leaf {r}")
    counters.record("leaf", r, block.sigma + 14 - shift, elements)
    return Block(out_re, out_im, block.sigma + 14 - shift)


def twiddle_product(block, tw_re, tw_im, counters):
    p_re = block.re * tw_re - block.im * tw_im
    p_im = block.re * tw_im + block.im * tw_re
    out_re = shift_round(p_re, 15)
    out_im = shift_round(p_im, 15)
    counters.saturated += int(np.sum(np.abs(out_re) > WORD_MAX) + np.sum(np.abs(out_im) > WORD_MAX))
    clipped_re = ssor_fixed.sat16(out_re)
    clipped_im = ssor_fixed.sat16(out_im)
    excess = np.sum((out_re - clipped_re).astype(np.float64) ** 2 + (out_im - clipped_im).astype(np.float64) ** 2,
                    axis=-1)
    return clipped_re, clipped_im, excess


def run_plan(plan, block, size, last, counters):
    """Transforms the last axis of the block by the plan; size is the UE's M, which sets the twiddle phases."""
    if isinstance(plan, Leaf):
        return leaf_step(block, plan.size, last, counters)
    first, second = plan.first.size, plan.second.size
    lead = block.re.shape[:-1]
    if plan.kind == "ct":
        # a(ks + S kf) as an F x S grid, columns transformed first
        grid = Block(block.re.reshape(lead + (first, second)), block.im.reshape(lead + (first, second)),
                     block.sigma)
        columns = Block(np.swapaxes(grid.re, -1, -2), np.swapaxes(grid.im, -1, -2), grid.sigma)
        columns = run_plan(plan.first, columns, size, False, counters)
        grid = Block(np.swapaxes(columns.re, -1, -2), np.swapaxes(columns.im, -1, -2), columns.sigma)
        nf = np.arange(first)[:, None]
        ks = np.arange(second)[None, :]
        phase = (nf * ks % plan.size) * (size // plan.size)
        tw_re, tw_im = twiddle(phase, size, UNIT_START)
        re_out, im_out, excess = twiddle_product(grid, tw_re, tw_im, counters)
        counters.steps.append("twiddle")
        counters.record("twiddle", 1, grid.sigma - 1, int(np.prod(grid.re.shape[1:])),
                        excess.reshape(excess.shape[0], -1).sum(axis=1))
        grid = Block(re_out, im_out, grid.sigma - 1)
        grid = run_plan(plan.second, grid, size, last, counters)
        # row nf, column ns is output F ns + nf
        return Block(np.swapaxes(grid.re, -1, -2).reshape(lead + (plan.size,)),
                     np.swapaxes(grid.im, -1, -2).reshape(lead + (plan.size,)), grid.sigma)

    kf = np.arange(first)[:, None]
    ks = np.arange(second)[None, :]
    gather = (second * kf + first * ks) % plan.size
    grid = Block(block.re[..., gather], block.im[..., gather], block.sigma)
    columns = Block(np.swapaxes(grid.re, -1, -2), np.swapaxes(grid.im, -1, -2), grid.sigma)
    columns = run_plan(plan.first, columns, size, False, counters)
    grid = Block(np.swapaxes(columns.re, -1, -2), np.swapaxes(columns.im, -1, -2), columns.sigma)
    grid = run_plan(plan.second, grid, size, last, counters)
    n = np.arange(plan.size)
    return Block(grid.re[..., n % first, n % second], grid.im[..., n % first, n % second], grid.sigma)


def panels(re, im, width):
    """(symbols, vectors, length) into (symbols * groups, width, length), the last group padded with zero vectors."""
    symbols, vectors, length = re.shape
    groups = -(-vectors // width)
    pad = groups * width - vectors
    shape = (symbols * groups, width, length)
    re = np.concatenate([re, np.zeros((symbols, pad, length), np.int64)], axis=1).reshape(shape)
    im = np.concatenate([im, np.zeros((symbols, pad, length), np.int64)], axis=1).reshape(shape)
    return re, im, groups


def unpanel(values, symbols, vectors):
    return values.reshape(symbols, -1, values.shape[-1])[:, :vectors]


Idft = namedtuple("Idft", "x_re x_im shift sigma_first intermediate saturated steps records")
Idft.__doc__ = """x(n) by data symbol and time index, S of every second-pass vector, sigma of every first-pass panel,
the first pass's w(k1, n2) words, the number of sat_16 that clipped, the step names of the two passes and one
Record per step."""
Record = namedtuple("Record", "kind size sigma elements before_twiddle excess")
Record.__doc__ = """A step's sigma after it, one entry per group of `elements` values (2^20 where a group is not
rounded), whether it comes before the UE's twiddle, and the energy that sat_16 took off each group."""


def idft(words_re, words_im, prbs, x0, el):
    """Phase 2 of a TP UE over prbs PRBs from its phase-1 words (data symbol, allocation subcarrier k)."""
    m1, m2, first_text, second_text = SIZES[prbs]
    size = SUBCARRIERS * prbs
    words_re = np.atleast_2d(np.asarray(words_re, np.int64))
    words_im = np.atleast_2d(np.asarray(words_im, np.int64))
    symbols = words_re.shape[0]
    assert words_re.shape == (symbols, size), f"expected {size} words per data symbol"
    assert np.all(np.abs(words_re) <= WORD_MAX) and np.all(np.abs(words_im) <= WORD_MAX), "words beyond 16 bits"
    counters = Counters()
    n2 = np.arange(m2)
    k1 = np.arange(m1)
    tw_re, tw_im = twiddle(np.outer(k1, n2) % size, size, x0)

    # First pass: vector k1 holds q(k1 + M1 k2) over k2
    q_re = np.swapaxes(words_re.reshape(symbols, m2, m1), 1, 2)
    q_im = np.swapaxes(words_im.reshape(symbols, m2, m1), 1, 2)
    if first_text is None:
        w_re, w_im, excess = twiddle_product(Block(q_re, q_im, 0), tw_re[None], tw_im[None], counters)
        counters.steps.append("twiddle TW")
        sigma_rows = np.full((symbols, m1), el - 15, np.int64)
        counters.record("UE twiddle", 1, sigma_rows, m2, excess)
        counters.before_twiddle = False
        sigma_first = sigma_rows[:, :1]
        intermediate = None
    else:
        re, im, groups = panels(q_re, q_im, PANEL)
        block = run_plan(parse_plan(first_text), Block(re, im, np.zeros(symbols * groups, np.int64)), size, False,
                         counters)
        y_re = unpanel(block.re, symbols, m1)
        y_im = unpanel(block.im, symbols, m1)
        w_re, w_im, excess = twiddle_product(Block(y_re, y_im, 0), tw_re[None], tw_im[None], counters)
        counters.steps.append("twiddle TW")
        sigma_first = (block.sigma + el - 15).reshape(symbols, groups)
        sigma_rows = np.repeat(sigma_first, PANEL, axis=1)[:, :m1]
        counters.record("UE twiddle", 1, sigma_rows, m2, excess)
        counters.before_twiddle = False
        intermediate = (w_re, w_im)

    # Second pass: vector n2 holds w(k1, n2) over k1, aligned to the smallest sigma of the symbol, and has a scale
    # of its own
    smin = sigma_first.min(axis=1)
    align = (sigma_rows - smin[:, None])[:, :, None]
    counters.record("alignment", 1, np.where(align[:, :, 0] > 0, smin[:, None], 1 << 20), m2)
    v_re = np.swapaxes(shift_round(w_re, align), 1, 2)
    v_im = np.swapaxes(shift_round(w_im, align), 1, 2)
    re, im, groups = panels(v_re, v_im, 1)
    block = run_plan(parse_plan(second_text), Block(re, im, np.repeat(smin, groups)), size, True, counters)
    shift = block.sigma + 13
    shaped = expand(shift, block.re.ndim)
    # Any nonzero acc saturates from S = -18 on, so the left shift is cut at 24 to stay inside int64
    shaped = np.clip(shaped, -24, 62)
    x_re = np.clip(shift_round(block.re, shaped), -X_MAX, X_MAX)
    x_im = np.clip(shift_round(block.im, shaped), -X_MAX, X_MAX)

    # Output n = M2 n1 + n2
    x_re = np.swapaxes(unpanel(x_re, symbols, m2), 1, 2).reshape(symbols, size)
    x_im = np.swapaxes(unpanel(x_im, symbols, m2), 1, 2).reshape(symbols, size)
    return Idft(x_re, x_im, shift.reshape(symbols, groups), sigma_first, intermediate, counters.saturated,
                counters.steps, counters.records)


# LLRs and EVM

def axis_levels(qm):
    """Odd levels of one axis and the bits (b0, b2, ... for I) that TS 38.211 section 5.1 gives each."""
    bits = qm // 2
    labels = np.array([[(value >> (bits - 1 - b)) & 1 for b in range(bits)] for value in range(1 << bits)],
                      np.int64)
    sign = 1 - 2 * labels
    level = sign[:, bits - 1]
    for b in reversed(range(bits - 1)):
        level = sign[:, b] * ((1 << (bits - 1 - b)) - level)
    assert sorted(level) == list(range(1 - (1 << bits), 1 << bits, 2)), f"levels of Qm {qm}"
    return level, labels


def axis_llrs(x, beta, qm):
    """Max-log LLRs of one axis (..., qm/2), with the metric t^2 beta - 4 t x over the levels."""
    level, labels = axis_levels(qm)
    x = np.asarray(x, np.int64)[..., None]
    metric = level * level * beta - 4 * level * x
    out = []
    for b in range(qm // 2):
        ones = np.where(labels[:, b] == 1, metric, np.iinfo(np.int64).max).min(axis=-1)
        zeros = np.where(labels[:, b] == 0, metric, np.iinfo(np.int64).max).min(axis=-1)
        difference = ones - zeros
        assert np.all(difference % 8 == 0)
        out.append(np.clip(difference // 8, -LLR_MAX, LLR_MAX))
    return np.stack(out, axis=-1)


def nearest_level(x, beta, qm):
    """Odd level nearest to 2x / beta, a tie going to the smaller magnitude."""
    top = (1 << (qm // 2)) - 1
    u = 2.0 * np.asarray(x, np.float64) / beta
    t = 2.0 * np.floor(u / 2.0) + 1.0
    # On a positive even u the level below is as near as t, and smaller
    t = np.where((u > 0) & (u == t - 1.0), t - 2.0, t)
    return np.clip(t, -top, top).astype(np.int64)


def evm_axis(x, level, beta):
    e2 = 2 * np.asarray(x, np.int64) - level * beta
    return np.minimum(63, (32 * np.abs(e2)) // beta)


def demap(x_re, x_im, beta, qm):
    """LLR bytes (data symbol, n, Qm) in TS 38.211 bit order, and the EVM samples (None when beta is 0)."""
    x_re = np.asarray(x_re, np.int64)
    x_im = np.asarray(x_im, np.int64)
    if qm == 1:
        odd = (np.arange(x_re.shape[-1]) % 2 == 1)[None, :]
        w = np.where(odd, x_im - x_re, x_re + x_im)
        llrs = np.clip(w, -LLR_MAX, LLR_MAX)[..., None]
        if beta == 0:
            return llrs, None
        sign = np.where(w >= 0, 1, -1)
        t_re = np.where(odd, -sign, sign)
        t_im = sign
        samples = evm_axis(x_re, t_re, beta) ** 2 + evm_axis(x_im, t_im, beta) ** 2
        return llrs, samples
    llr_i = axis_llrs(x_re, beta, qm)
    llr_q = axis_llrs(x_im, beta, qm)
    llrs = np.stack([llr_i, llr_q], axis=-1).reshape(x_re.shape + (qm,))
    if beta == 0:
        return llrs, None
    samples = (evm_axis(x_re, nearest_level(x_re, beta, qm), beta) ** 2
               + evm_axis(x_im, nearest_level(x_im, beta, qm), beta) ** 2)
    return llrs, samples


Report = namedtuple("Report", "sinr mse re_count prb_count")


def report(scalars, samples, erased):
    kept = int(np.sum(~np.asarray(erased, bool)))
    if samples is None:
        return Report(scalars.sinr, ZERO, 0, kept)
    count = int(samples.size)
    esum = int(np.sum(samples))
    dd = DD_Q[table_qm(scalars.qm)]
    mse = np.float32(np.float32(to_f32(esum) * dd) * recip(np.float32(to_f32(count) * np.float32(1024.0))))
    return Report(scalars.sinr, mse, count, kept)


# Phase 1 in SSOR mode

Phase1 = namedtuple("Phase1", "words_re words_im gain noise erased")
Phase1.__doc__ = """Phase-1 words of the TP layer (data symbol, subcarrier of the PRB) and its g, v and erased flag."""


def tile_exponent(re, im):
    high = max(int(np.max(re)), int(np.max(im)))
    low = min(int(np.min(re)), int(np.min(im)))
    for n in range(15, 0, -1):
        if high << n <= WORD_MAX and low << n >= -32768:
            return n
    return 0


def phase1_ssor_prb(h, table, iq, qm, lane, omega, sweeps, llr_scale, port_mask=0xFFFFFFFF):
    """One PRB of a TP job in SSOR mode: the TP layer's row of M at the scale T1, its weights and its apply.

    h is the quantized channel (ports x layers), iq the quantized samples (data symbol x subcarrier x port) and qm
    the modulation of every layer (the TP lane's entry is not used)."""
    enabled = np.array([(port_mask >> p) & 1 for p in range(32)], bool)
    layers = h.shape[1]
    h_re = np.where(enabled[:, None], np.real(h), 0).astype(np.int64)
    h_im = np.where(enabled[:, None], np.imag(h), 0).astype(np.int64)
    wp, kmin = noise_floor.whitening(table, port_mask)
    eh = tile_exponent(h_re, h_im)

    # Whitened channel, column shifts and Gram
    hw_re = ssor_fixed.sat16(shift_round((h_re << eh) * wp[:, None], 15))
    hw_im = ssor_fixed.sat16(shift_round((h_im << eh) * wp[:, None], 15))
    shifts = ssor_fixed.column_shifts(hw_re, hw_im, layers)
    gram_re = np.zeros((8, 8), np.int64)
    gram_im = np.zeros((8, 8), np.int64)
    gram_re[:layers, :layers] = hw_re.T @ hw_re + hw_im.T @ hw_im
    gram_im[:layers, :layers] = hw_re.T @ hw_im - hw_im.T @ hw_re
    qms = np.full(8, 2, np.int64)
    qms[:layers] = [table_qm(q) for q in qm]
    exponent = eh + kmin
    out = ssor_fixed.ssor_batch(gram_re[None], gram_im[None], [exponent], [layers], qms[None], omega, sweeps,
                                llr_scale, shifts[None], keep=True)

    # Rows of M with T1 in place of lambda on the TP lane
    mask = (np.arange(8) < layers)[None]
    r16 = out["r16"]
    r_f = to_f32(r16)
    lam = np.asarray(out["lam"], np.float32).copy()
    erased = bool(out["erased"][0, lane])
    lam[0, lane] = ZERO if erased else T1
    rdiag = ssor_fixed.diagonal(r16, 21, mask)
    pr = ssor_fixed.normalize(ssor_fixed.product(out["p"], rdiag))
    c = (lam * r_f).astype(np.float32)
    c_exp = ssor_fixed.exponent_of(c)
    c_mant = np.floor(ssor_fixed.scale2(c, 14 - c_exp).astype(np.float64) + 0.5).astype(np.int64)
    carry = c_mant == (1 << 15)
    c_mant = np.where(carry, 1 << 14, c_mant)
    c_exp = c_exp + carry
    c_mant = np.where(c > 0, c_mant, 0)
    row_e = np.where(c > 0, 14 - c_exp, 0)
    m_exact = ssor_fixed.product(ssor_fixed.diagonal(c_mant, row_e, mask), pr)
    two_e = 2 * exponent
    shift = out["shift"]
    m_e = m_exact.e + 21 - two_e + shift[:, :, None] + shift[:, None, :] + shifts[None, None, :]
    m = ssor_fixed.normalize(ssor_fixed.Exact(m_exact.re, m_exact.im, m_e), per_row=True)
    m_re = m.re[0, lane, :layers]
    m_im = m.im[0, lane, :layers]
    em = int(m.e[0, lane, 0])
    words_re, words_im = apply_row(m_re, m_im, em, hw_re, hw_im, shifts[:layers], wp, eh, kmin, iq, enabled)
    if erased:
        words_re[:] = 0
        words_im[:] = 0
    gain = ZERO if erased else np.float32(out["gain"][0, lane])
    noise = ZERO if erased else np.float32(out["noise"][0, lane])
    return Phase1(words_re, words_im, gain, noise, erased)


def apply_row(m_re, m_im, em, hw_re, hw_im, shifts, wp, eh, kmin, iq, enabled):
    """Phase-1 words of one row of M16 with its exponent: weights Wm = M16 conj(Hw 2^c), W16, Wc and the apply."""
    col_re = hw_re << shifts[None, :]
    col_im = hw_im << shifts[None, :]
    wm_re = col_re @ m_re + col_im @ m_im
    wm_im = col_re @ m_im - col_im @ m_re
    peak = int(max(np.max(np.abs(wm_re)), np.max(np.abs(wm_im))))
    sw = max(0, peak.bit_length() - 15)
    w16_re = ssor_fixed.sat16(shift_round(wm_re, sw))
    w16_im = ssor_fixed.sat16(shift_round(wm_im, sw))
    wc_re = ssor_fixed.sat16(shift_round(w16_re * wp, 15))
    wc_im = ssor_fixed.sat16(shift_round(w16_im * wp, 15))

    y_re = np.where(enabled, np.real(iq), 0).astype(np.int64)
    y_im = np.where(enabled, np.imag(iq), 0).astype(np.int64)
    words_re = np.zeros(iq.shape[:2], np.int64)
    words_im = np.zeros(iq.shape[:2], np.int64)
    for symbol in range(iq.shape[0]):
        ey = tile_exponent(y_re[symbol], y_im[symbol])
        ym_re = y_re[symbol] << ey
        ym_im = y_im[symbol] << ey
        acc_re = ym_re @ wc_re - ym_im @ wc_im
        acc_im = ym_re @ wc_im + ym_im @ wc_re
        total = min(max(em + eh + 2 * kmin + ey - sw, -24), 62)
        words_re[symbol] = ssor_fixed.sat16(np.clip(shift_round(acc_re, total), -X_MAX, X_MAX))
        words_im[symbol] = ssor_fixed.sat16(np.clip(shift_round(acc_im, total), -X_MAX, X_MAX))
    return words_re, words_im


# Phase 1 in exact mode, one-layer PRBs

Phase1Exact = namedtuple("Phase1Exact", "words_re words_im a erased")


def phase1_exact_single_layer(lib, h, table, iq, port_mask=0xFFFFFFFF):
    """One PRB that carries the TP layer alone, in exact mode: a(p) from the reference model's factorization of
    dv/model (loaded by noise_floor.load_model), then M_00 = T1 a(p) as the row's only entry."""
    enabled = np.array([(port_mask >> p) & 1 for p in range(32)], bool)
    h_re = np.where(enabled[:, None], np.real(h), 0).astype(np.int64)
    h_im = np.where(enabled[:, None], np.imag(h), 0).astype(np.int64)
    assert h_re.shape == (32, 1), "phase 1 in exact mode is modelled for one-layer PRBs only"
    wp, kmin = noise_floor.whitening(table, port_mask)
    eh = tile_exponent(h_re, h_im)
    hw_re = ssor_fixed.sat16(shift_round((h_re << eh) * wp[:, None], 15))
    hw_im = ssor_fixed.sat16(shift_round((h_im << eh) * wp[:, None], 15))
    shifts = ssor_fixed.column_shifts(hw_re, hw_im, 1)[:1]
    gram = ((noise_floor.Cint * 8) * 8)()
    gram[0][0].re = int(np.sum(hw_re * hw_re + hw_im * hw_im))
    col_shift = (ctypes.c_int * 8)(*[int(shifts[0])] + [0] * 7)
    qms = (ctypes.c_int * 8)(*([2] * 8))
    ldl = noise_floor.LdlOut()
    lib.smo_ldl_prb(1, gram, eh + kmin, col_shift, qms, ctypes.c_uint16(256), ctypes.byref(ldl))
    erased = bool(ldl.erased[0])
    a = np.float32(ldl.a[0])
    words_re = np.zeros(iq.shape[:2], np.int64)
    words_im = np.zeros(iq.shape[:2], np.int64)
    if erased:
        return Phase1Exact(words_re, words_im, ONE, True)

    # M_00 = fp(T1 a) is a power of two times a, so its 16-bit mantissa is a's, rounded half away from zero
    m00 = np.float32(T1 * a)
    em = 14 - (int(ssor_fixed.exponent_of(m00)) - int(shifts[0]))
    m16 = min(WORD_MAX, int(np.floor(np.ldexp(np.float64(m00), em - int(shifts[0])) + 0.5)))
    words_re, words_im = apply_row(np.array([m16]), np.array([0]), em, hw_re, hw_im, shifts, wp, eh, kmin, iq,
                                   enabled)
    return Phase1Exact(words_re, words_im, a, False)


# Scratch layout and the whole UE

def scratch_bytes_per_symbol(prbs):
    m1, m2 = SIZES[prbs][:2]
    return 64 * m2 * (-(-m1 // PANEL))


def scratch_offset(prbs, symbol, k):
    """Byte offset of the phase-1 word of subcarrier k in data symbol l from the start of the UE's area."""
    m1, m2 = SIZES[prbs][:2]
    k1, k2 = k % m1, k // m1
    return symbol * scratch_bytes_per_symbol(prbs) + 64 * (m2 * (k1 // PANEL) + k2) + 4 * (k1 % PANEL)


def scratch_area(words_re, words_im, transform, prbs):
    """The UE's scratch area after phase 2 as bytes, with a mask of the bytes the block writes.

    The first half holds the phase-1 words, the second the first pass's w(k1, n2) when M2 > 1. Places of k1 at or
    above M1 in the last group are never written, and neither is the intermediate half when M2 = 1."""
    m1, m2 = SIZES[prbs][:2]
    symbols = np.atleast_2d(words_re).shape[0]
    height = scratch_bytes_per_symbol(prbs)
    area = np.zeros(2 * symbols * height, np.uint8)
    written = np.zeros(2 * symbols * height, bool)
    halves = [(np.atleast_2d(words_re), np.atleast_2d(words_im))]
    if transform.intermediate is not None:
        w_re, w_im = transform.intermediate
        halves.append((np.swapaxes(w_re, 1, 2).reshape(symbols, -1), np.swapaxes(w_im, 1, 2).reshape(symbols, -1)))
    k = np.arange(m1 * m2)
    for half, (part_re, part_im) in enumerate(halves):
        for symbol in range(symbols):
            base = half * symbols * height + scratch_offset(prbs, symbol, k)
            pairs = np.stack([part_re[symbol], part_im[symbol]], axis=-1).astype("<i2").view(np.uint8)
            for byte in range(4):
                area[base + byte] = pairs.reshape(-1, 4)[:, byte]
                written[base + byte] = True
    return area, written


Result = namedtuple("Result", "scalars idft llrs samples report")


def phase2(words_re, words_im, scalars, erased, prbs):
    """Phase 2 of one TP UE: LLR bytes in buffer order (flattened), EVM samples and report record."""
    transform = idft(words_re, words_im, prbs, scalars.x0, scalars.el)
    llrs, samples = demap(transform.x_re, transform.x_im, scalars.beta, scalars.qm)
    return Result(scalars, transform, llrs.reshape(-1), samples, report(scalars, samples, erased))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plans", action="store_true", help="print the steps of every size")
    args = parser.parse_args()
    for prbs, (m1, m2, first, second) in SIZES.items():
        if args.plans:
            steps = [" ".join(plan_steps(parse_plan(first)))] if first else []
            print(f"{prbs:4} PRBs  M1 {m1:3}  M2 {m2:3}  pass 1: {steps[0] if steps else 'none':40}"
                  f"  pass 2: {' '.join(plan_steps(parse_plan(second)))}")
        assert m1 * m2 == SUBCARRIERS * prbs and m1 <= 64 and m2 <= 64
        assert parse_plan(second).size == m1 and (first is None or parse_plan(first).size == m2)
    print(f"{len(SIZES)} sizes, every split and plan consistent")


if __name__ == "__main__":
    main()
