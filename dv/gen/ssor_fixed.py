#!/usr/bin/env python3
"""Bit-accurate model of SSOR weight formation (doc/ssor.rst), one PRB or a batch of PRBs."""

import argparse
import importlib.util
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
LAYERS = 8
MANT_MAX = 32767
SQUARINGS = 6
GAIN_FLOOR = np.float32(2.0 ** -10)
BETA_MAX = (1 << 18) - 1

# Modulation constants of doc/ldl.rst, by Qm
C_Q = {2: 0x403504F3, 4: 0x3FA1E89B, 6: 0x3F1E01B3, 8: 0x3E9D130E}
E_Q = {2: 0x3FB504F3, 4: 0x3F21E89B, 6: 0x3E9E01B3, 8: 0x3E1D130E}
LAMBDA_MAX = {2: 0x47B504F3, 4: 0x4786EC81, 6: 0x476D028C, 8: 0x475E85A9}


def _load_tables():
    spec = importlib.util.spec_from_file_location("gen_recip_table", ROOT / "rtl" / "gen" / "gen_recip_table.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    recip = [(126 << 23) | module.recip_entry(i) for i in range(256)]
    rsqrt = [(126 << 23) | module.rsqrt_entry(i) for i in range(256)]
    return np.array(recip, np.uint32).view(np.float32), np.array(rsqrt, np.uint32).view(np.float32)


RECIP_TABLE, RSQRT_TABLE = _load_tables()


# Binary32 scalar service

def f32(bits):
    return np.array(bits, np.uint32).view(np.float32)


def to_f32(value):
    # Integers below 2^53 convert to binary64 exactly, so this rounds once
    return np.asarray(value, np.float64).astype(np.float32)


def exponent_of(x):
    return ((np.asarray(x, np.float32).view(np.uint32) >> 23) & 0xFF).astype(np.int64) - 127


def scale2(x, k):
    """x * 2^k with a result below the smallest normal flushed to +0."""
    y = np.ldexp(np.asarray(x, np.float32), np.asarray(k, np.int64)).astype(np.float32)
    return np.where(np.abs(y) < np.float32(2.0 ** -126), np.float32(0.0), y).astype(np.float32)


def recip(x):
    x = np.asarray(x, np.float32)
    bits = x.view(np.uint32)
    e = exponent_of(x)
    m = ((bits & 0x007FFFFF) | (127 << 23)).astype(np.uint32).view(np.float32)
    y0 = RECIP_TABLE[(bits >> 15) & 0xFF]
    t = m * y0
    u = np.float32(2.0) - t
    y1 = y0 * u
    return np.where(x > 0, scale2(y1, -e), np.float32(0.0)).astype(np.float32)


def rsqrt_base(f):
    f = np.asarray(f, np.float32)
    bits = f.view(np.uint32)
    index = ((bits >> 16) & 0x7F) + np.where(f >= 2.0, 128, 0)
    y0 = RSQRT_TABLE[index]
    h = scale2(f, -1)
    t = y0 * y0
    t2 = h * t
    u = np.float32(1.5) - t2
    return y0 * u


def rsqrt(x):
    x = np.asarray(x, np.float32)
    q = exponent_of(x) // 2
    return scale2(rsqrt_base(scale2(x, -2 * q)), -q)


# Exact integers and block floating point

def bit_length(values):
    values = np.abs(values)
    if values.dtype == object:
        return np.vectorize(lambda v: int(v).bit_length(), otypes=[np.int64])(values)
    length = np.frexp(values.astype(np.float64))[1].astype(np.int64)
    # frexp can round up near 2^53 and above; correct by one either way
    big = values >= (1 << 52)
    if np.any(big):
        exact = np.vectorize(lambda v: int(v).bit_length(), otypes=[np.int64])(values[big])
        length[big] = exact
    return length


def shift_round(values, shift):
    """rnd(v, s) for s > 0, v * 2^-s (exact) for s <= 0, elementwise."""
    shift = np.broadcast_to(shift, values.shape)
    if values.dtype == object:
        out = np.empty(values.shape, object)
        for index, (v, s) in enumerate(zip(values.ravel(), shift.ravel())):
            v, s = int(v), int(s)
            out.ravel()[index] = (v + (1 << (s - 1))) >> s if s > 0 else v << -s
        return out.astype(np.int64)
    # A shift of 62 already rounds every value the model forms (under 2^58) to zero, and int64 shifts of 64
    # or more are undefined in NumPy, so longer shifts are cut to 62.
    right = np.minimum(np.maximum(shift, 0), 62)
    left = np.maximum(-shift, 0)
    half = np.where(right > 0, np.left_shift(np.int64(1), np.maximum(right - 1, 0)), 0)
    return np.where(right > 0, np.right_shift(values + half, right), np.left_shift(values, left))


def sat16(values):
    return np.clip(values, -MANT_MAX, MANT_MAX).astype(np.int64)


class Exact:
    """Complex integer matrices with a binary exponent per entry: value = (re + j im) * 2^-e."""

    def __init__(self, re, im, e):
        self.re = re
        self.im = im
        self.e = np.broadcast_to(np.asarray(e, np.int64), re.shape)


def exact_sum(*terms):
    shape = terms[0].re.shape
    e = np.maximum.reduce([np.broadcast_to(t.e, shape) for t in terms])
    widest = max(int(np.max(bit_length(np.maximum(np.abs(t.re), np.abs(t.im))) + (e - t.e))) for t in terms)
    if widest <= 60:
        re = sum(np.left_shift(t.re, e - t.e) for t in terms)
        im = sum(np.left_shift(t.im, e - t.e) for t in terms)
        return Exact(re, im, e)
    scale = [np.vectorize(lambda k: 1 << int(k), otypes=[object])(e - t.e) for t in terms]
    re = sum(t.re.astype(object) * f for t, f in zip(terms, scale))
    im = sum(t.im.astype(object) * f for t, f in zip(terms, scale))
    return Exact(re, im, e)


def normalize(x, per_row=False):
    """Round an exact matrix to 16-bit mantissas with one exponent per matrix (or per row).

    The exponent puts the largest magnitude of any real or imaginary part in [2^14, 2^15) before
    rounding. A zero matrix or row gets exponent 0."""
    magnitude = np.maximum(np.abs(x.re), np.abs(x.im))
    length = bit_length(magnitude)
    top = np.where(magnitude != 0, length - x.e, np.iinfo(np.int64).min // 4)
    axes = (-1,) if per_row else (-2, -1)
    highest = np.max(top, axis=axes, keepdims=True)
    e_out = np.where(highest > np.iinfo(np.int64).min // 8, 15 - highest, 0)
    shift = x.e - e_out
    re = sat16(shift_round(x.re, shift))
    im = sat16(shift_round(x.im, shift))
    return Exact(re, im, np.broadcast_to(e_out, re.shape))


def product(x, y):
    """One array pass: C_ab = sum_k X_ak Y_kb, exact. X may carry row exponents, Y column exponents."""
    ex = x.e[..., :, :1]
    ey = y.e[..., :1, :]
    for name, e, axis in (("X", x.e, -1), ("Y", y.e, -2)):
        assert np.all(e == np.take(e, [0], axis=axis)), f"{name} exponent varies along the sum"
    assert np.max(np.abs(x.re)) <= MANT_MAX and np.max(np.abs(x.im)) <= MANT_MAX
    assert np.max(np.abs(y.re)) <= MANT_MAX and np.max(np.abs(y.im)) <= MANT_MAX
    re = x.re @ y.re - x.im @ y.im
    im = x.re @ y.im + x.im @ y.re
    assert np.max(np.abs(re)) < (1 << 39) and np.max(np.abs(im)) < (1 << 39)
    return Exact(re, im, ex + ey)


def herm(x):
    return Exact(np.swapaxes(x.re, -1, -2), -np.swapaxes(x.im, -1, -2), np.swapaxes(x.e, -1, -2))


def lower(x):
    keep = np.tril(np.ones((LAYERS, LAYERS), bool), -1)
    return Exact(np.where(keep, x.re, 0), np.where(keep, x.im, 0), x.e)


def diagonal(values, e, mask):
    """Diagonal matrix; e is one exponent or one per row (B, 8)."""
    re = np.zeros(mask.shape + (LAYERS,), np.int64)
    index = np.arange(LAYERS)
    re[..., index, index] = np.where(mask, values, 0)
    e = np.asarray(e, np.int64)
    return Exact(re, np.zeros_like(re), e[..., None] if e.ndim == 2 else e)


def identity(mask, value=1 << 14, e=14):
    return diagonal(np.full(mask.shape, value, np.int64), e, mask)


def negate(x):
    return Exact(-x.re, -x.im, x.e)


def plus(*terms):
    return normalize(exact_sum(*terms))


# One PRB or a batch

def ssor_batch(gram_re, gram_im, exponent, layers, qm, omega, sweeps, llr_scale, col_shift, squarings=SQUARINGS,
               keep=False, p_rows=False):
    """SSOR weight formation of a batch of PRBs.

    gram_re, gram_im: (B, 8, 8) integers, only i <= j < n is read. exponent: E per PRB. layers: n per PRB.
    qm: (B, 8) bits per symbol of each layer. omega (1..255), sweeps (1..4) and llr_scale apply to the batch.
    col_shift: (B, 8) column shifts c_j (0..15) of each PRB; they only scale the columns of M.
    p_rows gives P one exponent per row, which doc/ssor.rst does not; it is there to measure what that would buy."""
    gram_re = np.asarray(gram_re, np.int64)
    gram_im = np.asarray(gram_im, np.int64)
    batch = gram_re.shape[0]
    exponent = np.broadcast_to(np.asarray(exponent, np.int64), (batch,))
    layers = np.broadcast_to(np.asarray(layers, np.int64), (batch,))
    qm = np.broadcast_to(np.asarray(qm, np.int64), (batch, LAYERS))
    col_shift = np.broadcast_to(np.asarray(col_shift, np.int64), (batch, LAYERS))
    assert np.all((col_shift >= 0) & (col_shift <= 15)), "column shift outside 0..15"
    index = np.arange(LAYERS)
    mask = index[None, :] < layers[:, None]
    pair = mask[:, :, None] & mask[:, None, :]
    upper = np.triu(np.ones((LAYERS, LAYERS), bool))

    # Input scaling
    two_e = 2 * exponent
    a_diag = np.where(mask, gram_re[:, index, index] + np.left_shift(np.int64(1), two_e)[:, None], 1)
    shift = np.where(mask, (bit_length(a_diag) - 14) // 2, 0)
    a_re = np.where(upper & pair, gram_re, 0)
    a_im = np.where(upper & pair & ~np.eye(LAYERS, dtype=bool), gram_im, 0)
    a_re[:, index, index] = np.where(mask, a_diag, 0)
    pair_shift = shift[:, :, None] + shift[:, None, :]
    a_re = sat16(shift_round(a_re, pair_shift))
    a_im = sat16(shift_round(a_im, pair_shift))
    a_re = np.where(upper, a_re, np.swapaxes(a_re, 1, 2))
    a_im = np.where(upper, a_im, -np.swapaxes(a_im, 1, 2))
    am = Exact(a_re, a_im, 0)

    # Normalization to a unit diagonal
    x_diag = to_f32(a_re[:, index, index])
    y_diag = np.where(mask, rsqrt(np.where(mask, x_diag, 1)), 0).astype(np.float32)
    r16 = np.floor(y_diag.astype(np.float64) * 2.0 ** 21 + 0.5).astype(np.int64)
    rdiag = diagonal(r16, 21, mask)
    y = normalize(product(am, rdiag))
    raw = product(rdiag, y)
    keep_lower = np.tril(np.ones((LAYERS, LAYERS), bool))
    sym_re = np.where(keep_lower, raw.re, np.swapaxes(raw.re, 1, 2))
    sym_im = np.where(keep_lower & ~np.eye(LAYERS, dtype=bool), raw.im, -np.swapaxes(raw.im, 1, 2))
    sym_im = np.where(np.eye(LAYERS, dtype=bool), 0, sym_im)
    ahat = normalize(Exact(sym_re, sym_im, raw.e))
    omega_diag = diagonal(np.full((batch, LAYERS), omega, np.int64), 7, mask)
    ahat_omega = normalize(product(omega_diag, ahat))
    eye = identity(mask)

    # Forward factor (I + N)^-1 from the strictly lower part
    def forward_factor(source):
        n1 = lower(source)
        n2 = normalize(product(n1, n1))
        n4 = normalize(product(n2, n2))
        first = normalize(product(plus(eye, negate(n1)), plus(eye, n2)))
        return normalize(product(first, plus(eye, n4)))

    factor_one = forward_factor(ahat)
    t0 = normalize(product(herm(factor_one), factor_one))
    factor = forward_factor(ahat_omega)

    # Job sweeps on the unit vectors
    omega_eye = identity(mask, omega, 7)
    x = eye
    for s in range(sweeps):
        applied = ahat_omega if s == 0 else product(ahat_omega, x)
        residual = plus(omega_eye, negate(applied))
        x = plus(x, product(factor, residual))
        residual = plus(omega_eye, negate(product(ahat_omega, x)))
        x = plus(x, product(herm(factor), residual))
    sweep_op = x

    # Fixed correction operator and the correction of T
    corr = t0
    for _ in range(squarings):
        residual = plus(eye, negate(product(ahat, corr)))
        corr = plus(corr, product(corr, residual))
    residual = plus(eye, negate(product(ahat, sweep_op)))
    p = normalize(exact_sum(sweep_op, product(corr, residual)), per_row=p_rows)

    # Gain, interference and noise
    gdiag = diagonal(r16, 21 + 2 * shift - two_e[:, None], mask)
    rg = plus(herm(y), negate(gdiag))
    z_exact = product(p, rg)
    z = normalize(z_exact, per_row=True)
    pr = normalize(product(p, rdiag), per_row=p_rows)
    offdiag = ~np.eye(LAYERS, dtype=bool)
    z_col_exp = (two_e[:, None] - 2 * shift)[:, None, :]
    z_weighted = Exact(np.where(offdiag, z.re, 0), np.where(offdiag, z.im, 0), z.e + z_col_exp)
    v = normalize(exact_sum(z_weighted, pr), per_row=True)
    v_exact = product(z, herm(v))

    r_f = to_f32(r16)
    q = r_f * r_f
    gz = to_f32(z_exact.re[:, index, index])
    gain = scale2(r_f * gz, -21 - z_exact.e[:, index, index])
    vz = to_f32(v_exact.re[:, index, index])
    noise = scale2(q * vz, two_e[:, None] - 42 - 2 * shift - v_exact.e[:, index, index])

    erased = ~mask | ~(gain >= GAIN_FLOOR) | ~(noise > 0)
    rv = recip(np.where(erased, np.float32(1.0), noise))
    gr = gain * rv
    sinr = gain * gr
    inv_diag = recip(np.where(erased, np.float32(1.0), gr))
    s = np.float32(llr_scale / 256.0)
    c_q = np.vectorize(lambda b: f32(C_Q[int(b)]) if int(b) in C_Q else np.float32(0))(qm).astype(np.float32)
    e_q = np.vectorize(lambda b: f32(E_Q[int(b)]) if int(b) in E_Q else np.float32(0))(qm).astype(np.float32)
    k = np.where(erased, np.float32(0.0), c_q * s).astype(np.float32)
    lam_max = np.vectorize(lambda b: f32(LAMBDA_MAX[int(b)]) if int(b) in LAMBDA_MAX else np.float32(0))(qm)
    lam = np.minimum((k * gr).astype(np.float32), lam_max.astype(np.float32))
    beta = np.minimum(BETA_MAX, np.floor(((lam * gain) * e_q).astype(np.float64) + 0.5)).astype(np.int64)
    zero = np.float32(0.0)
    stats = {
        "erased": erased & mask,
        "sinr": np.where(erased, zero, sinr),
        "gain": np.where(erased, zero, gain),
        "inv_diag": np.where(erased, zero, inv_diag),
    }

    # Rows of M
    c = (lam * r_f).astype(np.float32)
    c_exp = exponent_of(c)
    c_mant = np.floor(scale2(c, 14 - c_exp).astype(np.float64) + 0.5).astype(np.int64)
    carry = c_mant == (1 << 15)
    c_mant = np.where(carry, 1 << 14, c_mant)
    c_exp = c_exp + carry
    c_mant = np.where(c > 0, c_mant, 0)
    row_e = np.where(c > 0, 14 - c_exp, 0)
    cdiag = diagonal(c_mant, row_e, mask)
    if p_rows:
        # a diagonal left operand has one term per entry, so PR's row exponents need no common inner exponent
        scale = np.where(mask, c_mant, 0)[:, :, None]
        m_exact = Exact(scale * pr.re, scale * pr.im, row_e[:, :, None] + pr.e)
    else:
        m_exact = product(cdiag, pr)
    m_e = m_exact.e + 21 - two_e[:, None, None] + shift[:, :, None] + shift[:, None, :] + col_shift[:, None, :]
    m = normalize(Exact(m_exact.re, m_exact.im, m_e), per_row=True)
    em = m.e[:, :, 0]
    assert np.all((em >= -128) & (em <= 127)), "em outside its 8-bit field"

    out = {
        "m_re": m.re,
        "m_im": m.im,
        "em": em,
        "beta": np.where(stats["erased"], 0, beta),
        **stats,
    }
    if keep:
        out.update(shift=shift, r16=r16, am=am, ahat=ahat, ahat_omega=ahat_omega, t0=t0, corr=corr, sweep_op=sweep_op,
                   p=p, noise=noise, lam=lam)
    return out


def ssor_prb(gram, exponent, layers, qm, omega, sweeps, llr_scale, col_shift, squarings=SQUARINGS):
    """One PRB. gram: 8 x 8 complex integers (upper triangle read). col_shift: the eight c_j."""
    gram = np.asarray(gram)
    out = ssor_batch(np.real(gram)[None].astype(np.int64), np.imag(gram)[None].astype(np.int64), [exponent],
                     [layers], np.asarray(qm)[None], omega, sweeps, llr_scale, np.asarray(col_shift)[None],
                     squarings)
    return {key: value[0] for key, value in out.items()}


def column_shifts(hw_re, hw_im, layers):
    """Column shifts c_j of doc/arithmetic.rst for whitened channels (..., ports, columns), eight per channel."""
    hw_re = np.asarray(hw_re, np.int64)
    hw_im = np.asarray(hw_im, np.int64)
    shifts = np.zeros(hw_re.shape[:-2] + (LAYERS,), np.int64)
    columns = min(hw_re.shape[-1], LAYERS)
    for n in range(16):
        fits = np.ones(hw_re.shape[:-2] + (columns,), bool)
        for part in (hw_re, hw_im):
            scaled = part[..., :columns] << n
            fits &= np.all((scaled >= -32768) & (scaled <= 32767), axis=-2)
        shifts[..., :columns] = np.where(fits, n, shifts[..., :columns])
    layers = np.asarray(layers, np.int64)[..., None]
    return np.where(np.arange(LAYERS) < layers, shifts, 0)


def value(x):
    """Exact matrix as complex doubles (for checks)."""
    return (x.re + 1j * x.im) * np.ldexp(1.0, -x.e)


def random_prbs(rng, count, rho, mixed):
    """Gram entries and column shifts of count PRBs from correlated channels, with random layer counts and powers
    when mixed."""
    index = np.arange(32)
    factor = np.linalg.cholesky(rho ** np.abs(index[:, None] - index[None, :])) if rho else np.eye(32)
    prbs = []
    for _ in range(count):
        layers = int(rng.integers(1, LAYERS + 1)) if mixed else LAYERS
        power_db = rng.uniform(0, 30, LAYERS) if mixed else np.full(LAYERS, 20.0)
        h = factor @ (rng.standard_normal((32, LAYERS)) + 1j * rng.standard_normal((32, LAYERS))) / np.sqrt(2)
        exponent = int(rng.integers(4, 10))
        hw = np.round(h * 10 ** (power_db / 20) * 2.0 ** exponent * 0.3)
        gram = hw.conj().T @ hw
        gram = np.round(gram.real) + 1j * np.round(gram.imag)
        qm = rng.choice([2, 4, 6, 8], LAYERS)
        shifts = column_shifts(hw.real.astype(np.int64), hw.imag.astype(np.int64), layers)
        prbs.append((gram, exponent, layers, qm, shifts))
    return prbs


def f32_hex(x):
    return f"{int(np.float32(x).view(np.uint32)):08x}"


def write_vectors(path, prbs, omega, sweeps, llr_scale):
    lines = ["# SSOR vectors written by dv/gen/ssor_fixed.py: inputs, rows of M and statistics per PRB"]
    for number, (gram, exponent, layers, qm, shifts) in enumerate(prbs):
        out = ssor_prb(gram, exponent, layers, qm, omega, sweeps, llr_scale, shifts)
        lines.append(f"prb {number} E {exponent} n {layers} omega {omega} sweeps {sweeps} llr_scale {llr_scale} "
                     f"qm {' '.join(str(int(q)) for q in qm)} c {' '.join(str(int(c)) for c in shifts)}")
        for i in range(layers):
            for j in range(i, layers):
                lines.append(f"gram {i} {j} {int(gram[i, j].real)} {int(gram[i, j].imag)}")
        lines.append(f"em {' '.join(str(int(v)) for v in out['em'])}")
        for i in range(LAYERS):
            values = " ".join(f"{int(out['m_re'][i, j])} {int(out['m_im'][i, j])}" for j in range(LAYERS))
            lines.append(f"row {i} erased {int(out['erased'][i])} beta {int(out['beta'][i])} {values}")
        for i in range(layers):
            lines.append(f"stat {i} erased {int(out['erased'][i])} sinr {f32_hex(out['sinr'][i])} "
                         f"gain {f32_hex(out['gain'][i])} inv_diag {f32_hex(out['inv_diag'][i])}")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=1, help="PRBs")
    parser.add_argument("--rho", type=float, default=0.7)
    parser.add_argument("--mixed", action="store_true", help="random layer counts, powers 0 to 30 dB")
    parser.add_argument("--omega", type=int, default=128)
    parser.add_argument("--sweeps", type=int, default=2)
    parser.add_argument("--llr-scale", type=int, default=256)
    parser.add_argument("--seed", default="ssor-fixed-aspen")
    parser.add_argument("--vectors", help="write inputs and outputs of every PRB to this file")
    args = parser.parse_args()
    rng = np.random.default_rng(int.from_bytes(args.seed.encode(), "little") % (1 << 63))
    prbs = random_prbs(rng, args.count, args.rho, args.mixed)
    if args.vectors:
        write_vectors(args.vectors, prbs, args.omega, args.sweeps, args.llr_scale)
        print(f"{len(prbs)} PRBs written to {args.vectors}")
        return
    for gram, exponent, layers, qm, shifts in prbs:
        out = ssor_prb(gram, exponent, layers, qm, args.omega, args.sweeps, args.llr_scale, shifts)
        print("n", layers, "c", shifts[:layers].tolist(), "em", out["em"][:layers].tolist(), "beta",
              out["beta"][:layers].tolist())
        print("sinr_db", np.round(10 * np.log10(np.maximum(out["sinr"][:layers], 1e-30)), 2).tolist())
        print("erased", out["erased"][:layers].astype(int).tolist())


if __name__ == "__main__":
    main()
