#!/usr/bin/env python3
"""Checks the transform-precoding reference of tp_reference.py."""

import hashlib
import itertools
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402
import noise_floor  # noqa: E402
import tp_reference as tp  # noqa: E402

SIGMAS = 4.0
BOUND_LIMIT_DB = 0.1

# At the cases' usual quarter of full scale a faded port clips a few IQ parts in 10^5, which alone costs the measured
# SINR 0.5 dB at 30 dB. We run at an eighth, where no part clips and the rounding noise is still negligible.
FULL_SCALE = 0.125

# Erased PRBs leave a band of zeros whose leakage spreads over few degrees of freedom, so those runs take more
# data symbols to reach the same standard error
ERASED_SYMBOLS = 320
D_Q = {"QPSK": 1 / np.sqrt(2), "16QAM": 1 / np.sqrt(10), "64QAM": 1 / np.sqrt(42), "256QAM": 1 / np.sqrt(170)}
failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message)
    if not condition:
        failures.append(message)


def rng_for(name):
    """Generator of a named seed. Every character counts, where noise_floor.seed_value reads only the first eight."""
    return np.random.default_rng(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def statistical_bound_db(delivered):
    return float(tp.db(1.0 + SIGMAS * delivered.error_se))


# Sizes

def sizes():
    products = sorted(2**a * 3**b * 5**c for a, b, c in itertools.product(range(9), range(6), range(4))
                      if 2**a * 3**b * 5**c <= tp.PRB_LIMIT)
    check(len(tp.ALLOWED_PRB_COUNTS) == 53, f"{len(tp.ALLOWED_PRB_COUNTS)} allowed sizes, expected 53")
    check(list(tp.ALLOWED_PRB_COUNTS) == products, "sizes equal the products 2^a 3^b 5^c up to 270")
    check(tp.ALLOWED_PRB_COUNTS[0] == 1 and tp.ALLOWED_PRB_COUNTS[-1] == 270, "smallest 1 PRB, largest 270")
    refused = [n for n in (0, 7, 11, 13, 14, 49, 271, 272, 273, 288) if tp.is_allowed(n)]
    check(not refused, f"0, 7, 11, 13, 14, 49, 271 to 273 and 288 refused (accepted: {refused})")

    # Plan: every M = 12 N splits into two factors of at most 64
    unsplit = [n for n in tp.ALLOWED_PRB_COUNTS
               if not any(12 * n % m1 == 0 and 12 * n // m1 <= 64 for m1 in range(1, 65))]
    check(not unsplit, f"every M = 12 N is M1 M2 with both at most 64 (not: {unsplit})")

    try:
        tp.draw_symbols(rng_for("tp-sizes"), "QPSK", 7, 1)
        check(False, "draw_symbols refuses 7 PRBs")
    except ValueError:
        check(True, "draw_symbols refuses 7 PRBs")


# DFT and IDFT

def direct_dft(x):
    """TS 38.211 section 6.3.1.4 summed term by term, in blocks of rows."""
    size = x.shape[-1]
    index = np.arange(size)
    out = np.zeros(size, dtype=complex)
    for start in range(0, size, 256):
        k = index[start:start + 256]
        phase = np.exp(-2j * np.pi * ((np.outer(k, index)) % size) / size)
        out[start:start + 256] = phase @ x / np.sqrt(size)
    return out


def dft_round_trip():
    rng = rng_for("tp-dft-hazel")
    worst = 0.0
    energy = 0.0
    for prbs in tp.ALLOWED_PRB_COUNTS:
        size = 12 * prbs
        x = (rng.standard_normal((3, size)) + 1j * rng.standard_normal((3, size))) / np.sqrt(2)
        freq = tp.transform_precode(x)
        worst = max(worst, float(np.max(np.abs(tp.transform_deprecode(freq) - x))))
        energy = max(energy, float(np.max(np.abs(np.sum(np.abs(freq) ** 2, axis=1) / np.sum(np.abs(x) ** 2, axis=1)
                                                 - 1.0))))
    check(worst < 1e-12, f"IDFT of the DFT returns the symbols for all 53 sizes (worst {worst:.1e})")
    check(energy < 1e-12, f"the DFT keeps the energy of every symbol (worst {energy:.1e})")

    worst = 0.0
    for prbs in (1, 2, 3, 5, 9, 25, 45, 270):
        x = tp.draw_symbols(rng, "64QAM", prbs, 1)
        worst = max(worst, float(np.max(np.abs(x.freq[0] - direct_dft(x.time[0])))))
    check(worst < 1e-9, f"DFT equals the sum of TS 38.211 6.3.1.4 at 1 to 270 PRBs (worst {worst:.1e})")

    # The IDFT must be the inverse, not a second forward DFT
    x = tp.draw_symbols(rng, "QPSK", 4, 1)
    check(np.max(np.abs(tp.transform_precode(x.freq) - x.time)) > 0.1, "a second DFT does not return the symbols")


# Constellations

def mapping():
    for name, qm in tp.MODULATIONS.items():
        patterns = np.array(list(itertools.product((0, 1), repeat=qm)), dtype=np.int64)
        # pi/2-BPSK gets both bits at both rotations
        bits = patterns.ravel() if qm > 1 else np.array([0, 0, 1, 1])
        points = tp.map_bits(bits, name)
        check(len(points) == bits.size // qm, f"{name}: one point per {qm} bits")
        mean = float(np.mean(np.abs(points) ** 2))
        check(abs(mean - 1.0) < 1e-12, f"{name}: mean energy over every bit pattern {mean:.15f}")
        if name in D_Q:
            levels = np.concatenate([points.real, points.imag]) / D_Q[name]
            odd = np.all(np.abs(levels - np.round(levels)) < 1e-9) and np.all(np.round(levels) % 2 == 1)
            check(odd, f"{name}: axis levels are odd multiples of d_Q = {D_Q[name]:.4f}")
            check(len(set(np.round(points, 9))) == 2 ** qm, f"{name}: {2 ** qm} distinct points")

    # pi/2-BPSK, TS 38.211 section 5.1.1 written out
    rng = rng_for("tp-mapping-alder")
    bits = rng.integers(0, 2, 1001)
    expected = np.exp(0.5j * np.pi * (np.arange(bits.size) % 2)) * ((1 - 2 * bits) + 1j * (1 - 2 * bits)) / np.sqrt(2)
    points = tp.map_bits(bits, "pi/2-BPSK")
    check(np.max(np.abs(points - expected)) < 1e-12, "pi/2-BPSK equals exp(j pi/2 (i mod 2)) (1-2b)(1+j)/sqrt(2)")
    check(abs(np.mean(np.abs(points) ** 2) - 1.0) < 1e-12, "pi/2-BPSK: unit energy")

    # Rotation by time index n in every data symbol, since M is even
    for prbs in (1, 5, 45, 270):
        x = tp.draw_symbols(rng, "pi/2-BPSK", prbs, 3)
        plain = (1 - 2 * x.bits[..., 0]) * (1 + 1j) / np.sqrt(2)
        rotation = x.time / plain
        expected = np.where(np.arange(12 * prbs) % 2 == 0, 1.0, 1j)[None, :]
        check(np.max(np.abs(rotation - expected)) < 1e-12,
              f"pi/2-BPSK at {prbs} PRBs: rotation 1, j, 1, j by time index in each of 3 data symbols")
    check(x.bits.shape == (3, 3240, 1), "pi/2-BPSK carries one bit per symbol")


# Channels and estimates

def tp_run(rng, channel, snr_db, blocks, modulation, data_symbols, noise_spread_db=4.0, filters=None):
    """Draws a TP UE over its PRBs and equalizes it.

    blocks lists (prbs, lanes, tp_lane, lane_gain_db, identical_lanes) runs of PRBs in the UE's order; the lanes
    other than tp_lane carry 16-QAM layers of other UEs. filters(hq, table, lane) may replace the MMSE row."""
    channels, tp_lanes, layouts = [], [], []
    for prbs, lanes, lane, gain_db, identical in blocks:
        channels += tp.draw_channels(rng, channel, prbs, lanes, identical, gain_db)
        tp_lanes += [lane] * prbs
        layouts += [(lanes, lane)] * prbs
    variance = case_image.noise_profile({"snr_db": snr_db, "noise_spread_db": noise_spread_db}, rng)
    hq, table, _ = tp.quantize_job(channels, variance, FULL_SCALE)
    symbols = tp.draw_symbols(rng, modulation, len(hq), data_symbols)

    received, clipped = [], 0
    for position, (h, (lanes, lane)) in enumerate(zip(hq, layouts)):
        x = np.zeros((data_symbols, lanes, 12), dtype=complex)
        for other in range(lanes):
            if other != lane:
                x[:, other, :] = case_image.modulate(rng, 4, "16QAM", data_symbols * 12)[0].reshape(data_symbols, 12)
        x[:, lane, :] = tp.prb_symbols(symbols, position)
        y, count = tp.receive(rng, h, x, table)
        received.append(y)
        clipped += count

    a, rows, flags = [], [], []
    for h, lane in zip(hq, tp_lanes):
        a_prb, w = tp.mmse(h, table)
        a.append(a_prb[lane])
        rows.append(w[lane] if filters is None else filters(h, table, lane))
        flags.append(tp.erasures(h, table)[lane])
    return dict(hq=hq, table=table, symbols=symbols, received=received, clipped=clipped, a=np.array(a), rows=rows,
                flags=flags, lanes=tp_lanes)


def measure(run, erased=None):
    freq = tp.equalize(run["rows"], run["received"], erased)
    return tp.delivered_sinr(tp.transform_deprecode(freq), run["symbols"].time)


def compare(label, reference_sinr, delivered, mu_bar):
    deviation = float(tp.db(delivered.sinr / reference_sinr))
    bound = statistical_bound_db(delivered)
    gain_off = abs(delivered.gain - mu_bar) / abs(mu_bar)
    gain = delivered.gain
    print(f"      {label}: reference {tp.db(reference_sinr):7.3f} dB, measured {tp.db(delivered.sinr):7.3f} dB, "
          f"deviation {deviation:+.4f} dB, bound {bound:.4f} dB; gain {gain.real:.5f}{gain.imag:+.5f}j "
          f"against mu-bar {abs(mu_bar):.5f}")
    check(bound < BOUND_LIMIT_DB, f"{label}: statistical bound {bound:.4f} dB below {BOUND_LIMIT_DB} dB")
    check(abs(deviation) <= bound, f"{label}: measured SINR within {SIGMAS:g} standard errors of the reference")
    check(gain_off <= SIGMAS * delivered.gain_se + 1e-12,
          f"{label}: measured gain within {SIGMAS:g} standard errors of mu-bar ({gain_off:.2e})")


SINR_POINTS = {
    "rayleigh": [(0, "pi/2-BPSK"), (10, "16QAM"), (20, "64QAM"), (30, "256QAM")],
    "corr07": [(0, "QPSK"), (10, "16QAM"), (20, "64QAM"), (30, "256QAM")],
}
CHANNELS = {"rayleigh": {"model": "rayleigh"}, "corr07": {"model": "exponential", "rho": 0.7}}


def sinr_points(channel_name):
    """Analytic mu-bar / a-bar against the SINR measured on the time-domain estimates."""
    for snr_db, modulation in SINR_POINTS[channel_name]:
        label = f"{channel_name} {snr_db} dB {modulation}"
        rng = rng_for(f"tp-sinr-{channel_name}-{snr_db}db")

        # 25 PRBs alone, then 25 beside a 2-layer and a 1-layer UE with the TP layer third of four lanes
        run = tp_run(rng, CHANNELS[channel_name], snr_db, [(25, 1, 0, None, ()), (25, 4, 2, None, ())], modulation,
                     150)
        check(all(flag == "0" for flag in run["flags"]), f"{label}: no PRB of the TP layer is erased")
        check(run["clipped"] == 0, f"{label}: {run['clipped']} IQ parts clipped")
        reference = tp.exact_reference(run["a"])
        mean_prb = float(np.mean((1.0 - run["a"]) / run["a"]))
        print(f"      {label}: mean per-PRB SINR {tp.db(mean_prb):.3f} dB, a-bar {reference.a_bar:.6g}")
        compare(label, reference.sinr, measure(run), reference.mu_bar)


def sinr_rayleigh():
    sinr_points("rayleigh")


def sinr_corr07():
    sinr_points("corr07")


def frequency_selective():
    """Half the PRBs 20 dB down: mu-bar / a-bar holds and the mean per-PRB SINR is far off."""
    rng = rng_for("tp-notch-rowan")
    run = tp_run(rng, CHANNELS["rayleigh"], 10, [(30, 1, 0, None, ()), (30, 1, 0, [-20.0], ())], "16QAM", 120)
    reference = tp.exact_reference(run["a"])
    delivered = measure(run)
    compare("notch of 20 dB on 30 of 60 PRBs", reference.sinr, delivered, reference.mu_bar)
    mean_prb = float(np.mean((1.0 - run["a"]) / run["a"]))
    harmonic = float(1.0 / np.mean(run["a"] / (1.0 - run["a"])))
    for name, value in (("mean per-PRB SINR", mean_prb), ("harmonic mean of the per-PRB SINR", harmonic)):
        off = abs(float(tp.db(delivered.sinr / value)))
        check(off > statistical_bound_db(delivered),
              f"the {name} ({tp.db(value):.2f} dB) is {off:.2f} dB from the measured SINR, outside the bound")


# SSOR-mode quantities

def mis_regularized(rng):
    """Filters (G + c I)^-1 H'^H R^-1/2 with c drawn per PRB from 1/8 to 8, whose gains vary more than MMSE's."""
    def row(h, table, lane):
        variance = noise_floor.floored_variance(table)
        hw = h / np.sqrt(variance)[:, None]
        c = 2.0 ** rng.uniform(-3.0, 3.0)
        inverse = np.linalg.inv(hw.conj().T @ hw + c * np.eye(h.shape[1]))
        return (inverse @ hw.conj().T / np.sqrt(variance)[None, :])[lane]
    return row


def ssor_quantities():
    # a-bar straight from a(p), which 1 - mean(1 - a) would round away at 120 dB
    a = 1e-12 * (1.0 + np.arange(10) / 10.0)
    exact = tp.exact_reference(a)
    check(abs(exact.a_bar / np.mean(a) - 1.0) < 1e-12 and abs(tp.db(exact.sinr) - 10 * np.log10(1 / 1.45e-12)) < 1e-6,
          f"a-bar of a(p) near 1e-12 kept to full precision ({tp.db(exact.sinr):.6f} dB)")

    # On MMSE rows: g = 1 - a, v = a (1 - a), and both formulas agree
    rng = rng_for("tp-ssor-linden")
    run = tp_run(rng, CHANNELS["corr07"], 0, [(20, 1, 0, None, ()), (20, 3, 1, None, ())], "QPSK", 2)
    pairs = [tp.filter_gain_and_noise(w, h, run["table"], lane) for w, h, lane in zip(run["rows"], run["hq"],
                                                                                       run["lanes"])]
    g = np.array([p[0] for p in pairs])
    v = np.array([p[1] for p in pairs])
    a = run["a"]
    check(np.max(np.abs(g - (1.0 - a))) < 1e-9, f"MMSE rows: g = 1 - a (worst {np.max(np.abs(g - (1 - a))):.1e})")
    check(np.max(np.abs(v - a * (1.0 - a)) / (a * (1.0 - a))) < 1e-9, "MMSE rows: v = a (1 - a)")
    exact = tp.exact_reference(a)
    ssor = tp.ssor_reference(g, v)
    check(abs(ssor.sinr / exact.sinr - 1.0) < 1e-9 and abs(ssor.mu_bar - exact.mu_bar) < 1e-9,
          f"MMSE rows: mean g and mean v + mean (g - mu-bar)^2 give mu-bar / a-bar ({tp.db(exact.sinr):.4f} dB)")
    erased = np.zeros(len(a), bool)
    erased[5:9] = True
    exact = tp.exact_reference(a, erased)
    ssor = tp.ssor_reference(g, v, erased)
    check(abs(ssor.sinr / exact.sinr - 1.0) < 1e-9, "4 of 40 PRBs erased: g = v = 0 gives the same as a(p) = 1")
    check(tp.ssor_reference(g, v, np.ones(len(a), bool)).sinr == 0.0 and tp.exact_reference(a, np.ones(len(a),
                                                                                                     bool)).sinr == 0.0,
          "every PRB erased: SINR 0 in both modes")

    # Filters other than MMSE, against the measured SINR
    for channel_name, snr_db in (("corr07", 0), ("rayleigh", 10)):
        label = f"mis-regularized filters, {channel_name} {snr_db} dB"
        rng = rng_for(f"tp-ssor-{channel_name}-{snr_db}db")
        run = tp_run(rng, CHANNELS[channel_name], snr_db, [(24, 1, 0, None, ()), (24, 4, 3, None, ())], "64QAM",
                     ERASED_SYMBOLS, filters=mis_regularized(rng))
        pairs = [tp.filter_gain_and_noise(w, h, run["table"], lane) for w, h, lane in zip(run["rows"], run["hq"],
                                                                                           run["lanes"])]
        g = np.array([p[0] for p in pairs])
        v = np.array([p[1] for p in pairs])
        reference = tp.ssor_reference(g, v)
        spread = float(np.mean(np.abs(g - reference.mu_bar) ** 2) / reference.npi)
        print(f"      {label}: g from {np.min(g.real):.3f} to {np.max(g.real):.3f}, gain spread {spread:.1%} of NPI")
        delivered = measure(run)
        compare(label, reference.sinr, delivered, reference.mu_bar)
        without = abs(reference.mu_bar) ** 2 / float(np.mean(v))
        check(abs(tp.db(without / delivered.sinr)) > statistical_bound_db(delivered),
              f"{label}: leaving out mean (g - mu-bar)^2 moves the SINR outside the bound")

        erased = np.zeros(len(g), bool)
        erased[10:16] = True
        reference = tp.ssor_reference(g, v, erased)
        compare(f"{label}, 6 PRBs erased", reference.sinr, measure(run, erased), reference.mu_bar)


# Design review finding 29

def erased_prbs():
    right, wrong, ratio = tp.erased_prb_example()
    check(abs(right - 9.5) < 0.05, f"90 PRBs at 30 dB and 10 erased as a(p) = 1: {right:.3f} dB, about 9.5 dB")
    check(abs(wrong - 30.5) < 0.05, f"the same with a(p) = 0: {wrong:.3f} dB, about 30.5 dB")
    check(abs(ratio - 112) < 0.5, f"a-bar {ratio:.2f} times larger, so lambda about 112 times too large")

    # The full path: 256-QAM TP UE on 100 PRBs at 30 dB, two identical columns beside it on PRBs 40 to 49. Those
    # columns are 15 dB stronger, because a pivot is only unreliable once A_jj is above 2^13.
    rng = rng_for("tp-erased-prbs-willow")
    alone = {"model": "gram", "gram": "columns", "diag": 1000.0, "columns": [[1]]}
    beside = {"model": "gram", "gram": "columns", "diag": 1000.0, "columns": [[1, 0], [0, 1], [0, 1]]}
    blocks = [(alone, 40, 1, None), (beside, 10, 3, [0.0, 15.0, 15.0]), (alone, 50, 1, None)]
    channels, layouts = [], []
    for channel, prbs, lanes, gain_db in blocks:
        channels += tp.draw_channels(rng, channel, prbs, lanes, lane_gain_db=gain_db)
        layouts += [lanes] * prbs
    variance = case_image.noise_profile({"snr_db": 0.0}, rng)

    # The strong PRBs hold ports 3 times the RMS that sets the scale
    hq, table, _ = tp.quantize_job(channels, variance, FULL_SCALE / 4)
    data_symbols = ERASED_SYMBOLS
    symbols = tp.draw_symbols(rng, "256QAM", 100, data_symbols)
    received, clipped = [], 0
    for position, (h, lanes) in enumerate(zip(hq, layouts)):
        x = np.zeros((data_symbols, lanes, 12), dtype=complex)
        if lanes == 3:
            x[:, 1:, :] = case_image.modulate(rng, 4, "16QAM", data_symbols * 24)[0].reshape(data_symbols, 2, 12)
        x[:, 0, :] = tp.prb_symbols(symbols, position)
        y, count = tp.receive(rng, h, x, table)
        received.append(y)
        clipped += count
    check(clipped == 0, f"{clipped} IQ parts clipped")

    a = np.array([tp.mmse(h, table)[0][0] for h in hq])
    flags = [tp.erasures(h, table)[0] for h in hq]
    erased = np.array([flag == "1" for flag in flags])
    check(list(np.flatnonzero(erased)) == list(range(40, 50)) and "a" not in flags,
          "the pivot rule erases the TP layer on PRBs 40 to 49 and no other")
    per_prb = tp.db((1.0 - a) / a)
    check(np.max(np.abs(per_prb - 30.0)) < 0.05,
          f"per-PRB MMSE SINR of the TP layer {np.min(per_prb):.3f} to {np.max(per_prb):.3f} dB")

    reference = tp.exact_reference(a, erased)
    a_zero = a.copy()
    a_zero[erased] = 0.0
    inflated = tp.exact_reference(a_zero)
    print(f"      reference {tp.db(reference.sinr):.3f} dB, with a(p) = 0 on erased PRBs "
          f"{tp.db(inflated.sinr):.3f} dB, a-bar ratio {reference.a_bar / inflated.a_bar:.1f}")
    check(abs(tp.db(reference.sinr) - 9.5) < 0.05, f"reference {tp.db(reference.sinr):.3f} dB, about 9.5 dB")
    check(abs(tp.db(inflated.sinr) - 30.5) < 0.1, f"a(p) = 0 gives {tp.db(inflated.sinr):.3f} dB, about 30.5 dB")

    rows = [tp.mmse(h, table)[1][0] for h in hq]
    freq = tp.equalize(rows, received, erased)
    delivered = tp.delivered_sinr(tp.transform_deprecode(freq), symbols.time)
    compare("TP rows zeroed on PRBs 40 to 49", reference.sinr, delivered, reference.mu_bar)
    check(tp.db(inflated.sinr / delivered.sinr) > 20.0, "the SINR with a(p) = 0 is more than 20 dB above the measured")


CASES = {
    "sizes": sizes,
    "dft_round_trip": dft_round_trip,
    "mapping": mapping,
    "sinr_rayleigh": sinr_rayleigh,
    "sinr_corr07": sinr_corr07,
    "frequency_selective": frequency_selective,
    "ssor_quantities": ssor_quantities,
    "erased_prbs": erased_prbs,
}


def main():
    names = sys.argv[1:] or list(CASES)
    for name in names:
        if name not in CASES:
            sys.exit(f"unknown case {name}; cases: {' '.join(CASES)}")
        print(f"{name}:")
        CASES[name]()
    if failures:
        print(f"{len(failures)} check(s) failed")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
