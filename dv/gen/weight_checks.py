"""Checks on the weights and LLRs of a case that need the channel or the transmitted bits."""

import ctypes
import math

import numpy as np

import case_image
import effective_sinr

LLR_MAX = 127
SUBCARRIERS = case_image.SUBCARRIERS


def model_weights(lib, handle, seq, lane):
    """Row of the 16-bit column weights Wc of one layer of one PRB, as the model computed it."""
    re, im = ctypes.c_int(), ctypes.c_int()
    row = np.zeros(case_image.PORTS, dtype=complex)
    for port in range(case_image.PORTS):
        if not lib.smo_model_weight(handle, seq, lane, port, ctypes.byref(re), ctypes.byref(im)):
            raise RuntimeError(f"the model has no weight for PRB #{seq} lane {lane} port {port}")
        row[port] = re.value + 1j * im.value
    return row


def weight_sinr(row, channel, variance, lane):
    """SINR after equalization of one layer with the weights as the block applies them (sum over p of w_p y_p)."""
    response = row @ channel
    signal = abs(response[lane]) ** 2
    interference = float(np.sum(np.abs(response) ** 2) - signal)
    noise = float(np.sum(np.abs(row) ** 2 * variance))
    if interference + noise <= 0.0:
        return math.inf
    return signal / (interference + noise)


def check_weight_sinr(lib, handle, case, layout, out_dir, reference, erased, limit_db, reported=None):
    """Weight SINR of every non-erased layer and PRB within limit_db of the double-precision MMSE SINR.

    With the reported SINR statistics, also no report more than limit_db above what the weights deliver."""
    name = case["name"]
    channels = np.load(out_dir / f"{name}.chan.npy")
    table = np.load(out_dir / f"{name}.noise.npy")
    port_mask = int(case.get("port_mask", "ffffffff"), 16)
    enabled = np.array([(port_mask >> p) & 1 for p in range(case_image.PORTS)], dtype=bool)
    variance = np.where(enabled, np.maximum(table, 1), 0).astype(float)
    worst = 0.0
    worst_over = -math.inf
    failures = []
    rows = {}
    for seq, (g, _) in enumerate(layout.work_order()):
        lanes = layout.lanes(layout.groups[g])
        for lane, (_, _, report, _) in enumerate(lanes):
            if erased[(seq, lane)]:
                continue
            row = model_weights(lib, handle, seq, lane)
            value = weight_sinr(row, channels[seq][:, :len(lanes)], variance, lane)
            deviation = 10.0 * math.log10(value / reference[(seq, lane)]) if value > 0 else -math.inf
            rows.setdefault(report, []).append(deviation)
            worst = max(worst, abs(deviation))
            if abs(deviation) > limit_db:
                failures.append(f"PRB #{seq} lane {lane}: weight SINR {10 * math.log10(max(value, 1e-30)):.2f} dB "
                                f"against MMSE {10 * math.log10(reference[(seq, lane)]):.2f} dB")
            if reported is not None:
                over = 10.0 * math.log10(reported[(seq, lane)] / value) if value > 0 else math.inf
                worst_over = max(worst_over, over)
                if over > limit_db:
                    said = 10 * math.log10(reported[(seq, lane)])
                    failures.append(f"PRB #{seq} lane {lane}: reported {said:.2f} dB, {over:.2f} dB above the "
                                    f"weight SINR")
    print(f"{'report':>6} {'PRBs':>5} {'worst dB':>8} {'mean dB':>8}   (weight SINR against double-precision MMSE)")
    for report in sorted(rows):
        values = rows[report]
        print(f"{report:6} {len(values):5} {min(values):8.3f} {sum(values) / len(values):8.3f}")
    for failure in failures[:20]:
        print(f"  mismatch: {failure}")
    if not rows:
        failures.append("no layer left to check")
    if reported is not None and rows:
        print(f"reported SINR at most {worst_over:.3f} dB above the weight SINR (limit {limit_db} dB)")
    verdict = "PASS" if not failures else "FAIL"
    print(f"Weight SINR {verdict}: {sum(len(v) for v in rows.values())} layers and PRBs within {worst:.3f} dB "
          f"(limit {limit_db} dB), {len(failures)} outside")
    return not failures


def check_confident_signs(case, layout, bits, buffers, erased):
    """No LLR at full scale (|LLR| = 127) whose sign disagrees with the transmitted bit (positive means bit 0)."""
    symbols = len(case["data_symbols"])
    position = effective_sinr.ue_prb_index(layout)
    wrong = 0
    confident = 0
    checked = 0
    first = []
    for seq, (g, _) in enumerate(layout.work_order()):
        for lane, (u, v, report, offset) in enumerate(layout.lanes(layout.groups[g])):
            qm = layout.ues[u][v]
            stride = sum(layout.ues[u])
            n_u = SUBCARRIERS * layout.prb_total[u]
            start = SUBCARRIERS * position[(seq, u)]
            rows = (np.arange(symbols)[:, None] * n_u + start + np.arange(SUBCARRIERS)[None, :]) * stride + offset
            llr = buffers[u][rows[:, :, None] + np.arange(qm)[None, None, :]].astype(np.int64)
            sent = bits[seq, :, lane, :, :qm]
            full = np.abs(llr) >= LLR_MAX
            disagree = full & ((llr > 0) != (sent == 0))
            checked += llr.size
            confident += int(np.sum(full))
            count = int(np.sum(disagree))
            if count and len(first) < 10:
                where = ", ".join(f"symbol {s} subcarrier {k}" for s, k, _ in np.argwhere(disagree)[:4])
                first.append(f"PRB #{seq} lane {lane} (report {report}, erased {erased[(seq, lane)]}): "
                             f"{count} LLRs at +-127 with the wrong sign ({where})")
            wrong += count
    for line in first:
        print(f"  mismatch: {line}")
    verdict = "PASS" if wrong == 0 and checked else "FAIL"
    print(f"Confident LLR signs {verdict}: {checked} LLRs, {confident} at +-127, {wrong} of them with the sign "
          f"against the transmitted bit")
    return verdict == "PASS"
