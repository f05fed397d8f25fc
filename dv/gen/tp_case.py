#!/usr/bin/env python3
"""Transform-precoded accuracy cases: memory image of an exact and an SSOR TP job on the same data, and the check
of their delivered and reported SINR against the double-precision reference."""

import argparse
import ctypes
import json
import math
import os
import struct
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_image  # noqa: E402
import run_case  # noqa: E402
import tp_reference as tp  # noqa: E402

ROOT = case_image.ROOT
SUBCARRIERS = case_image.SUBCARRIERS
PORTS = case_image.PORTS

# Two jobs share the tables of data; each has its own UE table, LLR buffers, reports and scratch area
UE_BASES = (0x0000_1000_0000, 0x0000_1000_0400)
GROUP_BASE = case_image.GROUP_BASE
NOISE_BASE = case_image.NOISE_BASE
REPORT_BASES = (0x0000_1000_3000, 0x0000_1000_3800)
LLR_BASES = (0x0000_4000_0000, 0x0000_4800_0000)
LLR_SPACING = 0x0100_0000
SCRATCH_BASES = (0x0000_5000_0000, 0x0000_5800_0000)

LIMIT_DB = 0.25
SSOR_LIMIT_DB = 1.0
SIGMAS = 3.0
LLR_MAX = 127


def load_case(name):
    case = case_image.load_case(name)
    case.setdefault("beside", [])
    return case


class TpLayout:
    """The TP UE (UE 0, lane 0) over its run of PRBs, cut into groups, and the CP-OFDM UEs beside it."""

    def __init__(self, case):
        spec = case["tp"]
        self.first_prb = spec["first_prb"]
        self.prbs = spec["prbs"]
        if not tp.is_allowed(self.prbs):
            raise ValueError(f"{self.prbs} PRBs is not a TP size")
        self.modulation = spec["modulation"]
        self.qm = tp.MODULATIONS[self.modulation]
        self.beside = [(ue["layers"], case_image.MODULATIONS[ue["modulation"]], ue["modulation"])
                       for ue in case["beside"]]
        self.lanes = 1 + sum(layers for layers, _, _ in self.beside)
        if self.lanes > 8:
            raise ValueError("more than eight layers in the TP UE's groups")
        cuts = spec.get("groups", 1)
        size = -(-self.prbs // cuts)
        self.groups = [(self.first_prb + start, min(size, self.prbs - start)) for start in range(0, self.prbs, size)]
        self.symbols = sorted(case["data_symbols"])

    def ue_count(self):
        return 1 + len(self.beside)

    def llr_bytes(self, u):
        per_re = self.qm if u == 0 else self.beside[u - 1][0] * self.beside[u - 1][1]
        return len(self.symbols) * SUBCARRIERS * self.prbs * per_re

    def scratch_bytes(self):
        return 2 * len(self.symbols) * symbol_bytes(self.prbs)

    def records(self):
        return 1 + sum(layers for layers, _, _ in self.beside)


# Split M = M1 M2 of every size, from the interface specification's table
SPLITS = {1: (12, 1), 2: (24, 1), 3: (36, 1), 4: (48, 1), 5: (60, 1), 6: (12, 6), 8: (16, 6), 9: (9, 12), 10: (15, 8),
          12: (12, 12), 15: (15, 12), 16: (16, 12), 18: (9, 24), 20: (15, 16), 24: (12, 24), 25: (15, 20),
          27: (9, 36), 30: (15, 24), 32: (48, 8), 36: (36, 12), 40: (30, 16), 45: (36, 15), 48: (36, 16),
          50: (40, 15), 54: (54, 12), 60: (48, 15), 64: (48, 16), 72: (36, 24), 75: (60, 15), 80: (60, 16),
          81: (36, 27), 90: (36, 30), 96: (48, 24), 100: (30, 40), 108: (54, 24), 120: (48, 30), 125: (50, 30),
          128: (64, 24), 135: (54, 30), 144: (36, 48), 150: (60, 30), 160: (48, 40), 162: (54, 36), 180: (36, 60),
          192: (48, 48), 200: (60, 40), 216: (54, 48), 225: (45, 60), 240: (60, 48), 243: (54, 54), 250: (50, 60),
          256: (48, 64), 270: (54, 60)}


def symbol_bytes(prbs):
    m1, m2 = SPLITS[prbs]
    return 64 * m2 * -(-m1 // 16)


def descriptor(case, layout, job):
    mode, omega = (0x02, 0) if job == 0 else (0x02 | 0x04 | (case["ssor"]["sweeps"] << 4), case["ssor"]["omega"])
    mask = sum(1 << symbol for symbol in layout.symbols)
    return struct.pack("<QQQQQQIIHBBBBH", case_image.IQ_BASE, case_image.CHAN_BASE, NOISE_BASE, GROUP_BASE,
                       UE_BASES[job], REPORT_BASES[job], case_image.IQ_STRIDE, 0xFFFFFFFF, mask,
                       len(layout.groups), layout.ue_count(), mode, omega, case["llr_scale"])


def ue_table(layout, job):
    data = struct.pack("<QHBBI", LLR_BASES[job], layout.prbs, 1, 1, layout.qm)
    for u, (layers, qm, _) in enumerate(layout.beside, start=1):
        qm_word = sum(qm << (4 * v) for v in range(layers))
        data += struct.pack("<QHBBI", LLR_BASES[job] + u * LLR_SPACING, layout.prbs, layers, 0, qm_word)
    return data + struct.pack("<QII", SCRATCH_BASES[job], layout.scratch_bytes(), 0)


def group_table(layout):
    data = b""
    for first, count in layout.groups:
        ues = list(range(layout.ue_count())) + [0] * (8 - layout.ue_count())
        data += struct.pack("<HHB3x8B", first, count, layout.ue_count(), *ues)
    return data


def build(case, out_dir):
    """Image, sidecar and reference of a case; returns the image path."""
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    name = case["name"]
    rng = np.random.default_rng(case["seed"]["value"])
    layout = TpLayout(case)

    # Channels, noise table and the TP UE's symbols
    channels = tp.draw_channels(rng, case["channel"], layout.prbs, layout.lanes)
    variance = case_image.noise_profile(case, rng)
    hq, table, scale = tp.quantize_job(channels, variance, case.get("full_scale", 0.25))
    sent = tp.draw_symbols(rng, layout.modulation, layout.prbs, len(layout.symbols))

    image = case_image.Image()
    for job in (0, 1):
        image.put(case_image.DESC_BASE + 64 * job, descriptor(case, layout, job))
        image.put(UE_BASES[job], ue_table(layout, job))
    image.put(GROUP_BASE, group_table(layout))
    image.put(NOISE_BASE, struct.pack("<32I", *table.tolist()))

    a, flags, clipped = [], [], 0
    for position, h in enumerate(hq):
        prb = layout.first_prb + position
        chan = np.zeros((layout.lanes, PORTS, 2), dtype="<i2")
        chan[:, :, 0] = h.real.T
        chan[:, :, 1] = h.imag.T
        image.put(case_image.CHAN_BASE + prb * 1024, chan.tobytes())

        x = np.zeros((len(layout.symbols), layout.lanes, SUBCARRIERS), complex)
        x[:, 0, :] = tp.prb_symbols(sent, position)
        lane = 1
        for layers, qm, modulation in layout.beside:
            for _ in range(layers):
                x[:, lane, :] = case_image.modulate(rng, qm, modulation,
                                                    len(layout.symbols) * SUBCARRIERS)[0].reshape(-1, SUBCARRIERS)
                lane += 1
        received, count = tp.receive(rng, h, x, table)
        clipped += count
        for index, symbol in enumerate(layout.symbols):
            iq = np.zeros((SUBCARRIERS, PORTS, 2), dtype="<i2")
            iq[:, :, 0] = received[index].real
            iq[:, :, 1] = received[index].imag
            image.put(case_image.IQ_BASE + symbol * case_image.IQ_STRIDE + prb * SUBCARRIERS * PORTS * 4, iq.tobytes())
        a_prb, _ = tp.mmse(h, table)
        a.append(a_prb[0])
        flags.append(tp.erasures(h, table)[0])

    reference = tp.exact_reference(a)
    image_path = out_dir / f"{name}.hex"
    image.write(image_path, f"generated by dv/gen/tp_case.py from case {name}, seed {case['seed']['name']} "
                            f"({case['seed']['value']})")
    with open(f"{image_path}.txt", "w") as f:
        f.write(f"# generated by dv/gen/tp_case.py from case {name}: an exact and an SSOR TP job on the same data\n")
        f.write(f"desc_base {case_image.DESC_BASE:x}\n")
        f.write(f"desc_size_log2 {case_image.RING_LOG2:x}\n")
        f.write(f"cpl_base {case_image.CPL_BASE:x}\n")
        f.write(f"cpl_size_log2 {case_image.RING_LOG2:x}\n")
        f.write("jobs 2\n")
        f.write("expect 0 0 0\n")
        f.write("expect 1 0 0\n")
    np.save(out_dir / f"{name}.sent.npy", sent.time)
    with open(out_dir / f"{name}.ref.json", "w") as f:
        json.dump({"sinr": reference.sinr, "a_bar": reference.a_bar, "flags": flags, "clipped": clipped,
                   "scale": scale}, f, indent=1)
    return image_path


# Results of the two jobs from the model or from the block's dumps

def model_results(case, layout, image, out_dir):
    lib = run_case.load_model(out_dir)
    lib.smo_model_set_release(1, 1)
    lib.smo_mem_clear()
    if lib.smo_mem_load(str(image).encode()) < 0:
        raise RuntimeError(f"image {image} did not load")
    results = []
    value = ctypes.c_ubyte()
    for job in (0, 1):
        handle = lib.smo_model_job(case_image.DESC_BASE + 64 * job, job, 0)
        fields = [ctypes.c_int() for _ in range(4)]
        lib.smo_model_cpl(handle, *[ctypes.byref(f) for f in fields])
        if fields[0].value != 0:
            raise RuntimeError(f"the model completes job {job} with status {fields[0].value} detail {fields[1].value}")

        def read(base, length):
            data = bytearray(length)
            for i in range(length):
                if not lib.smo_model_expect(base + i, ctypes.byref(value)):
                    raise RuntimeError(f"the model expects no byte at {base + i:x}")
                data[i] = value.value
            return bytes(data)

        results.append((read(LLR_BASES[job], layout.llr_bytes(0)), read(REPORT_BASES[job], 16)))
    return results


def read_dump(path):
    memory = {}
    for line in open(path):
        line = line.split("#")[0].strip()
        if line:
            addr, data = line.split()
            memory[int(addr, 16)] = bytes.fromhex(data)
    return memory


def dumped(memory, base, length):
    data = bytearray(length)
    seen = 0
    for addr, chunk in memory.items():
        low, high = max(addr, base), min(addr + len(chunk), base + length)
        if low < high:
            data[low - base:high - base] = chunk[low - addr:high - addr]
            seen += high - low
    if seen != length:
        raise RuntimeError(f"the dump holds {seen} of the {length} bytes at {base:x}")
    return bytes(data)


def top_results(case, layout, image, out_dir, build):
    template = os.environ.get("SIM_CMD")
    if not template:
        raise RuntimeError("SIM_CMD is not set (run the test through make)")
    files, params = "dv/tb/tb.f", ""
    if build == "precoder":
        files = "dv/tb/tb_precoder.f"
        params = os.environ["SIM_PARAM"].format(name="PRECODER", value=1)
    llr_dump = out_dir / f"{case['name']}.llr.hex"
    report_dump = out_dir / f"{case['name']}.report.hex"
    plusargs = (f"+test=case +case={image} +model_minor=1 +sinr_dump={out_dir / 'sinr.txt'} +watchdog=3000000 "
                f"+llr_dump={llr_dump} +report_dump={report_dump}")
    command = template.format(files=files, top="tb_top", seed=case["seed"]["value"], plusargs=plusargs,
                              params=params, defines="", random_init="", workdir=str(out_dir), name=image.stem)
    print(f"top: {command}", flush=True)
    if subprocess.run(["bash", "-c", command], cwd=ROOT).returncode != 0:
        raise RuntimeError("the top-level run failed")
    llrs, reports = read_dump(llr_dump), read_dump(report_dump)
    return [(dumped(llrs, LLR_BASES[job], layout.llr_bytes(0)), dumped(reports, REPORT_BASES[job], 16))
            for job in (0, 1)]


# Delivered SINR of a QPSK TP UE from its LLRs, which for QPSK are its time-domain values in LSBs

def delivered(llrs, sent, symbols):
    values = np.frombuffer(llrs, dtype=np.int8).astype(float).reshape(symbols, -1, 2)
    saturated = int(np.sum(np.abs(values) >= LLR_MAX))
    x = values[:, :, 0] + 1j * values[:, :, 1]
    gain = np.sum(x * sent.conj()) / np.sum(np.abs(sent) ** 2)
    error = np.mean(np.abs(x - gain * sent) ** 2, axis=1)
    rounding = 2.0 / 12.0
    se = float(np.std(error, ddof=1) / math.sqrt(symbols) / np.mean(error))
    return gain, float(np.mean(error)), rounding, se, saturated


def record(report):
    sinr, mse, re_count, prb_count = struct.unpack("<ffII", report)
    return sinr, mse, re_count, prb_count


def check(case, target, build_name):
    out_dir = ROOT / "build" / "gen" / "tp_cases" / (case["name"] + ("_precoder" if build_name == "precoder" else ""))
    image = build(case, out_dir)
    layout = TpLayout(case)
    reference = json.loads((out_dir / f"{case['name']}.ref.json").read_text())
    sent = np.load(out_dir / f"{case['name']}.sent.npy")
    failures = []
    if reference["clipped"]:
        failures.append(f"{reference['clipped']} IQ parts clipped")
    if any(flag != "0" for flag in reference["flags"]):
        failures.append(f"the reference erases or nearly erases PRBs ({set(reference['flags'])})")
    if layout.qm != 2:
        failures.append("the delivered SINR is measured on QPSK TP UEs only")
    results = model_results(case, layout, image, out_dir) if target == "model" else top_results(
        case, layout, image, out_dir, build_name)

    ref_db = 10.0 * math.log10(reference["sinr"])
    measured = []
    print(f"{case['name']}: {layout.prbs} PRBs from {layout.first_prb}, {len(layout.symbols)} data symbols, "
          f"reference SINR {ref_db:.3f} dB")
    for job, (llrs, report) in enumerate(results):
        mode = "exact" if job == 0 else "SSOR"
        gain, error, rounding, se, saturated = delivered(llrs, sent, len(layout.symbols))
        signal = abs(gain) ** 2 * float(np.mean(np.abs(sent) ** 2))
        delivered_db = 10.0 * math.log10(signal / (error - rounding)) if error > rounding else math.inf
        sinr, mse, re_count, prb_count = record(report)
        reported_db = 10.0 * math.log10(sinr) if sinr > 0.0 else -math.inf
        se_db = 10.0 * math.log10(1.0 + SIGMAS * se)
        measured.append((delivered_db, reported_db, se_db))
        print(f"  {mode:5}: delivered {delivered_db:7.3f} dB ({delivered_db - ref_db:+.3f}, 3 se {se_db:.3f} dB), "
              f"reported {reported_db:7.3f} dB ({reported_db - ref_db:+.3f}), mse {mse:.4g}, re_count {re_count}, "
              f"prb_count {prb_count}, point {abs(gain) / math.sqrt(2.0):.1f} LSB per axis, {saturated} LLRs at "
              f"the limit")
        if saturated:
            failures.append(f"{mode}: {saturated} LLRs at the limit")
        if re_count != SUBCARRIERS * layout.prbs * len(layout.symbols) or prb_count != layout.prbs:
            failures.append(f"{mode}: record counts {re_count} {prb_count}")
        if job == 0:
            if abs(delivered_db - ref_db) > LIMIT_DB + se_db:
                failures.append(f"exact: delivered SINR {delivered_db - ref_db:+.3f} dB from the reference")
            if abs(reported_db - ref_db) > LIMIT_DB:
                failures.append(f"exact: reported SINR {reported_db - ref_db:+.3f} dB from the reference")
    if len(measured) == 2:
        exact, ssor = measured
        if abs(ssor[0] - exact[0]) > SSOR_LIMIT_DB + exact[2] + ssor[2]:
            failures.append(f"SSOR: delivered SINR {ssor[0] - exact[0]:+.3f} dB from exact mode")
        if abs(ssor[1] - exact[1]) > SSOR_LIMIT_DB:
            failures.append(f"SSOR: reported SINR {ssor[1] - exact[1]:+.3f} dB from exact mode")
    for failure in failures:
        print(f"  FAIL {failure}")
    print(f"{case['name']}: {'PASS' if not failures else 'FAIL'} on the {target}")
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case names in dv/tests/cases")
    parser.add_argument("--target", choices=("model", "top"), default="model")
    parser.add_argument("--build", choices=("uplink", "precoder"), default="uplink")
    args = parser.parse_args()
    passed = []
    for name in args.cases:
        try:
            passed.append(check(load_case(name), args.target, args.build))
        except RuntimeError as error:
            print(f"{name}: FAIL, {error}")
            passed.append(False)
    print(f"tp_case: {sum(passed)} of {len(passed)} cases passed")
    print("TEST PASSED" if all(passed) else "TEST FAILED")
    return 0 if all(passed) else 1


if __name__ == "__main__":
    sys.exit(main())
