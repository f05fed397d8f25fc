#!/usr/bin/env python3
"""Runs precoding jobs on the reference model or on smo_top and checks the grid against double-precision RZF and the
stated rounding."""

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

import rzf_reference as rzf  # noqa: E402
import ssor_fixed  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
MODEL_DIR = ROOT / "dv" / "model"
CASE_DIR = ROOT / "dv" / "tests" / "cases"
MODEL_SOURCES = [
    "smo_mem.c", "smo_arith.c", "smo_model.c", "smo_ssor_model.c", "smo_tp_model.c", "smo_prec_model.c"
]
STATUS_NAMES = ["OK", "DESC_ERROR", "FETCH_ERROR", "READ_ERROR", "WRITE_ERROR", "UNSUPPORTED"]

PORTS = 32
SUBCARRIERS = 12
SYMBOLS = 14
MAX_PRBS = 273
INT16_MAX = 32767
LIMIT_DB = 0.25

# Memory map of a precoding job
DESC_BASE = 0x0000_0000_1000
UE_BASE = 0x0000_0000_2000
GROUP_BASE = 0x0000_0000_3000
CHAN_BASE = 0x0000_0010_0000
SYMBOLS_BASE = 0x0000_0100_0000
SYMBOLS_STRIDE = MAX_PRBS * SUBCARRIERS * 32
GRID_BASE = 0x0000_1000_0000
GRID_STRIDE_UNITS = MAX_PRBS * 24
RUN_BYTES = SUBCARRIERS * PORTS * 4

# Rings of the top-level run
RING_LOG2 = 2
CPL_BASE = 0x0000_0000_8000


def load_case(name):
    path = Path(name)
    if not path.suffix:
        path = CASE_DIR / f"{name}.json"
    case = json.loads(path.read_text())
    case.setdefault("name", path.stem)
    return case


class Model:
    def __init__(self, build_dir):
        build_dir.mkdir(parents=True, exist_ok=True)
        library = build_dir / "libsmo_model_prec.so"
        sources = [str(MODEL_DIR / name) for name in MODEL_SOURCES]
        flags = ["-std=c99", "-O2", "-ffp-contract=off", "-Wall", "-Wextra", "-Werror", "-fPIC", "-shared"]
        subprocess.run(["gcc", *flags, "-o", str(library), *sources, "-lm"], check=True)
        lib = ctypes.CDLL(str(library))
        self.build_dir = build_dir
        lib.smo_mem_write.argtypes = [ctypes.c_uint64, ctypes.c_char_p, ctypes.c_size_t]
        lib.smo_model_job.argtypes = [ctypes.c_int64, ctypes.c_int, ctypes.c_int]
        lib.smo_model_expect.argtypes = [ctypes.c_int64, ctypes.POINTER(ctypes.c_ubyte)]
        int_ptr = ctypes.POINTER(ctypes.c_int)
        lib.smo_model_cpl.argtypes = [ctypes.c_int, int_ptr, int_ptr, int_ptr, int_ptr]
        lib.smo_model_detail_ok.argtypes = [ctypes.c_int, ctypes.c_int]
        lib.smo_prec_grid.argtypes = [ctypes.c_uint64, ctypes.POINTER(ctypes.c_uint8), ctypes.c_uint64]
        i32 = ctypes.POINTER(ctypes.c_int32)
        lib.smo_prec_trace.argtypes = [ctypes.c_int, ctypes.c_int, i32, i32, ctypes.POINTER(ctypes.c_int64),
                                       ctypes.POINTER(ctypes.c_uint32), i32, i32, i32]
        self.lib = lib

        # The factorization alone, from the smo_ldl unit model (its precoding rows are cross-checked bit for bit
        # against the job model's by dv/units/ldl/ldl_prec_xcheck.c)
        ldl_library = build_dir / "libldl_model.so"
        subprocess.run(["gcc", "-std=gnu11", "-O2", "-ffp-contract=off", "-fPIC", "-shared", "-o", str(ldl_library),
                        str(ROOT / "dv" / "units" / "ldl" / "ldl_model.c"), "-lm"], check=True)
        self.ldl = ctypes.CDLL(str(ldl_library))
        self.ldl.ldl_model_prec_prb.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p,
                                                ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p,
                                                ctypes.c_void_p, ctypes.c_void_p]

    def write(self, addr, data):
        data = bytes(data)
        self.lib.smo_mem_write(addr, data, len(data))

    def run(self, precoder_build=1, installed=True):
        self.lib.smo_prec_model_install(1 if installed else 0)
        handle = self.lib.smo_model_job(DESC_BASE, 0, precoder_build)
        fields = [ctypes.c_int() for _ in range(4)]
        self.lib.smo_model_cpl(handle, *[ctypes.byref(f) for f in fields])
        return handle, tuple(f.value for f in fields)

    def expect(self, addr):
        value = ctypes.c_ubyte()
        if not self.lib.smo_model_expect(addr, ctypes.byref(value)):
            return None
        return value.value

    def expect_block(self, addr, count):
        """Expected grid bytes from addr on, None when any of them is not a byte of the job."""
        out = (ctypes.c_uint8 * count)()
        if not self.lib.smo_prec_grid(addr, out, count):
            return None
        return bytes(out)

    def trace(self, seq, layer):
        w16 = (ctypes.c_int32 * 64)()
        wn = (ctypes.c_int32 * 64)()
        norm = ctypes.c_int64()
        g_bits = ctypes.c_uint32()
        q, t, erased = ctypes.c_int32(), ctypes.c_int32(), ctypes.c_int32()
        if not self.lib.smo_prec_trace(seq, layer, w16, wn, ctypes.byref(norm), ctypes.byref(g_bits), ctypes.byref(q),
                                       ctypes.byref(t), ctypes.byref(erased)):
            return None
        return {
            "w16": np.array(w16[:], dtype=np.int64).reshape(PORTS, 2),
            "wn": np.array(wn[:], dtype=np.int64).reshape(PORTS, 2),
            "norm": norm.value,
            "g_bits": g_bits.value,
            "q": q.value,
            "t": t.value,
            "erased": bool(erased.value),
        }

    def factor_rows(self, hm_re, hm_im, eh, shifts, alpha_bits):
        """Rows of M16 and em of one precoding PRB from the factorization of the smo_ldl unit model, on the Gram
        entries and column shifts formed here."""
        layers = hm_re.shape[1]
        gram = np.zeros(72, dtype=np.int64)
        index = 0
        for i in range(8):
            for j in range(i, 8):
                if j < layers:
                    gram[2 * index] = int(np.sum(hm_re[:, i] * hm_re[:, j] + hm_im[:, i] * hm_im[:, j]))
                    gram[2 * index + 1] = int(np.sum(hm_re[:, i] * hm_im[:, j] - hm_im[:, i] * hm_re[:, j]))
                index += 1
        m16 = (ctypes.c_int * 128)()
        em = (ctypes.c_int * 8)()
        erased = (ctypes.c_int * 8)()
        residual, g_max = ctypes.c_double(), ctypes.c_double()
        self.ldl.ldl_model_prec_prb(layers, eh, gram.ctypes.data_as(ctypes.c_void_p),
                                    (ctypes.c_int * 8)(*[int(c) for c in shifts]), ctypes.c_int(alpha_bits), m16, em,
                                    erased, ctypes.byref(residual), ctypes.byref(g_max))
        values = np.array(m16[:], dtype=np.int64).reshape(8, 8, 2)
        return [{"m16": values[i, :, 0] + 1j * values[i, :, 1], "em": em[i], "erased": bool(erased[i])}
                for i in range(layers)]

    def retire(self, handle):
        self.lib.smo_model_retire(handle)

    def clear(self):
        self.lib.smo_mem_clear()


class ImageRecorder:
    """Passes memory writes to the model and keeps them for the testbench's memory image."""

    def __init__(self, model):
        self.model = model
        self.chunks = []

    def clear(self):
        self.model.clear()
        self.chunks = []

    def write(self, addr, data):
        data = bytes(data)
        self.model.write(addr, data)
        self.chunks.append((addr, data))

    def save(self, path):
        with open(path, "w") as f:
            f.write("# memory image of a precoding case, written by dv/gen/precoder_case.py\n")
            for addr, data in self.chunks:
                for offset in range(0, len(data), 64):
                    f.write(f"{addr + offset:012x} {data[offset:offset + 64].hex()}\n")


class PrecodingJob:
    """A precoding job: UEs as layer counts, groups as (first_prb, prb_count, [ue])."""

    def __init__(self, layers, groups, alpha, out_shift=0, symbol_mask=0x3FFF, port_mask=0xFFFFFFFF,
                 grid_stride_units=GRID_STRIDE_UNITS, mode=1, omega=0, qm=None, prb_total=None):
        self.layers = layers
        self.groups = groups
        self.alpha = alpha
        self.out_shift = out_shift
        self.symbol_mask = symbol_mask
        self.port_mask = port_mask
        self.grid_stride_units = grid_stride_units
        self.mode = mode
        self.omega = omega
        self.qm = qm if qm is not None else [[2] * n for n in layers]
        if prb_total is None:
            prb_total = [0] * len(layers)
            for _, count, ues in groups:
                for u in ues:
                    prb_total[u] += count
        self.prb_total = prb_total

    def alpha_bits(self):
        if isinstance(self.alpha, int):
            return self.alpha
        return struct.unpack("<I", struct.pack("<f", self.alpha))[0]

    def descriptor(self):
        noise_field = self.alpha_bits() | (self.out_shift << 32)
        return struct.pack("<QQQQQQIIHBBBBH", SYMBOLS_BASE, CHAN_BASE, noise_field, GROUP_BASE, UE_BASE, GRID_BASE,
                           SYMBOLS_STRIDE, self.port_mask, self.symbol_mask, len(self.groups), len(self.layers),
                           self.mode, self.omega, self.grid_stride_units)

    def tables(self):
        ues = b""
        for u, n in enumerate(self.layers):
            word = 0
            for v, qm in enumerate(self.qm[u]):
                word |= (qm & 15) << (4 * v)
            ues += struct.pack("<QHBBI", 0x7000_0000 + 0x10_0000 * u, self.prb_total[u], n, 0, word)
        groups = b""
        for first, count, members in self.groups:
            padded = list(members) + [0] * (8 - len(members))
            groups += struct.pack("<HHB3x8B", first, count, len(members), *padded)
        return ues, groups

    def group_layers(self, g):
        return sum(self.layers[u] for u in self.groups[g][2])

    def work_order(self):
        return [(g, first + i) for g, (first, count, _) in enumerate(self.groups) for i in range(count)]

    def data_symbols(self):
        return [s for s in range(SYMBOLS) if (self.symbol_mask >> s) & 1]

    def store(self, model, channels, symbols):
        """channels[seq] is ports x L int16 (complex), symbols[seq][s] is L x 12 int16 (complex)."""
        model.clear()
        model.write(DESC_BASE, self.descriptor())
        ues, groups = self.tables()
        model.write(UE_BASE, ues)
        model.write(GROUP_BASE, groups)
        for seq, (g, prb) in enumerate(self.work_order()):
            h = channels[seq]
            chan = np.zeros((h.shape[1], PORTS, 2), dtype="<i2")
            chan[:, :, 0] = h.real.T
            chan[:, :, 1] = h.imag.T
            model.write(CHAN_BASE + 1024 * prb, chan.tobytes())
            for index, s in enumerate(self.data_symbols()):
                tile = np.zeros((SUBCARRIERS, 8, 2), dtype="<i2")
                x = symbols[seq][index]
                tile[:, :x.shape[0], 0] = x.real.T
                tile[:, :x.shape[0], 1] = x.imag.T
                model.write(SYMBOLS_BASE + s * SYMBOLS_STRIDE + 384 * prb, tile.tobytes())

    def grid_addr(self, symbol, prb):
        return GRID_BASE + symbol * 64 * self.grid_stride_units + RUN_BYTES * prb


def load_dump(path):
    """Bytes of an image-format dump as {address: byte}."""
    memory = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        addr_text, data_text = line.split()
        addr = int(addr_text, 16)
        for i, value in enumerate(bytes.fromhex(data_text)):
            memory[addr + i] = value
    return memory


def grid_from_dump(memory, job, seq_prb):
    """Grid of one PRB as the block wrote it, symbols x subcarriers x ports, or None where a byte is missing."""
    prb = job.work_order()[seq_prb][1]
    out = []
    for s in job.data_symbols():
        addr = job.grid_addr(s, prb)
        try:
            raw = bytes(memory[addr + i] for i in range(RUN_BYTES))
        except KeyError:
            return None
        v = np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(SUBCARRIERS, PORTS, 2)
        out.append(v[:, :, 0] + 1j * v[:, :, 1])
    return np.array(out)


def run_top(recorder, out_dir, name, seed, watchdog):
    """Runs the job on the precoder build of smo_top through the runner's simulator command; returns the grid dump."""
    template = os.environ.get("SIM_CMD")
    param_template = os.environ.get("SIM_PARAM")
    if not template or not param_template:
        print("top: SIM_CMD or SIM_PARAM is not set (run the test through make)")
        return None
    out_dir.mkdir(parents=True, exist_ok=True)
    image = out_dir / f"{name}.img"
    dump = out_dir / f"{name}.grid.txt"
    for stale in (dump,):
        if stale.exists():
            stale.unlink()
    recorder.save(image)
    with open(f"{image}.txt", "w") as f:
        f.write("# sidecar of a precoding case, written by dv/gen/precoder_case.py\n")
        f.write(f"desc_base {DESC_BASE:x}\ndesc_size_log2 {RING_LOG2:x}\n")
        f.write(f"cpl_base {CPL_BASE:x}\ncpl_size_log2 {RING_LOG2:x}\njobs 1\nexpect 0 0 0\n")
    plusargs = f"+test=case +case={image} +grid_dump={dump} +sinr_dump={out_dir / (name + '.sinr.txt')}"
    if watchdog:
        plusargs += f" +watchdog={watchdog}"
    command = template.format(files="dv/tb/tb_precoder.f", top="tb_top", seed=seed, plusargs=plusargs,
                              params=param_template.format(name="PRECODER", value=1), defines="", random_init="",
                              workdir=str(out_dir), name=name)
    print(f"top: {command}", flush=True)
    result = subprocess.run(["bash", "-c", command], cwd=ROOT)
    if result.returncode != 0:
        print(f"top: the simulation failed (exit code {result.returncode})")
    if not dump.exists():
        print("top: no grid dump")
        return None
    return load_dump(dump), result.returncode == 0


def to_complex_int(values, scale):
    re = np.clip(np.round(values.real * scale), -INT16_MAX, INT16_MAX).astype(np.int64)
    im = np.clip(np.round(values.imag * scale), -INT16_MAX, INT16_MAX).astype(np.int64)
    return re + 1j * im


def read_grid(model, job, seq_prb):
    """Grid of one PRB from the model as int64 complex, symbols x subcarriers x ports, or None if not expected."""
    prb = job.work_order()[seq_prb][1]
    out = []
    for s in job.data_symbols():
        raw = model.expect_block(job.grid_addr(s, prb), RUN_BYTES)
        if raw is None:
            return None
        v = np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(SUBCARRIERS, PORTS, 2)
        out.append(v[:, :, 0] + 1j * v[:, :, 1])
    return np.array(out)


# Checks: each returns a list of problems


def check_sinr(measured_db, reference_db, where):
    problems = []
    for layer, (m, r) in enumerate(zip(measured_db, reference_db)):
        if not (math.isfinite(m) and abs(m - r) <= LIMIT_DB):
            problems.append(f"{where} layer {layer}: SINR {m:.3f} dB, RZF {r:.3f} dB")
    return problems


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s if s > 0 else v


def sat16(v):
    return np.clip(v, -INT16_MAX, INT16_MAX)


def tile_exponent(h_int):
    """Exponent of a channel tile: the largest n in 0..15 with every part times 2^n inside 16 bits."""
    re, im = h_int.real.astype(np.int64), h_int.imag.astype(np.int64)
    for n in range(15, -1, -1):
        if all(np.all(((v << n) >= -32768) & ((v << n) <= INT16_MAX)) for v in (re, im)):
            return n
    return 0


def channel_mantissas(h_int):
    """Hm and the column shifts of a precoding PRB, from the 16-bit channel with disabled ports at zero."""
    eh = tile_exponent(h_int)
    hm_re = h_int.real.astype(np.int64) << eh
    hm_im = h_int.imag.astype(np.int64) << eh
    shifts = ssor_fixed.column_shifts(hm_re, hm_im, h_int.shape[1])
    return hm_re, hm_im, eh, shifts


def weights16(m16, hm_re, hm_im, shifts):
    """W16 of one row: Wm_p = sum_j M16_j conj(Hm_pj 2^c_j), exact, then sat_16(rnd(Wm, sw))."""
    layers = hm_re.shape[1]
    mr = m16.real[:layers].astype(np.int64)
    mi = m16.imag[:layers].astype(np.int64)
    hr = hm_re << shifts[None, :layers]
    hi = -(hm_im << shifts[None, :layers])
    wm_re = hr @ mr - hi @ mi
    wm_im = hi @ mr + hr @ mi
    largest = int(max(np.max(np.abs(wm_re)), np.max(np.abs(wm_im))))
    sw = max(0, largest.bit_length() - 15)
    return np.stack([sat16(rnd(wm_re, sw)), sat16(rnd(wm_im, sw))], axis=1)


def check_rows(rows, plain_rows, traces, hm_re, hm_im, shifts, where):
    """W16 from M16 and the shifted Hm against the job's W16, and M16 against the rows of the same factorization
    without shifts: column j must only be scaled by 2^-c_j, to the rounding of both rows."""
    problems = []
    layers = hm_re.shape[1]
    if len(rows) != layers or len(plain_rows) != layers:
        return [f"{where}: {len(rows)} and {len(plain_rows)} rows of M for {layers} layers"], 0.0
    worst = 0.0
    for i, (row, plain, tr) in enumerate(zip(rows, plain_rows, traces)):
        w16 = weights16(row["m16"], hm_re, hm_im, shifts)
        if not np.array_equal(w16, tr["w16"]):
            problems.append(f"{where} layer {i}: W16 differs from M16 and the shifted Hm at "
                            f"{int(np.sum(w16 != tr['w16']))} values")
        if row["erased"] != tr["erased"]:
            problems.append(f"{where} layer {i}: erased {tr['erased']} in the job, {row['erased']} in the rows of M")
        m16 = row["m16"][:layers]
        if row["erased"] or not np.any(m16):
            continue
        peak = max(np.max(np.abs(m16.real)), np.max(np.abs(m16.imag)))
        if not 2 ** 14 <= peak < 2 ** 15:
            problems.append(f"{where} layer {i}: largest part of the row of M16 is {peak}")
        # one LSB of each row, because a part that rounds to 2^15 is held at 32767
        step = 2.0 ** (shifts[:layers] - row["em"])
        plain_step = 2.0 ** -plain["em"]
        scaled = m16 * step
        reference = plain["m16"][:layers] * plain_step
        error = np.maximum(np.abs(scaled.real - reference.real), np.abs(scaled.imag - reference.imag))
        ratio = float(np.max(error / (step + plain_step)))
        worst = max(worst, ratio)
        if ratio > 1.0:
            problems.append(f"{where} layer {i}: M16 * 2^(c_j - em_i) is {ratio:.2f} steps from the row without "
                            f"shifts")
    return problems, worst


def expected_q_t(g_bits):
    significand = (g_bits & 0x7FFFFF) | 0x800000
    q = min(32767, (significand + 256) >> 9)
    t = -(((g_bits >> 23) & 0xFF) - 127) - 1
    return q, t


def check_normalization(tr, where):
    """Norm, q and t from g, and Wn from W16, q and t, as doc/precoder.rst states them."""
    problems = []
    w16 = tr["w16"]
    norm = int(np.sum(w16 * w16))
    if norm != tr["norm"]:
        problems.append(f"{where}: norm {tr['norm']}, sum of squares {norm}")
    if norm == 0:
        q, t = 0, 0
        if tr["g_bits"] != 0:
            problems.append(f"{where}: zero row with g 0x{tr['g_bits']:08x}")
    else:
        g = struct.unpack("<f", struct.pack("<I", tr["g_bits"]))[0]
        if abs(g * math.sqrt(norm) - 1.0) > 2.0**-16:
            problems.append(f"{where}: g {g!r} is not 1/sqrt({norm}) within 2^-16")
        q, t = expected_q_t(tr["g_bits"])
    if (q, t) != (tr["q"], tr["t"]):
        problems.append(f"{where}: q, t = {tr['q']}, {tr['t']}, expected {q}, {t}")
    product = w16 * q
    wn = sat16(rnd(product, t) if t >= 0 else product * (1 << -t))
    if not np.array_equal(wn, tr["wn"]):
        problems.append(f"{where}: Wn differs from sat_16(rnd(W16 * q, t)) at {int(np.sum(wn != tr['wn']))} values")
    if norm and abs(math.sqrt(float(np.sum(tr["wn"] * tr["wn"]))) / 32768.0 - 1.0) > 2.0**-10:
        problems.append(f"{where}: row norm of Wn is not 2^15")
    return problems


def check_grid(grid, wn_rows, symbols, out_shift, where):
    """grid: symbols x 12 x 32, wn_rows: L x 32 complex int, symbols: data symbols x L x 12 complex int."""
    problems = []
    for index in range(grid.shape[0]):
        s = symbols[index]
        sr, si = s.real.astype(np.int64), s.imag.astype(np.int64)
        wr, wi = wn_rows.real.astype(np.int64), wn_rows.imag.astype(np.int64)
        acc_re = wr.T @ sr - wi.T @ si
        acc_im = wr.T @ si + wi.T @ sr
        expect_re = sat16(rnd(acc_re, 15 + out_shift)).T
        expect_im = sat16(rnd(acc_im, 15 + out_shift)).T
        bad = int(np.sum(expect_re != grid[index].real) + np.sum(expect_im != grid[index].imag))
        if bad:
            problems.append(f"{where} data symbol {index}: {bad} grid values differ from the stated rounding")
        if np.any(np.abs(grid[index].real) > INT16_MAX) or np.any(np.abs(grid[index].imag) > INT16_MAX):
            problems.append(f"{where} data symbol {index}: -32768 written")
    return problems


def measure_sinr(h_int, grid, symbols, a_h, a_s, out_shift, sigma2):
    """Per-layer SINR at the UEs from the grid through H^T, with the least-squares effective matrix."""
    layers = h_int.shape[1]
    x = grid.reshape(-1, PORTS).T
    s = np.concatenate([symbols[index] for index in range(len(symbols))], axis=1) / a_s
    r = h_int.T @ x / (a_h * a_s * 2.0 ** -out_shift)
    c = r @ s.conj().T @ np.linalg.inv(s @ s.conj().T)
    e = r - c @ s
    distortion = np.mean(np.abs(e) ** 2, axis=1)
    return rzf.sinr_from_gains(c, sigma2, distortion), layers


def erased_from_grid(grid, symbols, erased_layers, where):
    """Least-squares precoder of one PRB from the grid; the column of an erased layer must be empty."""
    problems = []
    x = grid.reshape(-1, PORTS).T
    s = np.concatenate([symbols[index] for index in range(len(symbols))], axis=1)
    p = x @ s.conj().T @ np.linalg.inv(s @ s.conj().T)
    power = np.sum(np.abs(p) ** 2, axis=0)
    live = [i for i in range(p.shape[1]) if i not in erased_layers]
    reference = float(np.mean(power[live])) if live else 1.0
    for layer in erased_layers:
        if power[layer] > 1e-6 * reference:
            problems.append(f"{where} layer {layer}: erased, but its column of the grid has "
                            f"{10 * math.log10(power[layer] / reference):.1f} dB of the live columns' power")
    return problems


def run_case(case, model, problems, target="model", watchdog=0):
    rng = np.random.default_rng(case["seed"]["value"])
    snr_db = case["snr_db"]
    sigma2 = 10.0 ** (-snr_db / 10.0)
    a_h = case.get("channel_scale", 2048.0)
    a_s = case.get("symbol_scale", 4096.0)
    rho = case["channel"].get("rho") if case["channel"]["model"] == "exponential" else None
    alpha = float(np.float32(case.get("alpha_scale", 1.0) * sigma2 * a_h * a_h))
    layers = [ue["layers"] for ue in case["ues"]]
    modulations = [ue["modulation"] for ue in case["ues"]]
    groups = [(g["first_prb"], g["prb_count"], g["ues"]) for g in case["groups"]]
    port_mask = int(case.get("port_mask", "ffffffff"), 16)
    job = PrecodingJob(layers, groups, alpha, out_shift=case.get("out_shift", 0), port_mask=port_mask,
                       symbol_mask=case.get("symbol_mask", 0x3FFF))

    channels, symbols, truth = [], [], []
    for g, _ in job.work_order():
        members = job.groups[g][2]
        count = job.group_layers(g)
        h = rzf.draw_channel(rng, count, rho)
        for first, second in case.get("identical_lanes", []):
            h[:, second] = h[:, first]
        gains_db = [case["ues"][u].get("gain_db", 0.0) for u in members for _ in range(layers[u])]
        h = h * 10.0 ** (np.array(gains_db) / 20.0)[None, :]
        h_int = to_complex_int(h, a_h)
        h_int[[p for p in range(PORTS) if not (port_mask >> p) & 1], :] = 0
        channels.append(h_int)
        mods = [modulations[u] for u in members for _ in range(layers[u])]
        per_symbol = []
        for _ in job.data_symbols():
            s = np.stack([rzf.layer_symbols(rng, m, SUBCARRIERS) for m in mods])
            per_symbol.append(to_complex_int(s, a_s))
        symbols.append(per_symbol)
        truth.append(h_int / a_h)

    recorder = ImageRecorder(model)
    job.store(recorder, channels, symbols)
    handle, (status, detail, grid_bytes, report_count) = model.run()
    total = sum(count for _, count, _ in groups) * len(job.data_symbols()) * RUN_BYTES
    print(f"case {case['name']}: status {STATUS_NAMES[status]} detail {detail}, {grid_bytes} grid bytes, "
          f"alpha {alpha:.6g}")
    if (status, grid_bytes, report_count) != (0, total, 0):
        problems.append(f"completion {status}/{detail}, {grid_bytes} bytes and {report_count} reports, "
                        f"expected OK, {total} bytes and 0 reports")
        model.retire(handle)
        return []

    top_memory = None
    if target == "top":
        out_dir = ROOT / "build" / "gen" / "top_precoder" / case["name"]
        ran = run_top(recorder, out_dir, case["name"], case["seed"]["value"], watchdog)
        if ran is None:
            problems.append("the top-level run left no grid dump")
            model.retire(handle)
            return []
        top_memory, clean = ran
        if not clean:
            problems.append("the top-level run failed its own checks (see the simulation log above)")

    worst = 0.0
    worst_row = 0.0
    seen_shifts = []
    saturated = 0
    rows = []
    for seq, (g, prb) in enumerate(job.work_order()):
        where = f"PRB {prb}"
        grid = read_grid(model, job, seq)
        if grid is None:
            problems.append(f"{where}: grid bytes missing from the model")
            continue
        if top_memory is not None:
            block_grid = grid_from_dump(top_memory, job, seq)
            if block_grid is None:
                problems.append(f"{where}: grid bytes missing from the block's dump")
                continue
            differ = int(np.sum(block_grid != grid))
            if differ:
                problems.append(f"{where}: {differ} grid samples of the block differ from the model")
            grid = block_grid
        count = job.group_layers(g)
        traces = [model.trace(seq, layer) for layer in range(count)]
        hm_re, hm_im, eh, shifts = channel_mantissas(channels[seq])
        factor_rows = model.factor_rows(hm_re, hm_im, eh, shifts, job.alpha_bits())
        plain_rows = model.factor_rows(hm_re, hm_im, eh, np.zeros_like(shifts), job.alpha_bits())
        found, row_error = check_rows(factor_rows, plain_rows, traces, hm_re, hm_im, shifts, where)
        problems.extend(found)
        worst_row = max(worst_row, row_error)
        seen_shifts.extend(int(c) for c in shifts[:count])
        print(f"  PRB {prb:3d}: tile exponent {eh}, column shifts {' '.join(str(int(c)) for c in shifts[:count])}")
        wn_rows = np.zeros((count, PORTS), dtype=complex)
        for layer, tr in enumerate(traces):
            problems.extend(check_normalization(tr, f"{where} layer {layer}"))
            wn_rows[layer] = tr["wn"][:, 0] + 1j * tr["wn"][:, 1]
            if tr["erased"] and np.any(tr["wn"]):
                problems.append(f"{where} layer {layer}: erased but transmits")
        erased_layers = [layer for layer, tr in enumerate(traces) if tr["erased"]]
        if erased_layers:
            problems.extend(erased_from_grid(grid, symbols[seq], erased_layers, where))
        problems.extend(check_grid(grid, wn_rows, symbols[seq], job.out_shift, where))
        saturated += int(np.sum(np.abs(grid.real) == INT16_MAX) + np.sum(np.abs(grid.imag) == INT16_MAX))
        for p in range(PORTS):
            if not (port_mask >> p) & 1 and np.any(grid[:, :, p]):
                problems.append(f"{where}: disabled port {p} is not zero")

        if case.get("check_sinr", True):
            measured, _ = measure_sinr(channels[seq], grid, symbols[seq], a_h, a_s, job.out_shift, sigma2)
            reference = rzf.reference_sinr(truth[seq], alpha / (a_h * a_h), sigma2)
            measured_db = 10.0 * np.log10(measured)
            reference_db = 10.0 * np.log10(reference)
            problems.extend(check_sinr(measured_db, reference_db, where))
            deviation = np.abs(measured_db - reference_db)
            worst = max(worst, float(np.max(deviation)))
            rows.append((prb, reference_db.mean(), deviation.max()))

    # The model's DPI path gives the same bytes for one run
    first_run = job.grid_addr(job.data_symbols()[0], job.work_order()[0][1])
    direct = model.expect_block(first_run, RUN_BYTES)
    through_dpi = bytes(model.expect(first_run + i) or 0 for i in range(RUN_BYTES))
    if direct != through_dpi:
        problems.append("smo_model_expect and the precoder's grid differ on the first run")

    # PRBs outside the groups and symbols outside the mask are not written
    used = {prb for _, prb in job.work_order()}
    for s in range(SYMBOLS):
        for prb in range(MAX_PRBS):
            addr = job.grid_addr(s, prb)
            written = s in job.data_symbols() and prb in used
            for probe in (addr, addr + RUN_BYTES - 1):
                if (model.expect(probe) is not None) != written:
                    state = "left out of" if written else "written by"
                    problems.append(f"symbol {s} PRB {prb}: byte 0x{probe:x} is {state} the model's grid")
    model.retire(handle)

    for prb, mean_db, deviation in rows:
        print(f"  PRB {prb:3d}: RZF mean SINR {mean_db:7.3f} dB, largest deviation {deviation:.4f} dB")
    if rows:
        print(f"case {case['name']}: largest SINR deviation {worst:.4f} dB (limit {LIMIT_DB} dB)")
    print(f"case {case['name']}: {saturated} grid values saturated")
    print(f"case {case['name']}: rows of M16 with the column shifts within {worst_row:.2f} steps of the rows "
          f"without them (limit 1)")
    span = case.get("column_shift_span")
    if span and seen_shifts and (min(seen_shifts) > span[0] or max(seen_shifts) < span[1]):
        problems.append(f"column shifts run from {min(seen_shifts)} to {max(seen_shifts)}, so they do not reach "
                        f"both {span[0]} and {span[1]}")
    if case.get("expect_saturation") and saturated == 0:
        problems.append("no grid value saturated, so the saturation is not exercised")
    return rows


def erased_check(case, model, problems):
    """Identical lanes with a small alpha must be erased and transmit zero."""
    for first, second in case["identical_lanes"]:
        for seq in range(sum(g["prb_count"] for g in case["groups"])):
            for layer in (first, second):
                tr = model.trace(seq, layer)
                if tr is None or not tr["erased"] or np.any(tr["wn"]):
                    problems.append(f"PRB #{seq} layer {layer}: identical lane not erased or not zero")


# Validation


def rule_cases():
    """(name, job, precoder_build, installed, expected status, expected detail)."""
    one = [(4, 2, [0])]
    cases = []
    base = dict(layers=[2], groups=one, alpha=1000.0)
    cases.append(("uplink build", PrecodingJob(**base), 0, True, 5, 1))
    cases.append(("precoder build, model not installed", PrecodingJob(**base), 1, False, 5, 1))
    cases.append(("good job", PrecodingJob(**base), 1, True, 0, 0))
    for label, alpha in (("alpha 0", 0), ("alpha -1", 0xBF800000), ("alpha inf", 0x7F800000),
                         ("alpha NaN", 0x7FC00000), ("alpha subnormal", 0x00000001), ("alpha -0", 0x80000000),
                         ("alpha smallest normal", 0x00800000), ("alpha just below 1", 0x3F7FFFFF),
                         ("alpha 2^64", 0x5F800000), ("alpha largest normal", 0x7F7FFFFF)):
        cases.append((label, PrecodingJob(layers=[2], groups=one, alpha=alpha), 1, True, 1, 18))
    cases.append(("alpha 1", PrecodingJob(layers=[2], groups=one, alpha=0x3F800000), 1, True, 0, 0))
    cases.append(("alpha just below 2^64", PrecodingJob(layers=[2], groups=one, alpha=0x5F7FFFFF), 1, True, 0, 0))
    cases.append(("SSOR bit", PrecodingJob(**base, mode=1 | 4 | (2 << 4), omega=100), 1, True, 1, 19))
    cases.append(("SSOR bit, omega 0", PrecodingJob(**base, mode=1 | 4 | (2 << 4), omega=0), 1, True, 1, (14, 19)))
    cases.append(("grid stride below the span", PrecodingJob(**base, symbol_mask=0x0011, grid_stride_units=24 * 6 - 1),
                  1, True, 1, 20))
    cases.append(("grid stride at the span", PrecodingJob(**base, symbol_mask=0x0011, grid_stride_units=24 * 6),
                  1, True, 0, 0))
    cases.append(("one symbol, stride 0", PrecodingJob(**base, symbol_mask=0x0100, grid_stride_units=0), 1, True, 0, 0))
    cases.append(("Qm 3 is ignored", PrecodingJob(**base, qm=[[3, 3]]), 1, True, 0, 0))
    cases.append(("prb_total is ignored", PrecodingJob(**base, prb_total=[7]), 1, True, 0, 0))
    cases.append(("nine layers in a group", PrecodingJob(layers=[5, 4], groups=[(4, 2, [0, 1])], alpha=1.0), 1, True,
                  1, 9))
    cases.append(("UE with 0 layers", PrecodingJob(layers=[0], groups=one, alpha=1.0), 1, True, 1, 10))
    cases.append(("groups overlap", PrecodingJob(layers=[1, 1], groups=[(4, 2, [0]), (5, 1, [1])], alpha=1.0), 1,
                  True, 1, 5))
    cases.append(("no symbol", PrecodingJob(**base, symbol_mask=0xC000), 1, True, 1, 16))
    return cases


def check_rule(model, name, job, precoder_build, installed, status, detail):
    problems = []
    rng = np.random.default_rng(7)
    channels, symbols = [], []
    for g, _ in job.work_order():
        n = max(1, job.group_layers(g))
        channels.append(to_complex_int(rzf.draw_channel(rng, min(n, 8)), 2048.0))
        symbols.append([to_complex_int(rzf.layer_symbols(rng, "QPSK", SUBCARRIERS * min(n, 8)).reshape(min(n, 8),
                                                                                                        SUBCARRIERS),
                                       4096.0) for _ in job.data_symbols()])
    job.store(model, channels, symbols)
    handle, (got_status, got_detail, grid_bytes, report_count) = model.run(precoder_build, installed)
    allowed = detail if isinstance(detail, tuple) else (detail,)
    if got_status != status or (status == 1 and not all(model.lib.smo_model_detail_ok(handle, d) for d in allowed)) \
            or (status != 1 and got_detail != allowed[0]):
        problems.append(f"{name}: status {got_status} detail {got_detail}, expected {status} detail {detail}")
    if status == 0:
        total = sum(c for _, c, _ in job.groups) * len(job.data_symbols()) * RUN_BYTES
        if grid_bytes != total or report_count != 0:
            problems.append(f"{name}: {grid_bytes} grid bytes and {report_count} reports, expected {total} and 0")
    elif grid_bytes != 0 or model.expect(GRID_BASE + RUN_BYTES * 4) is not None:
        problems.append(f"{name}: a failed job has grid bytes")
    model.retire(handle)
    return problems


RSQRT_SCAN = r"""
#include <stdio.h>
#include <stdint.h>
#include <string.h>
#include "smo_arith.h"
int main(void) {
  float largest = 0.0f;
  uint32_t bits;
  for (bits = 0x3F800000u; bits < 0x40800000u; bits++) {
    float f, y;
    memcpy(&f, &bits, 4);
    y = smo_rsqrt(f);
    if (y > largest) largest = y;
  }
  printf("%.9g\n", largest);
  return 0;
}
"""


def check_rsqrt_below_one(build_dir):
    """rsqrt(f) < 1 for every binary32 f in [1, 4), so that t_i is never negative."""
    source = build_dir / "rsqrt_scan.c"
    program = build_dir / "rsqrt_scan"
    source.write_text(RSQRT_SCAN)
    subprocess.run(["gcc", "-std=c99", "-O2", "-ffp-contract=off", f"-I{MODEL_DIR}", "-o", str(program), str(source),
                    str(MODEL_DIR / "smo_arith.c"), "-lm"], check=True)
    largest = float(subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout)
    print(f"largest rsqrt(f) over [1, 4): {largest:.9g}")
    return [] if largest < 1.0 else [f"rsqrt reaches {largest!r}, so t can be negative"]


def run_rules(model):
    problems = check_rsqrt_below_one(model.build_dir)
    for case in rule_cases():
        found = check_rule(model, *case)
        print(f"rule case {case[0]}: {'ok' if not found else 'FAILED'}")
        problems.extend(found)
    return problems


def selftest(model):
    """Each check must fail on wrong data."""
    failures = []
    if not check_sinr([10.0, 20.3], [10.0, 20.0], "selftest"):
        failures.append("check_sinr passed a 0.3 dB deviation")
    if not check_sinr([float("nan")], [10.0], "selftest"):
        failures.append("check_sinr passed a NaN")
    w16 = np.zeros((PORTS, 2), dtype=np.int64)
    w16[:, 0] = np.arange(PORTS) * 700 - 11000
    w16[:, 1] = 9000 - np.arange(PORTS) * 300
    norm = int(np.sum(w16 * w16))
    g = np.float32(1.0 / math.sqrt(norm))
    g_bits = struct.unpack("<I", struct.pack("<f", g))[0]
    q, t = expected_q_t(g_bits)
    wn = sat16(rnd(w16 * q, t))
    good = {"w16": w16, "norm": norm, "g_bits": g_bits, "q": q, "t": t, "wn": wn, "erased": False}
    if check_normalization(good, "selftest"):
        failures.append("check_normalization failed a good row: " + "; ".join(check_normalization(good, "selftest")))
    for key, change in (("norm", lambda v: v + 1), ("q", lambda v: v + 1), ("t", lambda v: v + 1),
                        ("g_bits", lambda v: v + 0x100000)):
        bad = dict(good)
        bad[key] = change(good[key])
        if not check_normalization(bad, "selftest"):
            failures.append(f"check_normalization passed a wrong {key}")
    bad = dict(good)
    bad["wn"] = good["wn"].copy()
    bad["wn"][5, 1] += 1
    if not check_normalization(bad, "selftest"):
        failures.append("check_normalization passed a wrong Wn value")
    rng = np.random.default_rng(3)
    wn_rows = (rng.integers(-20000, 20000, (2, PORTS)) + 1j * rng.integers(-20000, 20000, (2, PORTS)))
    symbols = [rng.integers(-30000, 30000, (2, SUBCARRIERS)) + 1j * rng.integers(-30000, 30000, (2, SUBCARRIERS))]
    grid = np.zeros((1, SUBCARRIERS, PORTS), dtype=complex)
    acc_re = wn_rows.real.astype(np.int64).T @ symbols[0].real.astype(np.int64) - \
        wn_rows.imag.astype(np.int64).T @ symbols[0].imag.astype(np.int64)
    acc_im = wn_rows.real.astype(np.int64).T @ symbols[0].imag.astype(np.int64) + \
        wn_rows.imag.astype(np.int64).T @ symbols[0].real.astype(np.int64)
    grid[0] = (sat16(rnd(acc_re, 15)) + 1j * sat16(rnd(acc_im, 15))).T
    if check_grid(grid, wn_rows, symbols, 0, "selftest"):
        failures.append("check_grid failed a good grid")
    if not check_grid(grid, wn_rows, symbols, 1, "selftest"):
        failures.append("check_grid passed the wrong output shift")
    wrong = grid.copy()
    wrong[0, 3, 7] += 1
    if not check_grid(wrong, wn_rows, symbols, 0, "selftest"):
        failures.append("check_grid passed a changed value")
    wrong = grid.copy()
    wrong[0, 0, 0] = -32768
    if not check_grid(wrong, wn_rows, symbols, 0, "selftest"):
        failures.append("check_grid passed -32768")
    symbols = [rng.integers(-3000, 3000, (3, SUBCARRIERS)) + 1j * rng.integers(-3000, 3000, (3, SUBCARRIERS))
               for _ in range(4)]
    precoder = rng.standard_normal((PORTS, 3)) + 1j * rng.standard_normal((PORTS, 3))
    precoder[:, 1] = 0
    grid = np.array([np.round(precoder @ s).T for s in symbols])
    if erased_from_grid(grid, symbols, [1], "selftest"):
        failures.append("erased_from_grid failed a grid without the erased layer")
    if not erased_from_grid(grid, symbols, [2], "selftest"):
        failures.append("erased_from_grid passed a grid in which the erased layer transmits")
    name, job, build, installed, _, _ = rule_cases()[2]
    if not check_rule(model, name, job, build, installed, 1, 18):
        failures.append("check_rule passed a wrong expected status")
    failures.extend(selftest_rows(rng))
    return failures


def selftest_rows(rng):
    """check_rows on rows built here from double-precision RZF, then with one thing wrong at a time."""
    failures = []
    h = rng.standard_normal((PORTS, 3)) + 1j * rng.standard_normal((PORTS, 3))
    h[:, 2] *= 0.03
    h_int = to_complex_int(h, 2000.0)
    hm_re, hm_im, eh, shifts = channel_mantissas(h_int)
    hs = (hm_re + 1j * hm_im) * 2.0 ** -eh
    inverse = np.linalg.inv(hs.conj().T @ hs + 4.0e4 * np.eye(3))

    def rows_of(column_exponents):
        rows = []
        for i in range(3):
            scaled = inverse[i] / inverse[i, i].real * 2.0 ** -column_exponents[:3]
            peak = max(np.max(np.abs(scaled.real)), np.max(np.abs(scaled.imag)))
            em = 14 - math.floor(math.log2(peak))
            if round(peak * 2.0 ** em) >= 2 ** 15:
                em -= 1
            m16 = np.zeros(8, complex)
            m16[:3] = np.round(scaled.real * 2.0 ** em) + 1j * np.round(scaled.imag * 2.0 ** em)
            rows.append({"m16": m16, "em": em, "erased": False})
        return rows

    rows = rows_of(shifts)
    plain = rows_of(np.zeros(8, np.int64))
    traces = [{"w16": weights16(row["m16"], hm_re, hm_im, shifts), "erased": False} for row in rows]
    if shifts[2] - shifts[0] < 3:
        failures.append(f"check_rows selftest: the weak column got no larger shift ({shifts.tolist()})")
    found, _ = check_rows(rows, plain, traces, hm_re, hm_im, shifts, "selftest")
    if found:
        failures.append("check_rows failed good rows: " + "; ".join(found))
    wrong_shifts = shifts + np.eye(8, dtype=np.int64)[1]
    if not check_rows(rows, plain, traces, hm_re, hm_im, wrong_shifts, "selftest")[0]:
        failures.append("check_rows passed a wrong column shift")
    if not check_rows(rows_of(-shifts), plain, traces, hm_re, hm_im, shifts, "selftest")[0]:
        failures.append("check_rows passed rows scaled by 2^+c_j")
    unshifted = [dict(trace, w16=weights16(row["m16"], hm_re, hm_im, np.zeros(8, np.int64)))
                 for row, trace in zip(rows, traces)]
    if not check_rows(rows, plain, unshifted, hm_re, hm_im, shifts, "selftest")[0]:
        failures.append("check_rows passed W16 formed on the unshifted columns")
    if not check_rows(rows[:2], plain, traces, hm_re, hm_im, shifts, "selftest")[0]:
        failures.append("check_rows passed a missing row")
    wrong = [dict(row, erased=i == 1) for i, row in enumerate(rows)]
    if not check_rows(wrong, plain, traces, hm_re, hm_im, shifts, "selftest")[0]:
        failures.append("check_rows passed an erasure the job does not have")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?", help="case name in dv/tests/cases, or a path to a case file")
    parser.add_argument("--rules", action="store_true", help="run the validation cases")
    parser.add_argument("--selftest", action="store_true", help="check that every check can fail")
    parser.add_argument("--build", default=None, help="folder for the model library (build/gen/precoder/NAME)")
    parser.add_argument("--target", choices=["model", "top"], default="model",
                        help="take the grid from the reference model or from the precoder build of smo_top")
    parser.add_argument("--watchdog", type=int, default=0, help="cycle watchdog of the testbench")
    args = parser.parse_args()
    name = "selftest" if args.selftest else "rules" if args.rules else Path(args.case or "none").stem
    folder = "precoder" if args.target == "model" else "top_precoder_model"
    model = Model(Path(args.build) if args.build else ROOT / "build" / "gen" / folder / name)

    if args.selftest:
        failures = selftest(model)
        for failure in failures:
            print(f"selftest: {failure}")
        print("TEST PASSED" if not failures else "TEST FAILED")
        return 0 if not failures else 1

    if args.rules:
        problems = run_rules(model)
    elif args.case:
        case = load_case(args.case)
        problems = []
        run_case(case, model, problems, args.target, args.watchdog)
        if case.get("identical_lanes"):
            erased_check(case, model, problems)
    else:
        parser.error("name a case, or give --rules or --selftest")
    for problem in problems[:40]:
        print(f"problem: {problem}")
    if len(problems) > 40:
        print(f"problem: {len(problems) - 40} more")
    print("TEST PASSED" if not problems else f"TEST FAILED: {len(problems)} problems")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
