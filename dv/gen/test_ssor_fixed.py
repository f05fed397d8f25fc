#!/usr/bin/env python3
"""Checks the SSOR fixed-point model on hand-built Gram matrices against double-precision references."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ssor_fixed  # noqa: E402

LAYERS = 8
SHIFTS = True
failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message)
    if not condition:
        failures.append(message)


def run(a, omega=128, sweeps=2, exponent=0, qm=8, h=None, llr_scale=256):
    """Run the model on A = G' 2^-2E + I given as the complex matrix A (n x n, Hermitian).

    With the channel h (ports x n, A = h^H h + I), the column shifts are those of the samples h 2^E; without it,
    or with SHIFTS off, every column shift is 0."""
    n = a.shape[0]
    gram = np.zeros((LAYERS, LAYERS), complex)
    gram[:n, :n] = (a - np.eye(n)) * 4.0 ** exponent
    gram = np.round(gram.real) + 1j * np.round(gram.imag)
    shifts = np.zeros(LAYERS, np.int64)
    if h is not None and SHIFTS:
        samples = np.round(h * 2.0 ** exponent)
        shifts = ssor_fixed.column_shifts(samples.real.astype(np.int64), samples.imag.astype(np.int64), n)
    out = ssor_fixed.ssor_batch(gram.real[None].astype(np.int64), gram.imag[None].astype(np.int64), [exponent], [n],
                                np.full((1, LAYERS), qm), omega, sweeps, llr_scale, shifts[None], keep=True)
    out = {key: value[0] if isinstance(value, np.ndarray) else value for key, value in out.items()}
    out["col_shift"] = shifts
    return out, gram[:n, :n]


def inverse_from_model(out, n, exponent, key="p"):
    """A^-1 in true units from a matrix the model keeps in the unit-diagonal domain."""
    x = ssor_fixed.value(out[key])[0][:n, :n]
    rho = out["r16"][:n] * 2.0 ** -21 * 2.0 ** -out["shift"][:n] * 2.0 ** exponent
    return rho[:, None] * x * rho[None, :]


def filter_sinr(m, g):
    """SINR of the filter m on the matched-filter output, whose noise covariance is G."""
    mg = m @ g
    gain = np.abs(np.diag(mg)) ** 2
    interference = np.sum(np.abs(mg) ** 2, axis=1) - gain
    noise = np.real(np.diag(m @ g @ m.conj().T))
    total = interference + noise
    return np.divide(gain, total, out=np.zeros_like(gain), where=total > 0)


def m_matrix(out, n):
    """M in true units: the weights read column j of the channel shifted left by c_j."""
    shifts = out.get("col_shift", np.zeros(LAYERS, np.int64))
    return ((out["m_re"] + 1j * out["m_im"]) * 2.0 ** (shifts[None, :] - out["em"][:, None]))[:n, :n]


def db(x):
    return 10 * np.log10(np.maximum(x, 1e-30))


def textbook_sweeps(a, omega, sweeps):
    """Per-vector symmetric SOR from the diagonal guess, column k for input e_k."""
    n = a.shape[0]
    d = np.real(np.diag(a))
    t = np.zeros((n, n), complex)
    for k in range(n):
        b = np.zeros(n, complex)
        b[k] = 1
        s = b / d
        for _ in range(sweeps):
            for order in (range(n), reversed(range(n))):
                for i in order:
                    rest = b[i] - a[i] @ s + a[i, i] * s[i]
                    s[i] = (1 - omega) * s[i] + omega / d[i] * rest
        t[:, k] = s
    return t


def identical_columns():
    rng = np.random.default_rng(1)
    h = rng.standard_normal((32, 1)) + 1j * rng.standard_normal((32, 1))
    h = np.hstack([h, h]) * 300
    a = h.conj().T @ h + np.eye(2)
    out, gram = run(a, h=h)
    exact = 1 / np.real(np.diag(np.linalg.inv(a))) - 1
    for i in range(2):
        reported = out["sinr"][i]
        check(out["erased"][i] or db(reported) < 3.0,
              f"identical columns: layer {i} erased or near 0 dB (reported {db(reported):.1f} dB, "
              f"MMSE {db(exact[i]):.1f} dB)")
    true = filter_sinr(m_matrix(out, 2), gram)
    for i in range(2):
        if not out["erased"][i]:
            check(abs(db(out["sinr"][i]) - db(true[i])) < 1.0,
                  f"identical columns: layer {i} reported SINR within 1 dB of its filter's true SINR")


def correlated_eight():
    index = np.arange(LAYERS)
    a = 2.0 ** 15 * 0.7 ** np.abs(index[:, None] - index[None, :]) + np.eye(LAYERS)
    out, gram = run(a)
    exact = 1 / np.real(np.diag(np.linalg.inv(a))) - 1
    true = filter_sinr(m_matrix(out, LAYERS), gram)
    check(not np.any(out["erased"]), "0.7 correlation, eight layers: no layer erased")
    check(np.max(db(exact) - db(true)) < 1.0,
          f"0.7 correlation, eight layers: worst loss {np.max(db(exact) - db(true)):.3f} dB below 1 dB")
    check(np.max(np.abs(db(out["sinr"]) - db(exact))) < 1.0,
          f"0.7 correlation, eight layers: reported SINR within 1 dB of MMSE "
          f"(worst {np.max(np.abs(db(out['sinr']) - db(exact))):.3f} dB)")


def unit_directions_case():
    h = np.array([[0.0, 1.0, 0.954], [1.0, 0.0, 0.3]]) * np.sqrt(2.0 ** 15)
    a = h.conj().T @ h + np.eye(3)
    out, gram = run(a, h=h)
    exact = 1 / np.real(np.diag(np.linalg.inv(a))) - 1
    true = filter_sinr(m_matrix(out, 3), gram)
    return out, exact, true


def unit_directions():
    out, exact, true = unit_directions_case()
    reported = db(out["sinr"][0])
    check(reported < db(exact[0]) + 0.5 and reported < 20.0,
          f"unit directions: layer 0 reported {reported:.2f} dB, not above MMSE {db(exact[0]):.2f} dB")
    for i in range(3):
        if not out["erased"][i]:
            check(abs(db(out["sinr"][i]) - db(true[i])) < 1.0,
                  f"unit directions: layer {i} reported {db(out['sinr'][i]):.2f} dB, its filter's true SINR "
                  f"{db(true[i]):.2f} dB")


def unit_directions_mmse():
    out, exact, true = unit_directions_case()
    for i in range(3):
        check(db(exact[i]) - db(true[i]) < 1.0,
              f"unit directions: layer {i} reaches {db(true[i]):.2f} dB against MMSE {db(exact[i]):.2f} dB")


def complex_two_by_two():
    a = np.array([[2.0 ** 30 + 1, (0.5 + 0.4j) * 2.0 ** 30], [(0.5 - 0.4j) * 2.0 ** 30, 2.0 ** 30 + 1]])
    out, _ = run(a, sweeps=4, exponent=0)
    inverse = np.linalg.inv(a)
    wrong = np.linalg.inv(a.conj())
    p = inverse_from_model(out, 2, 0)
    t = inverse_from_model(out, 2, 0, "sweep_op")
    for name, x in (("P", p), ("T", t)):
        right_error = np.abs(x - inverse).max() / np.abs(inverse).max()
        wrong_error = np.abs(x - wrong).max() / np.abs(wrong).max()
        check(right_error < 0.02 and wrong_error > 0.3,
              f"complex 2 x 2: {name} is A^-1 to {right_error:.2e}, the conjugate's inverse only to {wrong_error:.2f}")


def sweeps_match_textbook():
    rng = np.random.default_rng(5)
    for omega, sweeps in ((128, 1), (64, 2), (192, 3), (255, 4), (1, 1)):
        h = (rng.standard_normal((32, LAYERS)) + 1j * rng.standard_normal((32, LAYERS))) * 20
        a = h.conj().T @ h + np.eye(LAYERS)
        out, gram = run(a, omega=omega, sweeps=sweeps)
        reference = textbook_sweeps(gram + np.eye(LAYERS), omega / 128, sweeps)
        t = inverse_from_model(out, LAYERS, 0, "sweep_op")
        error = np.abs(t - reference).max() / np.abs(reference).max()
        check(error < 2e-3, f"sweep operator at omega {omega}/128, {sweeps} sweeps: {error:.1e} from the textbook sweeps")


def extreme_omega():
    rng = np.random.default_rng(9)
    index = np.arange(32)
    factor = np.linalg.cholesky(0.7 ** np.abs(index[:, None] - index[None, :]))
    worst = 0.0
    for trial in range(20):
        h = factor @ (rng.standard_normal((32, LAYERS)) + 1j * rng.standard_normal((32, LAYERS))) * 30
        a = h.conj().T @ h + np.eye(LAYERS)
        exact = 1 / np.real(np.diag(np.linalg.inv(a))) - 1
        for omega in (1, 255):
            out, gram = run(a, omega=omega, sweeps=1 + trial % 4, h=h)
            worst = max(worst, np.max(db(exact) - db(filter_sinr(m_matrix(out, LAYERS), gram))))
    check(worst < 1.0, f"omega 1/128 and 255/128 on 20 correlated channels at 30 dB: worst loss {worst:.3f} dB")


def single_layer():
    a = np.array([[1001.0]])
    out, _ = run(a, exponent=3, qm=2)
    check(abs(out["sinr"][0] - 1000) < 1.0, f"one layer at 30 dB: SINR {out['sinr'][0]:.2f}")
    check(abs(int(out["beta"][0]) - 4000) <= 2, f"one QPSK layer at 30 dB: beta {out['beta'][0]} (exact mode 4000)")
    check(not np.any(out["m_re"][1:]) and not np.any(out["m_re"][:, 1:]), "one layer: rows and columns above 0 are zero")


def lambda_cap():
    for qm, energy in ((2, 2), (4, 10), (6, 42), (8, 170)):
        levels = (1 << (qm // 2)) - 1
        cap = 2.0 ** 16 * np.sqrt(energy) / levels
        for sinr_db, llr_scale in ((30, 256), (30, 65535), (60, 1), (60, 256), (80, 65535)):
            sinr = 10 ** (sinr_db / 10)
            out, _ = run(np.array([[1 + sinr]]), exponent=3, qm=qm, llr_scale=llr_scale)
            wanted = min(cap, 4 / np.sqrt(energy) * llr_scale / 256 * (1 + sinr))
            lam = float(out["lam"][0])
            beta = int(out["beta"][0])
            beta_bound = 2.0 ** 17 / levels * float(out["gain"][0])
            check(abs(lam / wanted - 1) < 1e-3 and beta <= beta_bound + 0.5,
                  f"one {1 << qm}-point layer at {sinr_db} dB, llr_scale {llr_scale}: lambda {lam:.6g} "
                  f"(min of c_Q s / a and {cap:.6g}), beta {beta} (at most {beta_bound:.1f})")


def exact_mode_m16(a, shifts):
    """M = diag(1/a_i) A^-1 with column j scaled by 2^-c_j, rounded to 16 bits with one exponent per row as exact
    mode hands it over (double precision), and scaled back to true units."""
    inverse = np.linalg.inv(a)
    scale = 2.0 ** -np.asarray(shifts[:a.shape[0]], float)
    m = np.diag(1 / np.real(np.diag(inverse))) @ inverse * scale[None, :]
    em = 14 - np.floor(np.log2(np.maximum(np.abs(m.real), np.abs(m.imag)).max(axis=1)))[:, None]
    scaled = m * 2.0 ** em
    rounded = np.sign(scaled.real) * np.floor(np.abs(scaled.real) + 0.5) + \
        1j * np.sign(scaled.imag) * np.floor(np.abs(scaled.imag) + 0.5)
    return rounded * 2.0 ** -em / scale[None, :]


def weak_beside_strong_losses():
    """Worst loss per channel of P itself, of SSOR's 16-bit M and of exact mode's 16-bit M."""
    rng = np.random.default_rng(13)
    index = np.arange(32)
    factor = np.linalg.cholesky(0.7 ** np.abs(index[:, None] - index[None, :]))
    power_db = np.array([0, 30, 5, 25, 10, 20, 15, 30])
    losses = []
    for _ in range(20):
        h = factor @ (rng.standard_normal((32, LAYERS)) + 1j * rng.standard_normal((32, LAYERS))) / np.sqrt(2)
        h = h * 10.0 ** (power_db / 20.0)
        a = h.conj().T @ h + np.eye(LAYERS)
        out, gram = run(a, exponent=4, h=h)
        g = gram / 256.0
        mmse = db(1 / np.real(np.diag(np.linalg.inv(a))) - 1)
        filters = (inverse_from_model(out, LAYERS, 4), m_matrix(out, LAYERS),
                   exact_mode_m16(g + np.eye(LAYERS), out["col_shift"]))
        losses.append([np.max(mmse - db(filter_sinr(f, g))) for f in filters])
    return np.max(np.array(losses), axis=0)


def weak_beside_strong():
    p_loss, _, _ = weak_beside_strong_losses()
    check(p_loss < 1.0, f"layers from 0 to 30 dB side by side, 20 correlated channels: P itself loses at most "
                        f"{p_loss:.3f} dB")


def weak_beside_strong_mmse():
    _, m_loss, exact_loss = weak_beside_strong_losses()
    check(m_loss < 1.0, f"layers from 0 to 30 dB side by side: the 16-bit M loses up to {m_loss:.2f} dB "
                        f"(exact mode's 16-bit M, emulated: {exact_loss:.2f} dB)")


def omega_one_shares_factor():
    rng = np.random.default_rng(11)
    h = (rng.standard_normal((32, LAYERS)) + 1j * rng.standard_normal((32, LAYERS))) * 25
    out, _ = run(h.conj().T @ h + np.eye(LAYERS), omega=128)
    same = all(np.array_equal(getattr(out["ahat"], k), getattr(out["ahat_omega"], k)) for k in ("re", "im", "e"))
    check(same, "omega 128: the scaled matrix equals the unit-diagonal matrix bit for bit")


def batch_matches_single():
    rng = np.random.default_rng(17)
    prbs = ssor_fixed.random_prbs(rng, 24, 0.7, mixed=True)
    gram = np.array([p[0] for p in prbs])
    batch = ssor_fixed.ssor_batch(gram.real.astype(np.int64), gram.imag.astype(np.int64), [p[1] for p in prbs],
                                  [p[2] for p in prbs], np.array([p[3] for p in prbs]), 200, 3, 300,
                                  np.array([p[4] for p in prbs]))
    same = True
    for number, (g, exponent, layers, qm, shifts) in enumerate(prbs):
        single = ssor_fixed.ssor_prb(g, exponent, layers, qm, 200, 3, 300, shifts)
        for key in ("m_re", "m_im", "em", "beta", "erased", "sinr", "gain", "inv_diag"):
            same &= np.array_equal(batch[key][number], single[key])
    check(same, "24 PRBs with one to eight layers: the batch gives the same bits as one PRB at a time")


def column_shifts():
    # Rule of the shifts on hand-made columns: (largest part, smallest part) and the shift it must give
    columns = [((32767, 0), 0), ((0, -32768), 0), ((16384, 0), 0), ((16383, 0), 1), ((0, -16384), 1), ((0, 0), 15),
               ((1, 0), 14), ((0, -1), 15)]
    hw_re = np.zeros((32, LAYERS), np.int64)
    hw_im = np.zeros((32, LAYERS), np.int64)
    for j, ((re, im), _) in enumerate(columns):
        hw_re[5, j] = re
        hw_im[17, j] = im
    got = ssor_fixed.column_shifts(hw_re, hw_im, LAYERS)
    want = [c for _, c in columns]
    check(got.tolist() == want, f"column shift rule on hand-made columns: {got.tolist()} (expected {want})")
    got = ssor_fixed.column_shifts(hw_re, hw_im, 6)
    check(got.tolist() == want[:6] + [0] * 2, f"columns at or above L = 6 get 0: {got.tolist()}")

    # A common shift k of every column moves em by k and leaves every mantissa and statistic alone
    rng = np.random.default_rng(23)
    prbs = ssor_fixed.random_prbs(rng, 40, 0.7, mixed=True)
    gram = np.array([p[0] for p in prbs])
    args = (gram.real.astype(np.int64), gram.imag.astype(np.int64), [p[1] for p in prbs], [p[2] for p in prbs],
            np.array([p[3] for p in prbs]), 160, 2, 256)
    base = ssor_fixed.ssor_batch(*args, np.zeros((len(prbs), LAYERS), np.int64))
    kept = ~base["erased"] & (np.arange(LAYERS)[None, :] < np.array([p[2] for p in prbs])[:, None])
    stats = ("beta", "erased", "sinr", "gain", "inv_diag")
    same = True
    for k in (1, 7, 15):
        shifted = ssor_fixed.ssor_batch(*args, np.full((len(prbs), LAYERS), k))
        same &= all(np.array_equal(base[key], shifted[key]) for key in stats + ("m_re", "m_im"))
        same &= np.array_equal(np.where(kept, base["em"] + k, 0), shifted["em"])
    check(same, "40 PRBs, every column shifted by 1, 7 and 15: em grows by the shift, all else the same bits")

    # Shifts drawn 0 to 15: statistics unchanged, M scaled by column within the rounding of both rows
    shifts = rng.integers(0, 16, (len(prbs), LAYERS))
    shifted = ssor_fixed.ssor_batch(*args, shifts)
    same = all(np.array_equal(base[key], shifted[key]) for key in stats)
    check(same, "40 PRBs, column shifts drawn 0 to 15: beta, erasures and statistics the same bits")
    worst = 0.0
    for part in ("m_re", "m_im"):
        plain = base[part] * 2.0 ** -base["em"][:, :, None]
        scaled = shifted[part] * 2.0 ** (shifts[:, None, :] - shifted["em"][:, :, None])
        bound = 0.5 * 2.0 ** -base["em"][:, :, None] + 0.5 * 2.0 ** (shifts[:, None, :] - shifted["em"][:, :, None])
        worst = max(worst, float(np.max(np.abs(scaled - plain) / bound)))
    check(worst <= 1.0, f"column shifts drawn 0 to 15: M * 2^-c_j within the rounding of both rows "
                        f"(worst {worst:.2f} of the bound)")


CASES = {
    "identical_columns": identical_columns,
    "correlated_eight": correlated_eight,
    "unit_directions": unit_directions,
    "unit_directions_mmse": unit_directions_mmse,
    "complex_two_by_two": complex_two_by_two,
    "sweeps_match_textbook": sweeps_match_textbook,
    "extreme_omega": extreme_omega,
    "single_layer": single_layer,
    "lambda_cap": lambda_cap,
    "omega_one_shares_factor": omega_one_shares_factor,
    "weak_beside_strong": weak_beside_strong,
    "weak_beside_strong_mmse": weak_beside_strong_mmse,
    "batch_matches_single": batch_matches_single,
    "column_shifts": column_shifts,
}


def main():
    global SHIFTS
    names = sys.argv[1:]
    if "--no-shifts" in names:
        # every column shift 0, to measure what the shifts buy
        SHIFTS = False
        names.remove("--no-shifts")
    names = names or list(CASES)
    for name in names:
        if name not in CASES:
            sys.exit(f"unknown case {name}; cases: {' '.join(CASES)}")
        CASES[name]()
    if failures:
        print(f"{len(failures)} check(s) failed")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
