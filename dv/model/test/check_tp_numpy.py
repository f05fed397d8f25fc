"""Phase 2 of the C model against the NumPy model of dv/gen/tp_model.py, bit for bit on random inputs."""

import argparse
import ctypes
import os
import sys
from pathlib import Path

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))
from check_tp_model import SCRATCH_ADDR, Scalars, TpJob, TpModel, float_bits, read_record, send_tp_job  # noqa: E402
from smo_job import build_library  # noqa: E402

import noise_floor  # noqa: E402
import tp_model  # noqa: E402

QMS = (1, 2, 4, 6, 8)


def c_scalars(model, mode, a, g, v, erased, qm, llr_scale):
    prbs = len(erased)
    out = Scalars()
    erased_c = (ctypes.c_int * prbs)(*[int(e) for e in erased])
    if mode == "exact":
        model.lib.smo_tp_scalars_exact(prbs, (ctypes.c_float * prbs)(*a), erased_c, qm, llr_scale, ctypes.byref(out))
    else:
        model.lib.smo_tp_scalars_ssor(prbs, (ctypes.c_float * prbs)(*g), (ctypes.c_float * prbs)(*v), erased_c, qm,
                                      llr_scale, ctypes.byref(out))
    return float_bits(out.sinr), float_bits(out.mubar), float_bits(out.lam), out.beta, out.x0, out.el


def numpy_scalars(mode, a, g, v, erased, qm, llr_scale):
    if mode == "exact":
        s = tp_model.exact_scalars(np.float32(a), erased, qm, llr_scale)
    else:
        s = tp_model.ssor_scalars(np.float32(g), np.float32(v), erased, qm, llr_scale)
    return (float_bits(s.sinr), float_bits(s.mubar), float_bits(s.lam), int(s.beta), int(s.x0), int(s.el))


def check_scalars(model, rng, count, log):
    model.lib.smo_tp_scalars_ssor.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p,
                                              ctypes.c_int, ctypes.c_uint16, ctypes.POINTER(Scalars)]
    failures = 0
    for trial in range(count):
        prbs = int(rng.choice([n for n, _, _ in model.sizes()]))
        qm = int(rng.choice(QMS))
        llr_scale = int(rng.choice([1, 256, 4096, 65535, int(rng.integers(1, 65536))]))
        erased = rng.random(prbs) < rng.choice([0.0, 0.1, 0.5, 1.0])
        a = np.float32(10.0 ** rng.uniform(-4.0, 0.0, prbs))
        g = np.float32(rng.uniform(0.3, 1.05, prbs))
        v = np.float32(10.0 ** rng.uniform(-4.0, -0.5, prbs))
        for mode in ("exact", "ssor"):
            got = c_scalars(model, mode, a, g, v, erased, qm, llr_scale)
            want = numpy_scalars(mode, a, g, v, erased, qm, llr_scale)
            if got != want:
                failures += 1
                if failures <= 5:
                    log("scalars %s, %d PRBs, qm %d, llr_scale %d: C %s, NumPy %s" %
                        (mode, prbs, qm, llr_scale, got, want))
    log("scalars: %d draws in both modes, %d differences" % (count, failures))
    return failures == 0


def check_start(model, log):
    """x0 and eL for lambdas whose lam_m lies just below a power of two, where x0 is held at 19897."""
    failures = capped = compared = 0
    for n, _, _ in model.sizes():
        centre = np.float32(np.float32(2.0) / tp_model.rsqrt(tp_model.to_f32(tp_model.SUBCARRIERS * n)))
        for power in (-3, 0, 4, 9, 14):
            bits = np.float32(np.ldexp(centre, power)).view(np.uint32)
            for offset in range(-48, 49):
                lam = np.uint32(int(bits) + offset).view(np.float32)
                _, lam_c, x0, el = tp_model.twiddle_scale(lam, n)
                got = model.start(float(lam), 12 * n)
                compared += 1
                if np.floor(np.ldexp(np.float64(lam_c), el) + 0.5) > tp_model.UNIT_START:
                    capped += 1
                if got != (x0, el):
                    failures += 1
                    if failures <= 5:
                        log("start of %d PRBs, lambda %r: C %s, NumPy %s" % (n, float(lam), got, (x0, el)))
    log("start: %d lambdas near the cap of x0, %d of them capped, %d differences" % (compared, capped, failures))
    return failures == 0 and capped > 0


def check_twiddles(model, rng, log):
    failures = 0
    for n, _, _ in model.sizes():
        m = 12 * n
        for start in (tp_model.UNIT_START, int(rng.integers(9949, tp_model.UNIT_START + 1))):
            phases = np.arange(m)
            want_re, want_im = tp_model.twiddle(phases, m, start)
            got = np.array([model.twiddle(m, start, int(j)) for j in phases])
            bad = int(np.sum((got[:, 0] != want_re) | (got[:, 1] != want_im)))
            if bad:
                failures += bad
                log("twiddles M %d start %d: %d differ" % (m, start, bad))
    log("twiddles: every phase of all 53 sizes, %d differences" % failures)
    return failures == 0


def check_idft(model, rng, symbols, log):
    failures = 0
    compared = 0
    for n, _, _ in model.sizes():
        m = 12 * n
        for trial in range(symbols):
            std = float(rng.choice([30.0, 1000.0, 6000.0, 20000.0]))
            words = np.clip(np.round(rng.standard_normal((m, 2)) * std), -32767, 32767).astype(np.int64)
            if trial == 0:
                words[:] = 0
                words[int(rng.integers(0, m))] = (int(rng.integers(-32767, 32768)), int(rng.integers(-32767, 32768)))
            lam = np.float32(10.0 ** rng.uniform(-1.0, 5.0))
            _, _, x0, el = tp_model.twiddle_scale(lam, n)
            ok, x, _ = model.idft(n, x0, el, words.reshape(-1))
            result = tp_model.idft(words[:, 0][None, :], words[:, 1][None, :], n, x0, el)
            want = np.stack([np.asarray(result.x_re)[0], np.asarray(result.x_im)[0]], axis=1).reshape(-1)
            compared += m
            bad = int(np.sum(x != want)) if ok else m
            if bad:
                failures += bad
                if failures <= 20:
                    log("IDFT of %d PRBs, std %.0f, lambda %.4g: %d parts differ" % (n, std, lam, bad))
    log("IDFT: %d samples of all 53 sizes, %d differences" % (compared, failures))
    return failures == 0 and compared > 0


def check_demap(model, rng, log):
    lib = model.lib
    lib.smo_tp_demap.argtypes = [ctypes.c_int, ctypes.c_uint32, ctypes.c_int, ctypes.c_int32, ctypes.c_int32,
                                 ctypes.POINTER(ctypes.c_int8), ctypes.POINTER(ctypes.c_int)]
    failures = 0
    for qm in QMS:
        for trial in range(20):
            beta = int(rng.choice([0, 1, 7, 300, 4000, int(rng.integers(1, 1 << 18))]))
            span = max(200, 20 * beta)
            x = np.clip(rng.integers(-span, span + 1, (1, 96, 2)), -131071, 131071)
            llrs, samples = tp_model.demap(x[..., 0], x[..., 1], beta, qm)
            llrs = np.asarray(llrs).reshape(96, -1)
            for n in range(96):
                out = (ctypes.c_int8 * 8)()
                sample = ctypes.c_int()
                count = lib.smo_tp_demap(qm, beta, n, int(x[0, n, 0]), int(x[0, n, 1]), out, ctypes.byref(sample))
                want_sample = -1 if samples is None else int(np.asarray(samples).reshape(-1)[n])
                if list(out[:count]) != [int(v) for v in llrs[n]] or sample.value != want_sample:
                    failures += 1
                    if failures <= 5:
                        log("demap qm %d beta %d n %d x %s: C %s/%d, NumPy %s/%d" %
                            (qm, beta, n, list(x[0, n]), list(out[:count]), sample.value, list(llrs[n]),
                             want_sample))
    log("demap: %d differences" % failures)
    return failures == 0


def expected_bytes(model, addr, length):
    values = np.zeros(length, np.uint8)
    present = np.zeros(length, bool)
    value = ctypes.c_ubyte()
    for i in range(length):
        present[i] = bool(model.lib.smo_model_expect(addr + i, ctypes.byref(value)))
        values[i] = value.value
    return values, present


def check_jobs(model, ldl_lib, rng, log):
    """Whole TP jobs: phase 1 of the NumPy model on the same channel and IQ, then its phase 2, against the C job's
    LLRs, scratch bytes and record."""
    failures = 0
    model.release(1, 1)
    cases = [("ssor", 8, 20, 17.0), ("ssor", 1, 6, 3.0), ("ssor", 4, 9, 12.0), ("exact", 2, 10, 6.0),
             ("exact", 6, 27, 15.0), ("exact", 8, 3, 20.0)]
    for mode, qm, prbs, snr in cases:
        if mode == "ssor":
            half = prbs // 2
            groups = [(5, half, [1, 0]), (5 + half, prbs - half, [1])]
            job = TpJob([(2, [4, 6]), (1, [qm])], groups, [0, 1], symbol_mask=0x2491, mode=4 | (2 << 4), omega=128,
                        llr_scale=4096)
        else:
            groups = [(5, prbs, [1]), (5 + prbs, 2, [0])]
            job = TpJob([(2, [4, 6]), (1, [qm])], groups, [0, 1], symbol_mask=0x2491, llr_scale=4096)
        job.write_tables(model)
        _, channels, variance, tp_prbs = send_tp_job(model, rng, job, 1, 3000.0, snr)
        handle = model.job()
        status = model.cpl(handle)[0]

        words_re, words_im, gains, noises, erased, a = [], [], [], [], [], []
        for prb in tp_prbs:
            h, members, iq = channels[prb]
            lane = sum(job.ues[u][0] for u in members[:members.index(1)])
            if mode == "ssor":
                qms = [q for u in members for q in job.ues[u][1]]
                out = tp_model.phase1_ssor_prb(h, variance, iq, qms, lane, 128, 2, 4096)
                gains.append(out.gain)
                noises.append(out.noise)
            else:
                out = tp_model.phase1_exact_single_layer(ldl_lib, h, variance, iq)
                a.append(out[2])
            words_re.append(out[0])
            words_im.append(out[1])
            erased.append(bool(out[-1]))
        words_re = np.concatenate(words_re, axis=1)
        words_im = np.concatenate(words_im, axis=1)
        if mode == "ssor":
            scalars = tp_model.ssor_scalars(gains, noises, erased, qm, 4096)
        else:
            scalars = tp_model.exact_scalars(a, erased, qm, 4096)
        result = tp_model.phase2(words_re, words_im, scalars, erased, prbs)
        area, written = tp_model.scratch_area(words_re, words_im, result.idft, prbs)

        name = "%s qm %d, %d PRBs" % (mode, qm, prbs)
        llr, _ = expected_bytes(model, job.llr_base(1), result.llrs.size)
        got_area, got_written = expected_bytes(model, SCRATCH_ADDR, area.size)
        record = read_record(model, 2)
        want_record = (float(result.report.sinr), float(result.report.mse), result.report.re_count,
                       result.report.prb_count)
        problems = []
        if status != 0:
            problems.append("status %d" % status)
        if not np.array_equal(llr, result.llrs.astype(np.int8).view(np.uint8)):
            problems.append("%d LLR bytes differ" % int(np.sum(llr != result.llrs.astype(np.int8).view(np.uint8))))
        if not np.array_equal(got_written, written) or not np.array_equal(got_area[written], area[written]):
            problems.append("scratch differs in %d places and %d bytes" %
                            (int(np.sum(got_written != written)), int(np.sum(got_area[written] != area[written]))))
        if record != want_record:
            problems.append("record %s, NumPy %s" % (record, want_record))
        log("%s: %d LLR bytes, %d scratch bytes, %s" % (name, llr.size, int(np.sum(written)),
                                                          "; ".join(problems) or "identical"))
        failures += bool(problems)
        model.retire(handle)
    model.release(1, 0)
    return failures == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(os.getcwd(), "build", "model_tp_numpy"))
    parser.add_argument("--seed", type=int, default=20261222)
    parser.add_argument("--symbols", type=int, default=6, help="random symbols per size")
    parser.add_argument("--scalars", type=int, default=400, help="random draws of the UE scalars")
    args = parser.parse_args()

    model = TpModel(build_library(args.build))
    ldl_lib = noise_floor.load_model(Path(args.build) / "ldl")
    rng = np.random.default_rng(args.seed)
    results = {
        "twiddles": check_twiddles(model, rng, print),
        "scalars": check_scalars(model, rng, args.scalars, print),
        "start": check_start(model, print),
        "idft": check_idft(model, rng, args.symbols, print),
        "demap": check_demap(model, rng, print),
        "jobs": check_jobs(model, ldl_lib, rng, print),
    }
    if model.lib.smo_range_error_count():
        print("model reported %d range errors" % model.lib.smo_range_error_count())
        results["range_errors"] = False
    failed = [name for name, ok in results.items() if not ok]
    if failed:
        print("TEST FAILED: %s" % ", ".join(failed))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
