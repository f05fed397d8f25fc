#!/usr/bin/env python3
"""Builds a memory image, its sidecar and the double-precision MMSE reference from a case definition."""

import argparse
import json
import struct
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import noise_floor  # noqa: E402

try:
    from py3gpp import nrSymbolModulate
except ImportError:
    sys.exit("case_image: py3gpp is not installed (pip install py3gpp==0.6.0)")

ROOT = Path(__file__).resolve().parent.parent.parent
CASE_DIR = ROOT / "dv" / "tests" / "cases"

PORTS = 32
SUBCARRIERS = 12
SYMBOLS = 14
MAX_PRBS = 273
INT16_MAX = 32767
PIVOT_RATIO = 4096.0
GAIN_CAP = 4096.0

# Memory map of a case image
DESC_BASE = 0x7000_0000_0000
CPL_BASE = 0x7100_0000_0000
RING_LOG2 = 2
UE_BASE = 0x0000_1000_0000
GROUP_BASE = 0x0000_1000_1000
NOISE_BASE = 0x0000_1000_2000
REPORT_BASE = 0x0000_1000_3000
CHAN_BASE = 0x0000_2000_0000
IQ_BASE = 0x0000_3000_0000
IQ_STRIDE = MAX_PRBS * SUBCARRIERS * PORTS * 4
LLR_BASE = 0x0000_4000_0000
LLR_SPACING = 0x0100_0000

MODULATIONS = {"QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}

# Erasure decisions within this factor of the pivot or gain threshold are left open,
# because the block's whitening factors carry about 2^-15 relative error and
# the cancellation in a near-singular pivot multiplies it by up to 4096.
ERASE_MARGIN = 2.0


def load_case(name):
    path = Path(name)
    if not path.suffix:
        path = CASE_DIR / f"{name}.json"
    case = json.loads(path.read_text())
    case.setdefault("name", path.stem)
    return case


class Layout:
    """Group lanes, UE layers and report indices of a case."""

    def __init__(self, case):
        self.ues = []
        for ue in case["ues"]:
            mods = ue["modulation"]
            if isinstance(mods, str):
                mods = [mods] * ue["layers"]
            self.ues.append([MODULATIONS[m] for m in mods])
        self.ue_names = []
        for ue in case["ues"]:
            mods = ue["modulation"]
            self.ue_names.append([mods] * ue["layers"] if isinstance(mods, str) else list(mods))
        self.report_first = np.cumsum([0] + [len(q) for q in self.ues]).tolist()
        self.groups = case["groups"]
        self.prb_total = [0] * len(self.ues)
        for group in self.groups:
            for u in group["ues"]:
                self.prb_total[u] += group["prb_count"]

    def lanes(self, group):
        """(ue, layer, report index, byte offset) of each lane of a group."""
        out = []
        for u in group["ues"]:
            offset = 0
            for v, qm in enumerate(self.ues[u]):
                out.append((u, v, self.report_first[u] + v, offset))
                offset += qm
        return out

    def work_order(self):
        """(group index, prb) in the block's work order."""
        return [(g, group["first_prb"] + i) for g, group in enumerate(self.groups) for i in range(group["prb_count"])]


def correlation_factor(case):
    channel = case["channel"]
    if channel["model"] == "rayleigh":
        return None
    if channel["model"] == "exponential":
        index = np.arange(PORTS)
        return np.linalg.cholesky(channel["rho"] ** np.abs(index[:, None] - index[None, :]))
    raise ValueError(f"unknown channel model {channel['model']}")


def port_gains(case):
    gains = np.ones(PORTS)
    for port, gain_db in case.get("port_gain_db", {}).items():
        gains[int(port)] = 10.0 ** (gain_db / 20.0)
    for port in case.get("zero_ports", []):
        gains[port] = 0.0
    return gains


def gram_factor(channel, lanes):
    """A small matrix C whose Gram C^H C is the one the case asks for, in units of the noise variance."""
    if channel["gram"] == "exponential":
        index = np.arange(lanes)
        target = channel["diag"] * channel["rho"] ** np.abs(index[:, None] - index[None, :])
        return np.linalg.cholesky(target).conj().T
    if channel["gram"] == "columns":
        columns = np.array(channel["columns"], dtype=float).T
        if columns.shape[1] != lanes:
            raise ValueError(f"{columns.shape[1]} columns for {lanes} lanes")
        return np.sqrt(channel["diag"]) * columns / np.linalg.norm(columns, axis=0)
    raise ValueError(f"unknown Gram {channel['gram']}")


def zero_lanes(case, layout, group):
    """Lanes of a group whose UE layer is listed in its UE's zero_layers."""
    return [lane for lane, (u, v, _, _) in enumerate(layout.lanes(group)) if v in case["ues"][u].get("zero_layers", [])]


def layer_gains(case, layout, group):
    """Amplitude of each lane of a group from its UE's gain_db (one figure, or one per layer)."""
    gains = []
    for u, v, _, _ in layout.lanes(group):
        gain_db = case["ues"][u].get("gain_db", 0.0)
        if isinstance(gain_db, list):
            gain_db = gain_db[v]
        gains.append(10.0 ** (gain_db / 20.0))
    return np.array(gains)


def draw_channels(case, layout, rng):
    """Channel of every PRB in work order, ports x lanes, unit power per entry before the gains."""
    if case["channel"]["model"] == "gram":
        return draw_gram_channels(case, layout, rng)
    factor = correlation_factor(case)
    gains = port_gains(case)
    channels = []
    for g, _ in layout.work_order():
        lanes = len(layout.lanes(layout.groups[g]))
        h = (rng.standard_normal((PORTS, lanes)) + 1j * rng.standard_normal((PORTS, lanes))) / np.sqrt(2.0)
        if factor is not None:
            h = factor @ h
        for first, second in case.get("identical_lanes", []):
            h[:, second] = h[:, first]
        h[:, zero_lanes(case, layout, layout.groups[g])] = 0.0
        channels.append(gains[:, None] * h * layer_gains(case, layout, layout.groups[g])[None, :])
    return channels


def draw_gram_channels(case, layout, rng):
    """Channels with a fixed Gram, turned into 32 ports by a random orthonormal basis per PRB."""
    channels = []
    for g, _ in layout.work_order():
        small = gram_factor(case["channel"], len(layout.lanes(layout.groups[g])))
        rows = small.shape[0]
        basis = rng.standard_normal((PORTS, rows)) + 1j * rng.standard_normal((PORTS, rows))
        basis, _ = np.linalg.qr(basis)
        channels.append(basis @ small)
    return channels


def noise_profile(case, rng):
    """Noise variance per port relative to a unit-power channel entry."""
    spread = case.get("noise_spread_db", 0.0)
    offsets_db = rng.uniform(-spread / 2.0, spread / 2.0, PORTS) if spread else np.zeros(PORTS)
    for port, offset_db in case.get("port_noise_db", {}).items():
        offsets_db[int(port)] += offset_db
    variance = 10.0 ** ((offsets_db - case["snr_db"]) / 10.0)
    for port in case.get("zero_ports", []):
        variance[port] = 0.0
    return variance


def quantize(values):
    re = np.clip(np.round(values.real), -INT16_MAX, INT16_MAX).astype(np.int64)
    im = np.clip(np.round(values.imag), -INT16_MAX, INT16_MAX).astype(np.int64)
    return re, im


def shift_of(re, im):
    """Largest n from 0 to 15 with every value times 2^n within int16, 15 for all zeros."""
    high = max(int(np.max(re)), int(np.max(im)))
    low = min(int(np.min(re)), int(np.min(im)))
    for n in range(15, 0, -1):
        if high * (1 << n) <= INT16_MAX and low * (1 << n) >= -32768:
            return n
    return 0


def column_shifts(hq, table, port_mask):
    """Tile exponent eh, kmin and the shift c_j of every lane, taken from the whitened channel."""
    enabled = np.array([(port_mask >> p) & 1 for p in range(PORTS)], dtype=bool)
    re = np.where(enabled[:, None], np.real(hq), 0).astype(np.int64)
    im = np.where(enabled[:, None], np.imag(hq), 0).astype(np.int64)
    eh = shift_of(re, im)
    wp, kmin = noise_floor.whitening(table, port_mask)
    whitened = [np.clip(((part << eh) * wp[:, None] + (1 << 14)) >> 15, -INT16_MAX, INT16_MAX) for part in (re, im)]
    shifts = [shift_of(whitened[0][:, j], whitened[1][:, j]) for j in range(hq.shape[1])]
    return eh, kmin, shifts


def recip32(x):
    """recip() of doc/ldl.rst for a positive binary32 value: table seed and one Newton step."""
    x = np.float32(x)
    bits = int(x.view(np.uint32))
    exponent = ((bits >> 23) & 0xFF) - 127
    m = np.uint32((bits & 0x007FFFFF) | (127 << 23)).view(np.float32)
    index = (bits >> 15) & 0xFF
    seed = Fraction(512, 513 + 2 * index)
    y0 = np.float32(float(seed))
    # Round the table entry from the exact fraction, not from its double
    if abs(Fraction(float(np.nextafter(y0, np.float32(2)))) - seed) < abs(Fraction(float(y0)) - seed):
        y0 = np.nextafter(y0, np.float32(2))
    elif abs(Fraction(float(np.nextafter(y0, np.float32(0)))) - seed) < abs(Fraction(float(y0)) - seed):
        y0 = np.nextafter(y0, np.float32(0))
    t = np.float32(m * y0)
    u = np.float32(np.float32(2.0) - t)
    y1 = np.float32(y0 * u)
    return np.float32(np.ldexp(np.float64(y1), -exponent))


def zero_lane_sinr():
    """SINR statistic of a lane with an all-zero channel column in exact mode.

    Its Gram row and column are zero and A_jj = 1.0, so the lane decouples: a_j = recip(1.0), U_j = 1 - a_j and
    SINR_j = U_j recip(a_j), a small positive value where MMSE gives 0."""
    a = recip32(np.float32(1.0))
    gain = np.float32(np.float32(1.0) - a)
    return float(np.float32(gain * recip32(a)))


def reference_prb(h, variance, port_mask):
    """MMSE SINR per lane and the block's erasure rule, in double precision."""
    ports = [p for p in range(PORTS) if (port_mask >> p) & 1]
    v = noise_floor.floored_variance(variance, port_mask)[ports]
    hw = h[ports, :] / np.sqrt(v)[:, None]
    a = hw.conj().T @ hw + np.eye(h.shape[1])
    inverse_diag = np.real(np.diag(np.linalg.inv(a)))
    sinr = (1.0 - inverse_diag) / inverse_diag

    # LDL^H pivots with the floor at 1, as the factorization takes them
    size = a.shape[0]
    lower = np.eye(size, dtype=complex)
    pivots = np.zeros(size)
    ratio = np.zeros(size)
    for j in range(size):
        d = np.real(a[j, j]) - sum(abs(lower[j, k]) ** 2 * pivots[k] for k in range(j))
        ratio[j] = d * PIVOT_RATIO / np.real(a[j, j])
        pivots[j] = max(d, 1.0)
        for i in range(j + 1, size):
            lower[i, j] = (a[i, j] - sum(lower[i, k] * np.conj(lower[j, k]) * pivots[k] for k in range(j))) / pivots[j]

    # Lane i is erased when any pivot j >= i is unreliable
    erase = []
    for i in range(size):
        worst = ratio[i:].min()
        if worst < 1.0 / ERASE_MARGIN:
            erase.append("1")
        elif worst < ERASE_MARGIN:
            erase.append("a")
        else:
            erase.append("0")

    # Every lane is erased when a lane the pivots keep has A_ii (A^-1)_ii above 2^12
    gain = np.real(np.diag(a)) * inverse_diag
    kept = np.array([e == "0" for e in erase])
    open_or_kept = np.array([e != "1" for e in erase])
    if np.any(gain[kept] > GAIN_CAP * ERASE_MARGIN):
        erase = ["1"] * size
    elif np.any(gain[open_or_kept] > GAIN_CAP / ERASE_MARGIN):
        erase = ["a" if e == "0" else e for e in erase]
    return sinr, erase


def modulate(rng, qm, name, count):
    """Symbols and their bits, one row of qm bits per symbol."""
    bits = rng.integers(0, 2, count * qm)
    return np.asarray(nrSymbolModulate(bits, name), dtype=complex), bits.reshape(count, qm)


class Image:
    def __init__(self):
        self.lines = []

    def put(self, addr, data):
        data = bytes(data)
        for start in range(0, len(data), 1536):
            self.lines.append(f"{addr + start:012x} {data[start:start + 1536].hex()}")

    def write(self, path, header):
        with open(path, "w") as f:
            f.write(f"# {header}\n")
            f.write("\n".join(self.lines))
            f.write("\n")


def symbol_mask(case):
    mask = 0
    for symbol in case["data_symbols"]:
        mask |= 1 << symbol
    return mask


def mode_fields(case):
    """Mode and omega bytes: exact mode, or SSOR with its sweeps and omega (value/128)."""
    ssor = case.get("ssor")
    if not ssor:
        return 0, 0
    return 0x04 | (ssor["sweeps"] << 4), ssor["omega"]


def descriptor(case, layout):
    mode, omega = mode_fields(case)
    return struct.pack(
        "<QQQQQQIIHBBBBH",
        IQ_BASE,
        CHAN_BASE,
        NOISE_BASE,
        GROUP_BASE,
        UE_BASE,
        REPORT_BASE,
        IQ_STRIDE,
        int(case.get("port_mask", "ffffffff"), 16),
        symbol_mask(case),
        len(layout.groups),
        len(layout.ues),
        mode,
        omega,
        case.get("llr_scale", 512),
    )


def ue_table(layout):
    data = b""
    for u, qms in enumerate(layout.ues):
        qm_word = 0
        for v, qm in enumerate(qms):
            qm_word |= qm << (4 * v)
        data += struct.pack("<QHBBI", LLR_BASE + u * LLR_SPACING, layout.prb_total[u], len(qms), 0, qm_word)
    return data


def group_table(layout):
    data = b""
    for group in layout.groups:
        ues = list(group["ues"]) + [0] * (8 - len(group["ues"]))
        data += struct.pack("<HHB3x8B", group["first_prb"], group["prb_count"], len(group["ues"]), *ues)
    return data


def build(case, out_dir):
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    name = case["name"]
    seed = case["seed"]
    rng = np.random.default_rng(seed["value"])
    layout = Layout(case)
    port_mask = int(case.get("port_mask", "ffffffff"), 16)

    # Channels, noise and the common scale
    channels = draw_channels(case, layout, rng)
    variance = noise_profile(case, rng)
    power = np.mean([np.sum(np.abs(h) ** 2, axis=1) for h in channels], axis=0) + variance
    scale = case.get("full_scale", 0.25) * INT16_MAX / np.sqrt(power.max())
    if "noise_var_lsb2" in case:
        table = np.full(PORTS, case["noise_var_lsb2"], dtype=np.int64)
    else:
        table = np.round(variance * scale**2).astype(np.int64)
    for port in case.get("zero_ports", []):
        table[port] = 0

    image = Image()
    image.put(DESC_BASE, descriptor(case, layout))
    image.put(UE_BASE, ue_table(layout))
    image.put(GROUP_BASE, group_table(layout))
    image.put(NOISE_BASE, struct.pack("<32I", *table.tolist()))

    reference = []
    clipped = 0
    symbols = sorted(case["data_symbols"])
    max_lanes = max(len(layout.lanes(group)) for group in layout.groups)
    sent = np.zeros((len(layout.work_order()), len(symbols), max_lanes, SUBCARRIERS), dtype=complex)
    sent_bits = np.zeros((len(layout.work_order()), len(symbols), max_lanes, SUBCARRIERS, 8), dtype=np.int8)
    quantized = []
    shifts = []
    for seq, (g, prb) in enumerate(layout.work_order()):
        group = layout.groups[g]
        lanes = layout.lanes(group)
        h_re, h_im = quantize(channels[seq] * scale)
        hq = h_re + 1j * h_im
        quantized.append(hq)

        chan = np.zeros((len(lanes), PORTS, 2), dtype="<i2")
        chan[:, :, 0] = h_re.T
        chan[:, :, 1] = h_im.T
        image.put(CHAN_BASE + prb * 1024, chan.tobytes())

        for index, symbol in enumerate(symbols):
            drawn = [modulate(rng, layout.ues[u][v], layout.ue_names[u][v], SUBCARRIERS) for u, v, _, _ in lanes]
            x = np.stack([symbols_of_lane for symbols_of_lane, _ in drawn])
            sent[seq, index, :len(lanes)] = x
            for lane, (_, bits) in enumerate(drawn):
                sent_bits[seq, index, lane, :, :bits.shape[1]] = bits
            noise = (rng.standard_normal((PORTS, SUBCARRIERS)) + 1j * rng.standard_normal((PORTS, SUBCARRIERS)))
            y = hq @ x + noise * np.sqrt(table / 2.0)[:, None]
            clipped += int(np.sum(np.abs(y.real) > INT16_MAX) + np.sum(np.abs(y.imag) > INT16_MAX))
            y_re, y_im = quantize(y)
            iq = np.zeros((SUBCARRIERS, PORTS, 2), dtype="<i2")
            iq[:, :, 0] = y_re.T
            iq[:, :, 1] = y_im.T
            image.put(IQ_BASE + symbol * IQ_STRIDE + prb * SUBCARRIERS * PORTS * 4, iq.tobytes())

        sinr, erase = reference_prb(hq, table, port_mask)
        zeros = zero_lanes(case, layout, group)
        for lane, (u, v, report, _) in enumerate(lanes):
            value = zero_lane_sinr() if lane in zeros else sinr[lane]
            reference.append((0, seq, prb, lane, report, value, erase[lane]))
        shifts.append((seq, prb) + column_shifts(hq, table, port_mask))

    image_path = out_dir / f"{name}.hex"
    image.write(image_path, f"generated by dv/gen/case_image.py from case {name}, seed {seed['name']} ({seed['value']})")

    with open(f"{image_path}.txt", "w") as f:
        f.write(f"# generated by dv/gen/case_image.py from case {name}\n")
        f.write(f"desc_base {DESC_BASE:x}\n")
        f.write(f"desc_size_log2 {RING_LOG2:x}\n")
        f.write(f"cpl_base {CPL_BASE:x}\n")
        f.write(f"cpl_size_log2 {RING_LOG2:x}\n")
        f.write("jobs 1\n")
        f.write("expect 0 0 0\n")

    # Transmitted symbols by work order, data symbol, lane and subcarrier
    np.save(out_dir / f"{name}.sent.npy", sent)
    np.save(out_dir / f"{name}.bits.npy", sent_bits)

    # Quantized channel of every PRB by work order (ports x lanes) and the noise table, for the weight checks
    channel_out = np.zeros((len(quantized), PORTS, max_lanes), dtype=complex)
    for seq, hq in enumerate(quantized):
        channel_out[seq, :, :hq.shape[1]] = hq
    np.save(out_dir / f"{name}.chan.npy", channel_out)
    np.save(out_dir / f"{name}.noise.npy", table)

    with open(out_dir / f"{name}.ref.txt", "w") as f:
        f.write(f"# generated by dv/gen/case_image.py from case {name}: double-precision MMSE SINR per PRB and layer\n")
        f.write(f"# scale {scale:.6g} LSB per unit channel entry, {clipped} IQ values clipped\n")
        if any(zero_lanes(case, layout, group) for group in layout.groups):
            f.write("# a lane with an all-zero channel column has the exact-mode SINR of A_jj = 1 as its reference, "
                    "not MMSE's 0\n")
        for seq, prb, eh, kmin, columns in shifts:
            f.write(f"# PRB #{seq} ({prb}): eh {eh}, kmin {kmin}, column shifts {' '.join(map(str, columns))}\n")
        f.write("# job seq_prb prb layer report_idx sinr erased\n")
        for job, seq, prb, lane, report, value, erased in reference:
            f.write(f"{job} {seq} {prb} {lane} {report} {value:.9e} {erased}\n")
    return image_path, out_dir / f"{name}.ref.txt", clipped


def shift_summary(reference):
    """Range of kmin and of each lane's column shift over the PRBs of a written reference."""
    kmins, lanes = [], {}
    for line in open(reference):
        words = line.split()
        if len(words) > 3 and words[1] == "PRB" and "shifts" in words:
            kmins.append(int(words[words.index("kmin") + 1].rstrip(",")))
            for lane, value in enumerate(words[words.index("shifts") + 1:]):
                lanes.setdefault(lane, []).append(int(value))
    ranges = " ".join(f"{min(v)}" if min(v) == max(v) else f"{min(v)}-{max(v)}" for _, v in sorted(lanes.items()))
    return f"kmin {min(kmins)}-{max(kmins)}, column shifts by lane {ranges}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case name in dv/tests/cases, or a path to a case file")
    parser.add_argument("--out", default=None, help="output folder (build/gen/cases/NAME)")
    args = parser.parse_args()
    case = load_case(args.case)
    out = args.out or ROOT / "build" / "gen" / "cases" / case["name"]
    image, reference, clipped = build(case, out)
    print(f"case {case['name']}: image {image}, reference {reference}, {clipped} IQ values clipped")
    print(f"case {case['name']}: {shift_summary(reference)}")


if __name__ == "__main__":
    main()
