"""Effective SINR of QPSK layers, measured from the LLRs the block writes against the transmitted symbols."""

import ctypes
import math

import numpy as np

import case_image

LIMIT_DB = 0.25
SIGMAS = 3.0
LLR_MAX = 127
SUBCARRIERS = case_image.SUBCARRIERS


def ue_prb_index(layout):
    """Position of each (seq, ue) in the UE's allocation, which runs over its PRBs in ascending order."""
    order = layout.work_order()
    index = {}
    for u in range(len(layout.ues)):
        prbs = sorted(prb for g, prb in order if u in layout.groups[g]["ues"])
        position = {prb: i for i, prb in enumerate(prbs)}
        for seq, (g, prb) in enumerate(order):
            if u in layout.groups[g]["ues"]:
                index[(seq, u)] = position[prb]
    return index


def buffer_sizes(case, layout):
    symbols = len(case["data_symbols"])
    return [symbols * SUBCARRIERS * layout.prb_total[u] * sum(qms) for u, qms in enumerate(layout.ues)]


def llrs_from_model(lib, case, layout):
    """The model's expected LLR bytes of every UE buffer, as int8."""
    value = ctypes.c_ubyte()
    buffers = []
    for u, size in enumerate(buffer_sizes(case, layout)):
        base = case_image.LLR_BASE + u * case_image.LLR_SPACING
        data = bytearray(size)
        for i in range(size):
            if not lib.smo_model_expect(base + i, ctypes.byref(value)):
                raise RuntimeError(f"the model expects no LLR byte at {base + i:x}")
            data[i] = value.value
        buffers.append(np.frombuffer(bytes(data), dtype=np.int8))
    return buffers


def llrs_from_dump(path, case, layout):
    """LLR bytes of every UE buffer from the testbench's dump (image format); a byte left out reads as 0."""
    sizes = buffer_sizes(case, layout)
    buffers = [bytearray(size) for size in sizes]
    for line in open(path):
        line = line.split("#")[0].strip()
        if not line:
            continue
        addr_text, data_text = line.split()
        addr = int(addr_text, 16)
        data = bytes.fromhex(data_text)
        u = (addr - case_image.LLR_BASE) // case_image.LLR_SPACING
        offset = addr - case_image.LLR_BASE - u * case_image.LLR_SPACING
        if not 0 <= u < len(sizes) or offset + len(data) > sizes[u]:
            raise RuntimeError(f"LLR dump line at {addr:x} outside every UE buffer")
        buffers[u][offset:offset + len(data)] = data
    return [np.frombuffer(bytes(b), dtype=np.int8) for b in buffers]


def model_layer_values(lib, handle, layout):
    """beta and the erasure flag of every (seq, lane) from the model."""
    beta = {}
    erased = {}
    bits, flag, value = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
    for seq, (g, _) in enumerate(layout.work_order()):
        for lane in range(len(layout.lanes(layout.groups[g]))):
            if not lib.smo_model_beta(handle, seq, lane, ctypes.byref(value)):
                raise RuntimeError(f"the model has no beta for PRB #{seq} lane {lane}")
            lib.smo_model_stat(handle, seq, lane, ctypes.byref(bits), ctypes.byref(flag))
            beta[(seq, lane)] = value.value
            erased[(seq, lane)] = bool(flag.value)
    return beta, erased


def read_reference(path):
    sinr = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        _, seq, _, lane, _, value, _ = line.split()
        sinr[(int(seq), int(lane))] = float(value)
    return sinr


def check(case, layout, sent, reference, beta, erased, buffers):
    """Prints one line per QPSK layer and the verdict; True if every layer is within its bound."""
    symbols = len(case["data_symbols"])
    position = ue_prb_index(layout)
    errors = {}
    expected = {}
    saturated = {}
    skipped = {}
    for seq, (g, _) in enumerate(layout.work_order()):
        for lane, (u, v, report, offset) in enumerate(layout.lanes(layout.groups[g])):
            if layout.ues[u][v] != 2:
                continue
            if erased[(seq, lane)]:
                skipped[report] = skipped.get(report, 0) + 1
                continue
            stride = sum(layout.ues[u])
            n_u = SUBCARRIERS * layout.prb_total[u]
            first = SUBCARRIERS * position[(seq, u)]
            rows = (np.arange(symbols)[:, None] * n_u + first + np.arange(SUBCARRIERS)[None, :]) * stride + offset
            llr = buffers[u][rows].astype(np.int64), buffers[u][rows + 1].astype(np.int64)
            x = llr[0] + 1j * llr[1]
            point = np.sign(sent[seq, :, lane].real) + 1j * np.sign(sent[seq, :, lane].imag)
            b = float(beta[(seq, lane)])
            if b <= 0.0:
                raise RuntimeError(f"PRB #{seq} lane {lane} has beta 0 without being erased")
            saturated[report] = saturated.get(report, 0) + int(np.sum(np.abs(llr[0]) >= LLR_MAX) +
                                                                np.sum(np.abs(llr[1]) >= LLR_MAX))

            # Error power relative to the signal power beta^2 / 2 of the point
            scaled = np.abs(x - 0.5 * b * point) ** 2 / (0.5 * b * b)
            errors.setdefault(report, []).append(scaled.ravel())

            # MMSE error and the rounding of x to whole LSBs (1/12 per axis)
            count = scaled.size
            expected.setdefault(report, []).append(
                (count, count / reference[(seq, lane)], count / (3.0 * b * b)))

    if not errors:
        print("Effective SINR FAIL: the case has no QPSK layer")
        return False
    print(f"{'report':>6} {'REs':>7} {'MMSE dB':>8} {'+round dB':>9} {'measured':>9} {'dev dB':>7} {'bound':>6} "
          f"{'vs MMSE':>7} {'sat':>4}")
    failures = 0
    worst = 0.0
    for report in sorted(errors):
        samples = np.concatenate(errors[report])
        count = sum(c for c, _, _ in expected[report])
        mmse = sum(m for _, m, _ in expected[report]) / count
        rounding = sum(r for _, _, r in expected[report]) / count
        measured = float(np.mean(samples))
        spread = float(np.std(samples)) / math.sqrt(samples.size)
        margin = 10.0 * math.log10(1.0 + SIGMAS * spread / measured)
        bound = LIMIT_DB + margin
        deviation = 10.0 * math.log10((mmse + rounding) / measured)
        against_mmse = 10.0 * math.log10(mmse / measured)
        failed = abs(deviation) > bound or saturated[report] or skipped.get(report, 0) * 10 > len(expected[report])
        failures += int(bool(failed))
        worst = max(worst, abs(deviation))
        print(f"{report:6} {samples.size:7} {-10 * math.log10(mmse):8.3f} {-10 * math.log10(mmse + rounding):9.3f} "
              f"{-10 * math.log10(measured):9.3f} {deviation:7.3f} {bound:6.3f} {against_mmse:7.3f} "
              f"{saturated[report]:4}{'  FAIL' if failed else ''}")
        if skipped.get(report):
            print(f"       {skipped[report]} erased PRBs left out")
    verdict = "PASS" if failures == 0 else "FAIL"
    print(f"Effective SINR {verdict}: {len(errors)} QPSK layers, worst deviation {worst:.3f} dB "
          f"(limit {LIMIT_DB} dB plus {SIGMAS:g} standard errors), {failures} outside")
    return failures == 0
