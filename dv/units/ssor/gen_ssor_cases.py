#!/usr/bin/env python3
"""Writes the PRBs of one smo_ssor test and the expected outputs of the bit-accurate model."""
import argparse
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
PORTS = 32
LAYERS = 8


def seed_of(name):
    return sum((i + 1) * b for i, b in enumerate(name.encode()))


def channel(rng, layers, rho):
    h = (rng.standard_normal((PORTS, layers)) + 1j * rng.standard_normal((PORTS, layers))) / np.sqrt(2)
    if rho > 0:
        idx = np.arange(PORTS)
        h = np.linalg.cholesky(rho ** np.abs(idx[:, None] - idx[None, :])) @ h
    return h


def quantize(h, snr_db):
    """Whitened channel as 16-bit samples Hw with H' = Hw * 2^-E."""
    h = h * np.sqrt(10 ** (snr_db / 10))
    peak = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)), 1e-9)
    e = int(np.clip(np.floor(np.log2(30000 / peak)), 0, 30))
    hw = np.round(h * 2.0 ** e)
    hw = np.clip(hw.real, -32767, 32767) + 1j * np.clip(hw.imag, -32767, 32767)
    return hw.astype(np.complex128), e


def gram_of(hw, layers):
    re = np.zeros((LAYERS, LAYERS), dtype=np.int64)
    im = np.zeros((LAYERS, LAYERS), dtype=np.int64)
    hr = hw.real.astype(np.int64)
    hi = hw.imag.astype(np.int64)
    for i in range(layers):
        for j in range(i, layers):
            re[i, j] = int(np.sum(hr[:, i] * hr[:, j] + hi[:, i] * hi[:, j]))
            im[i, j] = int(np.sum(hr[:, i] * hi[:, j] - hi[:, i] * hr[:, j]))
    return re, im


def make_prb(rng, kind, layers, snr_db):
    if kind == "identical":
        h = channel(rng, layers, 0.0)
        h[:, 1] = h[:, 0]
    elif kind == "two_by_two":
        h = channel(rng, layers, 0.0)
        h[:, 1] = 0.6 * h[:, 0] * np.exp(0.7j) + 0.8 * h[:, 1]
    else:
        h = channel(rng, layers, 0.7 if kind == "correlated" else 0.0)
    if kind == "zero_power":
        h[:, layers - 1] = 0
    hw, e = quantize(h, snr_db)
    re, im = gram_of(hw, layers)
    return re, im, e


def column_shifts(rng, index, layers):
    """The eight c_j of a PRB: every fourth PRB takes all 0, all 15 or a spread from 0 to 15 in turn, the others
    draw each layer's shift. Columns at or above L get 0, as the Gram unit sends them."""
    shifts = [int(v) for v in rng.integers(0, 16, LAYERS)]
    if index % 4 == 3:
        pattern = (index // 4) % 3
        spread = [0, 15, 2, 13, 4, 11, 7, 9]
        turn = (index // 12) % LAYERS
        shifts = ([0] * LAYERS, [15] * LAYERS, spread[turn:] + spread[:turn])[pattern]
    return [c if j < layers else 0 for j, c in enumerate(shifts)]


def batch(model, prb):
    qm = np.array([2 * (m + 1) for m in prb["mods"]])
    return model.ssor_batch(prb["gram_re"][None], prb["gram_im"][None], [prb["exponent"]], [prb["layers"]], qm[None],
                            prb["omega"], prb["sweeps"], prb["llr_scale"], np.asarray(prb["col_shift"])[None],
                            keep=True)


def expected(model, prb):
    if model is None:
        return None
    out = batch(model, prb)
    erased = np.asarray(out["erased"][0])
    noise = np.where(erased, np.float32(0.0), np.asarray(out["noise"][0], np.float32)).astype(np.float32)
    bits = {key: np.asarray(out[key][0], np.float32).view(np.uint32) for key in ("gain", "inv_diag", "sinr")}
    bits["noise"] = noise.view(np.uint32)
    return {
        "em": [int(v) for v in np.broadcast_to(np.asarray(out["em"][0]).reshape(-1), (LAYERS,))],
        "m16": [[(int(out["m_re"][0, r, c]), int(out["m_im"][0, r, c])) for c in range(LAYERS)]
                for r in range(LAYERS)],
        "erased": [bool(v) for v in erased],
        "beta": [int(v) for v in out["beta"][0]],
        **{key: [int(v) for v in bits[key]] for key in ("gain", "inv_diag", "sinr", "noise")},
    }


def c_model_prb(lib, prb, tp_rows):
    """Expected outputs of a PRB with transform-precoded rows, from the block's C model. The block sends beta 0
    for a TP row."""
    from noise_floor import Cint, LdlOut  # noqa: E402
    import ctypes  # noqa: E402
    gram = ((Cint * LAYERS) * LAYERS)()
    for i in range(LAYERS):
        for j in range(i, LAYERS):
            gram[i][j].re = int(prb["gram_re"][i, j])
            gram[i][j].im = int(prb["gram_im"][i, j])
    shifts = (ctypes.c_int * LAYERS)(*prb["col_shift"])
    qm = (ctypes.c_int * LAYERS)(*[2 * (m + 1) for m in prb["mods"]])
    noise = (ctypes.c_float * LAYERS)()
    out = LdlOut()
    lib.smo_ssor_prb_tp(prb["layers"], gram, prb["exponent"], shifts, qm, ctypes.c_uint16(prb["llr_scale"]),
                        prb["sweeps"], prb["omega"], ctypes.c_uint32(tp_rows), noise, ctypes.byref(out))
    if lib.smo_ssor_error_count() != 0:
        raise SystemExit("the C model reported a range error")
    kept = [l < prb["layers"] and not out.erased[l] for l in range(LAYERS)]

    def bits(values):
        return [int(np.float32(values[l]).view(np.uint32)) if kept[l] else 0 for l in range(LAYERS)]

    return {
        "em": [int(out.em[r]) for r in range(LAYERS)],
        "m16": [[(int(out.m16[r][c].re), int(out.m16[r][c].im)) for c in range(LAYERS)] for r in range(LAYERS)],
        "erased": [bool(out.erased[l]) and l < prb["layers"] for l in range(LAYERS)],
        "beta": [0 if (tp_rows >> r) & 1 or not kept[r] else int(out.beta[r]) for r in range(LAYERS)],
        "gain": bits(out.gain),
        "inv_diag": bits(out.a),
        "sinr": bits(out.sinr),
        "noise": bits(noise),
        "lam": [float(out.lam[l]) for l in range(LAYERS)],
    }


def numpy_tp_rows(model, prb, tp_rows):
    """The TP rows again from the bit-accurate NumPy model's intermediates, as dv/gen/tp_model.py forms them: the
    scale 2^13 (+0 when erased) in place of lambda, then c, and M from PR."""
    out = batch(model, prb)
    layers = prb["layers"]
    mask = (np.arange(LAYERS) < layers)[None]
    lam = np.asarray(out["lam"], np.float32).copy()
    for lane in range(layers):
        if (tp_rows >> lane) & 1:
            lam[0, lane] = np.float32(0.0) if out["erased"][0, lane] else np.float32(2.0 ** 13)
    r_f = model.to_f32(out["r16"])
    pr = model.normalize(model.product(out["p"], model.diagonal(out["r16"], 21, mask)))
    c = (lam * r_f).astype(np.float32)
    c_exp = model.exponent_of(c)
    c_mant = np.floor(model.scale2(c, 14 - c_exp).astype(np.float64) + 0.5).astype(np.int64)
    carry = c_mant == (1 << 15)
    c_mant = np.where(carry, 1 << 14, c_mant)
    c_exp = c_exp + carry
    c_mant = np.where(c > 0, c_mant, 0)
    row_e = np.where(c > 0, 14 - c_exp, 0)
    m_exact = model.product(model.diagonal(c_mant, row_e, mask), pr)
    shift = out["shift"]
    col_shift = np.asarray(prb["col_shift"])
    m_e = m_exact.e + 21 - 2 * prb["exponent"] + shift[:, :, None] + shift[:, None, :] + col_shift[None, None, :]
    m = model.normalize(model.Exact(m_exact.re, m_exact.im, m_e), per_row=True)
    rows = {}
    for r in range(layers):
        if (tp_rows >> r) & 1:
            rows[r] = (int(m.e[0, r, 0]), [(int(m.re[0, r, c]), int(m.im[0, r, c])) for c in range(LAYERS)])
    return rows


def tp_expected(model, lib, prb, tp_rows, tally):
    """Expected values of a PRB with TP rows from the C model, checked against the NumPy model: every other row
    and every statistic as they are, and each TP row as the NumPy model forms it."""
    result = c_model_prb(lib, prb, tp_rows)
    plain = expected(model, prb)
    for key in ("erased", "gain", "inv_diag", "sinr", "noise"):
        if result[key][:prb["layers"]] != plain[key][:prb["layers"]]:
            raise SystemExit(f"PRB {prb['prb']}: the C and NumPy models differ in {key}")
    for r in range(LAYERS):
        if not (tp_rows >> r) & 1:
            if (result["em"][r], result["m16"][r], result["beta"][r]) != (plain["em"][r], plain["m16"][r],
                                                                         plain["beta"][r]):
                raise SystemExit(f"PRB {prb['prb']}: the C and NumPy models differ in row {r}")
    for r, (em, m16) in numpy_tp_rows(model, prb, tp_rows).items():
        if (result["em"][r], result["m16"][r]) != (em, m16):
            raise SystemExit(f"PRB {prb['prb']}: the C and NumPy models differ in TP row {r}")
        erased = result["erased"][r]
        if result["lam"][r] != (0.0 if erased else 2.0 ** 13):
            raise SystemExit(f"PRB {prb['prb']}: the C model's lambda of TP row {r} is {result['lam'][r]}")
        if erased and (em != 0 or any(v != (0, 0) for v in m16)):
            raise SystemExit(f"PRB {prb['prb']}: erased TP row {r} is not zero")
        if erased:
            tally["erased_whole" if all(result["erased"][:prb["layers"]]) else "erased_alone"] += 1
        else:
            tally["kept"] += 1
            tally["em"].append(em)
            if any(result["erased"][:prb["layers"]]):
                tally["kept_beside_erased"] += 1
    return result


def check_two_by_two(prb, result):
    """The model's M must be diag(lambda) A^-1, not the inverse with the off-diagonal entry conjugated."""
    g = (prb["gram_re"] + 1j * prb["gram_im"])[:2, :2].astype(complex) * 2.0 ** (-2 * prb["exponent"])
    g = np.triu(g) + np.triu(g, 1).conj().T
    a = g + np.eye(2)
    m = np.array([[complex(*result["m16"][r][c]) * 2.0 ** (prb["col_shift"][c] - result["em"][r]) for c in range(2)]
                  for r in range(2)])
    kept = [r for r in range(2) if not result["erased"][r]]
    for inverse, name in ((np.linalg.inv(a), "A^-1"), (np.linalg.inv(a.conj()), "conj(A)^-1")):
        error = max(np.abs(m[r] / m[r, r] - inverse[r] / inverse[r, r]).max() for r in kept) if kept else 0.0
        if name == "A^-1" and error > 0.05:
            raise SystemExit(f"two-by-two case: M is {error:.3f} away from diag(lambda) A^-1")
        if name != "A^-1" and kept and error < 0.05 and abs(a[0, 1].imag) > 0.1 * abs(a[0, 1]):
            raise SystemExit("two-by-two case: M matches the inverse with the conjugated entry")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed-name", required=True)
    parser.add_argument("--prbs", type=int, default=24)
    parser.add_argument("--mode", choices=("random", "perf", "directed"), default="random")
    parser.add_argument("--omega", type=int, help="omega of every job (directed mode)")
    parser.add_argument("--layers", type=int, help="layer count of every PRB")
    parser.add_argument("--kind", help="channel kind of every PRB (directed mode)")
    parser.add_argument("--structure-only", action="store_true",
                        help="no expected values: only tags, order and the handshake rules are checked")
    parser.add_argument("--reset", action="store_true", help="reset once in mid-traffic")
    parser.add_argument("--tp", action="store_true",
                        help="transform-precoded rows in most PRBs, with expected values from the C model")
    args = parser.parse_args()

    rng = np.random.default_rng(seed_of(args.seed_name))
    # A stream of its own keeps every other draw of a named test as it was before the shifts
    shift_rng = np.random.default_rng(seed_of(args.seed_name + "-column-shifts"))
    model = None
    if not args.structure_only:
        sys.path.insert(0, os.environ.get("SSOR_MODEL_DIR", str(ROOT / "dv" / "gen")))
        import ssor_fixed as model  # noqa: E402
    lib = None
    tally = {"kept": 0, "kept_beside_erased": 0, "erased_alone": 0, "erased_whole": 0, "em": []}
    if args.tp:
        sys.path.insert(0, str(ROOT / "dv" / "gen"))
        import noise_floor  # noqa: E402
        lib = noise_floor.load_model(Path(args.out).parent / "model")

    lines = []
    perf = args.mode == "perf"
    if perf:
        lines.append("options 1 1 100 0 100 12 16")
    else:
        lines.append(f"options 1 0 {rng.integers(30, 95)} 10 {rng.integers(40, 95)} 3 24")
    if args.structure_only:
        lines[0] = "options 0" + lines[0][len("options 1"):]

    slot_job = {}
    reset_at = int(rng.integers(args.prbs // 3, 2 * args.prbs // 3)) if args.reset else -1
    for index in range(args.prbs):
        slot = int(rng.integers(0, 2))
        if index == reset_at:
            # The reset clears the settings of both slots
            slot_job = {}
        new_job = slot not in slot_job or rng.random() < 0.15 or args.mode == "directed"
        if new_job:
            sweeps = int(rng.integers(1, 5))
            omega = int(rng.choice([128, 192, 16, int(rng.integers(1, 255))]))
            if args.mode == "directed":
                # every sweep count with omega 1.0, 1.5, 0.125, and the extremes of the byte
                sweeps = 1 + index % 4
                omega = args.omega or (128, 192, 16, 1, 255)[(index // 4) % 5]
            scale = int(rng.choice([256, 128, 512, int(rng.integers(1, 65535))]))
            slot_job[slot] = (sweeps, omega, scale)
        sweeps, omega, scale = slot_job[slot]
        if args.mode == "directed":
            kinds = ("two_by_two", "identical", "zero_power", "iid", "correlated")
            kind = args.kind or kinds[index % len(kinds)]
        elif args.tp and index % 5 == 4:
            kind = ("zero_power", "identical")[(index // 5) % 2]
        else:
            kind = "correlated" if rng.random() < 0.5 else "iid"
        layers = 8 if perf else int(rng.integers(1, 9))
        if args.layers:
            layers = args.layers
        if kind in ("two_by_two", "identical") or (args.tp and kind == "zero_power"):
            layers = 2 if kind == "two_by_two" else max(layers, 2)
        snr_db = int(rng.integers(0, 31))
        re, im, e = make_prb(rng, kind, layers, snr_db)
        mods = [int(rng.integers(0, 4)) for _ in range(LAYERS)]
        reports = [int(rng.integers(0, 64)) for _ in range(LAYERS)]
        shifts = column_shifts(shift_rng, index, layers)
        prb = dict(slot=slot, prb=int(rng.integers(0, 273)), layers=layers, exponent=e, sweeps=sweeps, omega=omega,
                   llr_scale=scale, mods=mods, gram_re=re, gram_im=im, col_shift=shifts)
        tp_rows = 0
        if args.tp and index % 6 != 5:
            # the TP layer at each position in turn, a second one now and then, and the erased layers of the
            # identical and zero-power cases among them
            lane = index % layers
            if kind == "identical":
                lane = index % 2
            elif kind == "zero_power":
                lane = layers - 1 if (index // 10) % 2 == 0 else int(rng.integers(0, layers - 1))
            tp_rows = 1 << lane
            if index % 7 == 3 and layers > 1:
                tp_rows |= 1 << ((lane + 1) % layers)
        if tp_rows and model is not None:
            result = tp_expected(model, lib, prb, tp_rows, tally)
        else:
            result = expected(model, prb)
        if result and kind == "two_by_two":
            check_two_by_two(prb, result)
        head = [1 if new_job else 0, sweeps, omega, scale, 1 if index == reset_at else 0, slot, prb["prb"], layers, e]
        ctx = " ".join(f"{mods[l]} {reports[l]}" for l in range(LAYERS))
        lines.append("prb " + " ".join(str(v) for v in head) + " " + ctx)
        if tp_rows:
            lines.append(f"t {tp_rows:x}")
        # layer 7 first, so that one %h read fills col_shift[7:0] of the Gram item
        lines.append("c " + "".join(f"{c:x}" for c in reversed(prb["col_shift"])))
        entry = 0
        for i in range(LAYERS):
            for j in range(i, LAYERS):
                lines.append(f"g {entry} {re[i, j]} {im[i, j]}")
                entry += 1
        if result:
            for r in range(LAYERS):
                values = " ".join(f"{int(v)}" for pair in result["m16"][r] for v in pair)
                lines.append(f"m {r} {int(result['erased'][r])} {int(result['beta'][r])} {result['em'][r]} {values}")
            for l in range(layers):
                lines.append(f"s {l} {result['gain'][l]:08x} {result['inv_diag'][l]:08x} {result['sinr'][l]:08x} "
                             f"{result['noise'][l]:08x}")
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    if args.tp:
        em = tally["em"]
        print(f"TP rows: {tally['kept']} kept ({tally['kept_beside_erased']} beside erased layers), "
              f"{tally['erased_alone']} erased beside kept layers, {tally['erased_whole']} erased with every layer, "
              f"em of kept TP rows {min(em) if em else '-'} to {max(em) if em else '-'}")
        if model is not None and not (tally["kept"] and tally["kept_beside_erased"] and tally["erased_alone"]):
            raise SystemExit("a TP outcome did not occur in the cases")


if __name__ == "__main__":
    main()
