#!/usr/bin/env python3
"""Transform-precoded UEs: allowed sizes, symbols, and the double-precision receiver reference."""

import argparse
import sys
from collections import namedtuple
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402
import noise_floor  # noqa: E402

try:
    from py3gpp import nrSymbolModulate
except ImportError:
    sys.exit("tp_reference: py3gpp is not installed (pip install py3gpp==0.6.0)")

PORTS = case_image.PORTS
SUBCARRIERS = case_image.SUBCARRIERS
ALL_PORTS = 0xFFFFFFFF
PRB_LIMIT = 270

# Case names, Qm and the py3gpp name of each modulation
MODULATIONS = {"pi/2-BPSK": 1, "QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}
PY3GPP_NAMES = {"pi/2-BPSK": "pi/2-bpsk", "QPSK": "qpsk", "16QAM": "16qam", "64QAM": "64qam", "256QAM": "256qam"}


# Allocation sizes

def is_allowed(prbs):
    """True for N = 2^a 3^b 5^c from 1 to 270."""
    if not 1 <= prbs <= PRB_LIMIT:
        return False
    for factor in (2, 3, 5):
        while prbs % factor == 0:
            prbs //= factor
    return prbs == 1


ALLOWED_PRB_COUNTS = tuple(n for n in range(1, PRB_LIMIT + 1) if is_allowed(n))
assert len(ALLOWED_PRB_COUNTS) == 53


# Symbols

TpSymbols = namedtuple("TpSymbols", "modulation prbs time freq bits")
TpSymbols.__doc__ = """One TP UE's data symbols: time (data symbol, n) are the modulation symbols, freq (data symbol,
k) their DFT, bits (data symbol, n, Qm) the codeword in TS 38.211 order."""


def map_bits(bits, modulation):
    """Constellation points of TS 38.211 section 5.1 through py3gpp, one per Qm bits.

    pi/2-BPSK takes its rotation from the position in bits, so a codeword must be mapped in one call."""
    return np.asarray(nrSymbolModulate(np.asarray(bits, dtype=np.int64), PY3GPP_NAMES[modulation]), dtype=complex)


def transform_precode(time):
    """M-point DFT with 1/sqrt(M) of each data symbol (the last axis), TS 38.211 section 6.3.1.4."""
    return np.fft.fft(time, axis=-1, norm="ortho")


def transform_deprecode(freq):
    return np.fft.ifft(freq, axis=-1, norm="ortho")


def draw_symbols(rng, modulation, prbs, data_symbols):
    """Random codeword of a TP UE over prbs PRBs and its transform-precoded symbols."""
    if not is_allowed(prbs):
        raise ValueError(f"{prbs} PRBs is not an allowed transform-precoding size")
    qm = MODULATIONS[modulation]
    size = SUBCARRIERS * prbs
    bits = rng.integers(0, 2, data_symbols * size * qm)
    time = map_bits(bits, modulation).reshape(data_symbols, size)
    return TpSymbols(modulation, prbs, time, transform_precode(time), bits.reshape(data_symbols, size, qm))


def prb_symbols(tp, position):
    """Frequency-domain symbols of the UE's PRB at position (0 for its lowest PRB), data symbol by subcarrier."""
    return tp.freq[:, SUBCARRIERS * position:SUBCARRIERS * (position + 1)]


# Channels and received samples, drawn as case_image.py draws them

def draw_channels(rng, channel, prbs, lanes, identical_lanes=(), lane_gain_db=None):
    """Unit-power channel of each PRB, ports x lanes, for a case's channel entry."""
    gains = np.ones(lanes) if lane_gain_db is None else 10.0 ** (np.asarray(lane_gain_db, float) / 20.0)
    channels = []
    if channel["model"] == "gram":
        small = case_image.gram_factor(channel, lanes)
        for _ in range(prbs):
            basis = rng.standard_normal((PORTS, small.shape[0])) + 1j * rng.standard_normal((PORTS, small.shape[0]))
            basis, _ = np.linalg.qr(basis)
            channels.append(basis @ small * gains[None, :])
        return channels
    factor = case_image.correlation_factor({"channel": channel})
    for _ in range(prbs):
        h = (rng.standard_normal((PORTS, lanes)) + 1j * rng.standard_normal((PORTS, lanes))) / np.sqrt(2.0)
        if factor is not None:
            h = factor @ h
        for first, second in identical_lanes:
            h[:, second] = h[:, first]
        channels.append(h * gains[None, :])
    return channels


def quantize_job(channels, variance, full_scale=0.25):
    """Channels in int16 LSBs and the noise table, with the strongest port's RMS at full_scale of int16."""
    power = np.mean([np.sum(np.abs(h) ** 2, axis=1) for h in channels], axis=0) + variance
    scale = full_scale * case_image.INT16_MAX / np.sqrt(power.max())
    quantized = []
    for h in channels:
        re, im = case_image.quantize(h * scale)
        quantized.append(re + 1j * im)
    return quantized, np.round(variance * scale**2).astype(np.int64), scale


def receive(rng, hq, symbols, table):
    """IQ of one PRB, data symbol x subcarrier x port, from symbols (data symbol, lane, subcarrier).

    Returns the rounded, saturated samples and the number of parts that clipped."""
    count = symbols.shape[0]
    noise = rng.standard_normal((count, PORTS, SUBCARRIERS)) + 1j * rng.standard_normal((count, PORTS, SUBCARRIERS))
    y = hq[None] @ symbols + noise * np.sqrt(table / 2.0)[None, :, None]
    clipped = int(np.sum(np.abs(y.real) > case_image.INT16_MAX) + np.sum(np.abs(y.imag) > case_image.INT16_MAX))
    re, im = case_image.quantize(y)
    return np.transpose(re + 1j * im, (0, 2, 1)), clipped


# MMSE per subcarrier

def port_enables(port_mask):
    return np.array([(port_mask >> p) & 1 for p in range(PORTS)], dtype=bool)


def mmse(h, noise, port_mask=ALL_PORTS):
    """a = diag(A^-1) and the biased MMSE filter rows W (lanes x ports) of one channel (ports x lanes).

    A = H^H R^-1 H + I on the floored variances, as the CP-OFDM reference forms it, and W y = mu s + e per layer."""
    variance = noise_floor.floored_variance(noise, port_mask)
    inverse_sigma = np.where(port_enables(port_mask), 1.0 / np.sqrt(variance), 0.0)
    hw = h * inverse_sigma[:, None]
    inverse = np.linalg.inv(hw.conj().T @ hw + np.eye(h.shape[1]))
    return np.real(np.diag(inverse)), inverse @ hw.conj().T * inverse_sigma[None, :]


def erasures(h, noise, port_mask=ALL_PORTS):
    """The block's erasure of each lane predicted by the CP-OFDM reference: "1", "0" or "a" (either way)."""
    return case_image.reference_prb(h, noise, port_mask)[1]


def filter_gain_and_noise(w, h, noise, lane, port_mask=ALL_PORTS):
    """Gain g = w h_lane and interference plus noise v of the filter row w on one channel."""
    variance = noise_floor.floored_variance(noise, port_mask)
    response = w @ h
    others = np.sum(np.abs(np.delete(response, lane)) ** 2)
    return response[lane], others + np.sum(np.abs(w) ** 2 * np.where(port_enables(port_mask), variance, 0.0))


def equalize(filters, received, erased=None):
    """Phase-1 estimates of a TP UE (data symbol x allocation subcarrier) from its PRBs in ascending order.

    filters holds the TP layer's row of each PRB and received its IQ (data symbol x subcarrier x port). An erased
    PRB's row is zero."""
    blocks = []
    for position, (w, y) in enumerate(zip(filters, received)):
        if erased is not None and erased[position]:
            w = np.zeros_like(w)
        blocks.append(y @ w)
    return np.concatenate(blocks, axis=1)


# TP SINR

ExactReference = namedtuple("ExactReference", "a a_bar mu_bar sinr")
SsorReference = namedtuple("SsorReference", "mu_bar npi sinr")


def exact_reference(a, erased=None):
    """Post-IDFT SINR of exact mode from a(p) of every PRB of the UE; an erased PRB counts as a(p) = 1."""
    a = np.array(a, dtype=float)
    if erased is not None:
        a[np.asarray(erased, dtype=bool)] = 1.0

    # a-bar is averaged directly; 1 - mu-bar loses its digits at high SINR
    a_bar = float(np.mean(a))
    mu_bar = 1.0 - a_bar
    return ExactReference(a, a_bar, mu_bar, mu_bar / a_bar)


def ssor_reference(g, v, erased=None):
    """Post-IDFT SINR of SSOR mode from the per-PRB filter gain g and interference plus noise v."""
    g = np.array(g, dtype=complex)
    v = np.array(v, dtype=float)
    if erased is not None:
        g[np.asarray(erased, dtype=bool)] = 0.0
        v[np.asarray(erased, dtype=bool)] = 0.0
    mu_bar = complex(np.mean(g))
    npi = float(np.mean(v) + np.mean(np.abs(g - mu_bar) ** 2))
    sinr = abs(mu_bar) ** 2 / npi if npi > 0.0 else 0.0
    return SsorReference(mu_bar, npi, sinr)


Delivered = namedtuple("Delivered", "gain sinr error_se gain_se")
Delivered.__doc__ = """SINR of time-domain estimates against the sent symbols with the least-squares gain. error_se
and gain_se are the relative standard errors of the error power and of the gain, from data-symbol batches."""


def delivered_sinr(estimates, sent):
    """Measured on data symbol x time index arrays; needs at least two data symbols for the standard errors."""
    if estimates.shape != sent.shape or estimates.shape[0] < 2:
        raise ValueError("delivered_sinr needs matching arrays of two or more data symbols")
    gain = np.sum(estimates * sent.conj()) / np.sum(np.abs(sent) ** 2)
    error = np.mean(np.abs(estimates - gain * sent) ** 2, axis=1)
    batches = np.sum(estimates * sent.conj(), axis=1) / np.sum(np.abs(sent) ** 2, axis=1)
    count = estimates.shape[0]
    error_se = float(np.std(error, ddof=1) / np.sqrt(count) / np.mean(error))
    gain_se = float(np.std(batches, ddof=1) / np.sqrt(count) / abs(gain))
    sinr = float(abs(gain) ** 2 * np.mean(np.abs(sent) ** 2) / np.mean(error))
    return Delivered(gain, sinr, error_se, gain_se)


def db(value):
    return 10.0 * np.log10(value)


# Finding of the design review: a(p) = 0 on erased PRBs

def erased_prb_example(per_prb_sinr_db=30.0, kept=90, erased=10):
    """Exact-mode TP SINR in dB with erased PRBs counted as a(p) = 1, and as a(p) = 0, and the ratio of a-bar."""
    a_kept = 1.0 / (1.0 + 10.0 ** (per_prb_sinr_db / 10.0))
    right = exact_reference([a_kept] * (kept + erased), [False] * kept + [True] * erased)
    wrong = exact_reference([a_kept] * kept + [0.0] * erased)
    return db(right.sinr), db(wrong.sinr), right.a_bar / wrong.a_bar


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", action="store_true", help="print the allowed PRB counts and M = 12 N")
    args = parser.parse_args()
    if args.sizes:
        for prbs in ALLOWED_PRB_COUNTS:
            print(f"{prbs:4} PRBs, M = {SUBCARRIERS * prbs}")
    right, wrong, ratio = erased_prb_example()
    print(f"90 PRBs at 30 dB and 10 erased: {right:.2f} dB with a(p) = 1, {wrong:.2f} dB with a(p) = 0, "
          f"a-bar {ratio:.1f} times apart")


if __name__ == "__main__":
    main()
