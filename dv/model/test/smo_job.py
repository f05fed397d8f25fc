"""Job builder and ctypes binding of the reference model, for the model's own checks."""

import ctypes
import os
import struct
import subprocess

import numpy as np

MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
MODEL_SOURCES = ["smo_mem.c", "smo_arith.c", "smo_model.c", "smo_ssor_model.c", "smo_tp_model.c"]
CFLAGS = ["-std=c99", "-O2", "-ffp-contract=off", "-Wall", "-Wextra", "-fPIC", "-shared"]

DESC_ADDR = 0x0000_1000
UE_ADDR = 0x0000_2000
GROUP_ADDR = 0x0000_3000
NOISE_ADDR = 0x0000_4000
REPORT_ADDR = 0x0000_5000
CHAN_ADDR = 0x0010_0000
IQ_ADDR = 0x0100_0000
IQ_STRIDE = 273 * 1536
LLR_ADDR = 0x1000_0000
LLR_SPACING = 0x0100_0000


def build_library(build_dir):
    os.makedirs(build_dir, exist_ok=True)
    target = os.path.join(build_dir, "libsmo_model.so")
    sources = [os.path.join(MODEL_DIR, name) for name in MODEL_SOURCES]
    subprocess.run(["gcc", *CFLAGS, "-o", target, *sources, "-lm"], check=True)
    return target


class Model:
    def __init__(self, library_path):
        lib = ctypes.CDLL(library_path)
        lib.smo_mem_write.argtypes = [ctypes.c_uint64, ctypes.c_char_p, ctypes.c_size_t]
        lib.smo_mem_read.argtypes = [ctypes.c_uint64, ctypes.c_char_p, ctypes.c_size_t]
        lib.smo_model_job.argtypes = [ctypes.c_int64, ctypes.c_int, ctypes.c_int]
        lib.smo_model_expect.argtypes = [ctypes.c_int64, ctypes.POINTER(ctypes.c_ubyte)]
        int_ptr = ctypes.POINTER(ctypes.c_int)
        lib.smo_model_cpl.argtypes = [ctypes.c_int, int_ptr, int_ptr, int_ptr, int_ptr]
        lib.smo_model_stat.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, int_ptr, int_ptr]
        lib.smo_llr_axis.argtypes = [ctypes.c_int, ctypes.c_uint32, ctypes.c_int32, ctypes.POINTER(ctypes.c_int8)]
        lib.smo_evm_axis.argtypes = [ctypes.c_int, ctypes.c_uint32, ctypes.c_int32]
        self.lib = lib

    def write(self, addr, data):
        data = bytes(data)
        self.lib.smo_mem_write(addr, data, len(data))

    def job(self, desc_addr=DESC_ADDR, precoder_build=0):
        return self.lib.smo_model_job(desc_addr, 0, precoder_build)

    def cpl(self, handle):
        values = [ctypes.c_int() for _ in range(4)]
        self.lib.smo_model_cpl(handle, *[ctypes.byref(v) for v in values])
        return tuple(v.value for v in values)

    def stat(self, handle, seq_prb, layer):
        bits, erased = ctypes.c_int(), ctypes.c_int()
        if not self.lib.smo_model_stat(handle, seq_prb, layer, ctypes.byref(bits), ctypes.byref(erased)):
            return None
        sinr = struct.unpack("<f", struct.pack("<i", bits.value))[0]
        return sinr, bool(erased.value)

    def expect(self, addr, count):
        out = np.zeros(count, dtype=np.int16)
        value = ctypes.c_ubyte()
        for i in range(count):
            if not self.lib.smo_model_expect(addr + i, ctypes.byref(value)):
                raise AssertionError("byte 0x%x is not expected by the model" % (addr + i))
            out[i] = value.value
        return out

    def has_expect(self, addr):
        value = ctypes.c_ubyte()
        return bool(self.lib.smo_model_expect(addr, ctypes.byref(value)))

    def retire(self, handle):
        self.lib.smo_model_retire(handle)

    def llr_axis(self, qm, beta, x):
        out = (ctypes.c_int8 * 4)()
        count = self.lib.smo_llr_axis(qm, beta, x, out)
        return list(out[:count])

    def evm_axis(self, qm, beta, x):
        return self.lib.smo_evm_axis(qm, beta, x)


def qam_map(bits, qm):
    """Unit-energy symbols of TS 38.211 section 5.1 from bits shaped (..., qm)."""
    b = 1 - 2 * bits.astype(np.int64)
    if qm == 2:
        re, im, scale = b[..., 0], b[..., 1], np.sqrt(2)
    elif qm == 4:
        re = b[..., 0] * (2 - b[..., 2])
        im = b[..., 1] * (2 - b[..., 3])
        scale = np.sqrt(10)
    elif qm == 6:
        re = b[..., 0] * (4 - b[..., 2] * (2 - b[..., 4]))
        im = b[..., 1] * (4 - b[..., 3] * (2 - b[..., 5]))
        scale = np.sqrt(42)
    else:
        re = b[..., 0] * (8 - b[..., 2] * (4 - b[..., 4] * (2 - b[..., 6])))
        im = b[..., 1] * (8 - b[..., 3] * (4 - b[..., 5] * (2 - b[..., 7])))
        scale = np.sqrt(170)
    return (re + 1j * im) / scale


class Job:
    """One detection job: UEs as (n_layers, [qm per layer]), groups as (first_prb, prb_count, [ue indices])."""

    def __init__(self, ues, groups, symbol_mask=0x3FFF, port_mask=0xFFFFFFFF, llr_scale=256, mode=0, omega=0):
        self.ues = ues
        self.groups = groups
        self.symbol_mask = symbol_mask
        self.port_mask = port_mask
        self.llr_scale = llr_scale
        self.mode = mode
        self.omega = omega
        self.prb_total = [0] * len(ues)
        for first, count, members in groups:
            for u in members:
                if u < len(ues):
                    self.prb_total[u] += count
        self.symbols = [l for l in range(14) if (symbol_mask >> l) & 1]

    def group_layers(self, members):
        return sum(self.ues[u][0] for u in members)

    def ue_bytes(self, u):
        return sum(self.ues[u][1])

    def llr_base(self, u):
        return LLR_ADDR + u * LLR_SPACING

    def write_tables(self, model, n_groups=None, n_ues=None, prb_total=None):
        desc = struct.pack(
            "<QQQQQQIIHBBBBH", IQ_ADDR, CHAN_ADDR, NOISE_ADDR, GROUP_ADDR, UE_ADDR, REPORT_ADDR, IQ_STRIDE,
            self.port_mask, self.symbol_mask, len(self.groups) if n_groups is None else n_groups,
            len(self.ues) if n_ues is None else n_ues, self.mode, self.omega, self.llr_scale)
        model.write(DESC_ADDR, desc)
        table = b""
        totals = prb_total or self.prb_total
        for u, (n_layers, qms) in enumerate(self.ues):
            qm_word = 0
            for v, qm in enumerate(qms):
                qm_word |= qm << (4 * v)
            table += struct.pack("<QHBBI", self.llr_base(u), totals[u], n_layers, 0, qm_word)
        model.write(UE_ADDR, table)
        table = b""
        for first, count, members in self.groups:
            ue_list = list(members) + [0] * (8 - len(members))
            table += struct.pack("<HHB3x8B", first, count, len(members), *ue_list)
        model.write(GROUP_ADDR, table)

    def write_noise(self, model, variance):
        model.write(NOISE_ADDR, struct.pack("<32I", *[int(v) for v in variance]))

    def write_channel(self, model, prb, h):
        """h: complex int array (32 ports, L layers)."""
        block = np.zeros((8, 32, 2), dtype="<i2")
        block[: h.shape[1], :, 0] = np.real(h).T
        block[: h.shape[1], :, 1] = np.imag(h).T
        model.write(CHAN_ADDR + prb * 1024, block.tobytes())

    def write_iq(self, model, prb, symbol, y):
        """y: complex int array (12 subcarriers, 32 ports)."""
        block = np.zeros((12, 32, 2), dtype="<i2")
        block[:, :, 0] = np.real(y)
        block[:, :, 1] = np.imag(y)
        model.write(IQ_ADDR + symbol * IQ_STRIDE + prb * 1536, block.tobytes())


def quantize(z, limit=32767):
    re = np.clip(np.round(np.real(z)), -limit, limit)
    im = np.clip(np.round(np.imag(z)), -limit, limit)
    return (re + 1j * im).astype(np.complex128)
