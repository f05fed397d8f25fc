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


def expected(model, prb):
    if model is None:
        return None
    gram = prb["gram_re"] + 1j * prb["gram_im"]
    qm = [2 * (m + 1) for m in prb["mods"]]
    out = model.ssor_prb(gram, prb["exponent"], prb["layers"], qm, prb["omega"], prb["sweeps"], prb["llr_scale"],
                         prb["col_shift"])
    bits = {key: np.asarray(out[key], np.float32).view(np.uint32) for key in ("gain", "inv_diag", "sinr")}
    return {
        "em": [int(v) for v in np.broadcast_to(np.asarray(out["em"]).reshape(-1), (LAYERS,))],
        "m16": [[(int(out["m_re"][r, c]), int(out["m_im"][r, c])) for c in range(LAYERS)] for r in range(LAYERS)],
        "erased": [bool(v) for v in out["erased"]],
        "beta": [int(v) for v in out["beta"]],
        "gain": [int(v) for v in bits["gain"]],
        "inv_diag": [int(v) for v in bits["inv_diag"]],
        "sinr": [int(v) for v in bits["sinr"]],
    }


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
    args = parser.parse_args()

    rng = np.random.default_rng(seed_of(args.seed_name))
    # A stream of its own keeps every other draw of a named test as it was before the shifts
    shift_rng = np.random.default_rng(seed_of(args.seed_name + "-column-shifts"))
    model = None
    if not args.structure_only:
        sys.path.insert(0, os.environ.get("SSOR_MODEL_DIR", str(ROOT / "dv" / "gen")))
        import ssor_fixed as model  # noqa: E402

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
        else:
            kind = "correlated" if rng.random() < 0.5 else "iid"
        layers = 8 if perf else int(rng.integers(1, 9))
        if args.layers:
            layers = args.layers
        if kind in ("two_by_two", "identical"):
            layers = 2 if kind == "two_by_two" else max(layers, 2)
        snr_db = int(rng.integers(0, 31))
        re, im, e = make_prb(rng, kind, layers, snr_db)
        mods = [int(rng.integers(0, 4)) for _ in range(LAYERS)]
        reports = [int(rng.integers(0, 64)) for _ in range(LAYERS)]
        shifts = column_shifts(shift_rng, index, layers)
        prb = dict(slot=slot, prb=int(rng.integers(0, 273)), layers=layers, exponent=e, sweeps=sweeps, omega=omega,
                   llr_scale=scale, mods=mods, gram_re=re, gram_im=im, col_shift=shifts)
        result = expected(model, prb)
        if result and kind == "two_by_two":
            check_two_by_two(prb, result)
        head = [1 if new_job else 0, sweeps, omega, scale, 1 if index == reset_at else 0, slot, prb["prb"], layers, e]
        ctx = " ".join(f"{mods[l]} {reports[l]}" for l in range(LAYERS))
        lines.append("prb " + " ".join(str(v) for v in head) + " " + ctx)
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
                lines.append(f"s {l} {result['gain'][l]:08x} {result['inv_diag'][l]:08x} {result['sinr'][l]:08x}")
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
