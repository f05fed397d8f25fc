#!/usr/bin/env python3
"""Generates a case, runs it on the reference model or on smo_top, and checks the SINR statistics."""

import argparse
import ctypes
import os
import struct
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import case_image  # noqa: E402
import effective_sinr  # noqa: E402
import scaling_signs  # noqa: E402
import weight_checks  # noqa: E402

ROOT = case_image.ROOT
MODEL_DIR = ROOT / "dv" / "model"
MODEL_SOURCES = ["smo_mem.c", "smo_arith.c", "smo_model.c", "smo_ssor_model.c"]
STATUS_NAMES = ["OK", "DESC_ERROR", "FETCH_ERROR", "READ_ERROR", "WRITE_ERROR", "UNSUPPORTED"]


def build_model(out_dir):
    library = out_dir / "libsmo_model.so"
    sources = [str(MODEL_DIR / name) for name in MODEL_SOURCES]
    flags = ["-std=c99", "-O2", "-ffp-contract=off", "-fPIC", "-shared"]
    subprocess.run(["gcc", *flags, "-o", str(library), *sources, "-lm"], check=True)
    return library


def load_model(out_dir):
    return configure(ctypes.CDLL(str(build_model(out_dir))))


def configure(lib):
    """Argument types of the model's functions in a loaded library."""
    lib.smo_mem_load.argtypes = [ctypes.c_char_p]
    lib.smo_model_job.argtypes = [ctypes.c_int64, ctypes.c_int, ctypes.c_int]
    int_ptr = ctypes.POINTER(ctypes.c_int)
    lib.smo_model_cpl.argtypes = [ctypes.c_int, int_ptr, int_ptr, int_ptr, int_ptr]
    lib.smo_model_stat.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, int_ptr, int_ptr]
    lib.smo_model_beta.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, int_ptr]
    lib.smo_model_expect.argtypes = [ctypes.c_int64, ctypes.POINTER(ctypes.c_ubyte)]
    lib.smo_model_weight.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int, int_ptr, int_ptr]
    lib.smo_model_scale.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.POINTER(ctypes.c_float),
                                    ctypes.POINTER(ctypes.c_float)]
    lib.smo_model_x.argtypes = [ctypes.c_int] * 5 + [ctypes.POINTER(ctypes.c_double)] * 2
    return lib


def run_model(lib, image, dump):
    """Runs the job of the image on the reference model and writes its statistics like the testbench.

    Returns whether the job completed OK and its handle, which the caller retires."""
    lib.smo_mem_clear()
    loaded = lib.smo_mem_load(str(image).encode())
    if loaded < 0:
        print(f"model: image {image} did not load")
        return False, -1
    handle = lib.smo_model_job(case_image.DESC_BASE, 0, 0)
    fields = [ctypes.c_int() for _ in range(4)]
    lib.smo_model_cpl(handle, *[ctypes.byref(f) for f in fields])
    status, detail, llr_bytes, report_count = (f.value for f in fields)
    name = STATUS_NAMES[status] if 0 <= status < len(STATUS_NAMES) else str(status)
    print(f"model: {loaded} bytes loaded, status {name} detail {detail}, {llr_bytes} LLR bytes, "
          f"{report_count} report records")

    bits, erased = ctypes.c_int(), ctypes.c_int()
    count = 0
    with open(dump, "w") as f:
        f.write("# job desc_index seq_prb prb layer report_idx erased sinr_hex sinr (reference model)\n")
        seq = 0
        while lib.smo_model_stat(handle, seq, 0, ctypes.byref(bits), ctypes.byref(erased)):
            layer = 0
            while lib.smo_model_stat(handle, seq, layer, ctypes.byref(bits), ctypes.byref(erased)):
                word = bits.value & 0xFFFFFFFF
                value = struct.unpack("<f", struct.pack("<I", word))[0]
                f.write(f"0 0000 {seq} - {layer} - {erased.value} {word:08x} {value:g}\n")
                count += 1
                layer += 1
            seq += 1
    print(f"model: {count} statistics")
    return status == 0, handle


def model_sinr(lib, handle, layout):
    """The model's SINR statistic of every (seq, lane), the same bits the testbench compares with the block's."""
    bits, erased = ctypes.c_int(), ctypes.c_int()
    values = {}
    for seq, (g, _) in enumerate(layout.work_order()):
        for lane in range(len(layout.lanes(layout.groups[g]))):
            lib.smo_model_stat(handle, seq, lane, ctypes.byref(bits), ctypes.byref(erased))
            values[(seq, lane)] = struct.unpack("<f", struct.pack("<I", bits.value & 0xFFFFFFFF))[0]
    return values


def run_top(image, dump, seed, watchdog, llr_dump=None, build="uplink"):
    """Runs the case test of the top-level testbench through the runner's simulator command."""
    template = os.environ.get("SIM_CMD")
    if not template:
        print("top: SIM_CMD is not set (run the test through make)")
        return False
    files, params = "dv/tb/tb.f", ""
    if build == "precoder":
        param_template = os.environ.get("SIM_PARAM")
        if not param_template:
            print("top: SIM_PARAM is not set (run the test through make)")
            return False
        files, params = "dv/tb/tb_precoder.f", param_template.format(name="PRECODER", value=1)
    plusargs = f"+test=case +case={image} +sinr_dump={dump}"
    if watchdog:
        plusargs += f" +watchdog={watchdog}"
    if llr_dump:
        plusargs += f" +llr_dump={llr_dump}"
    command = template.format(files=files, top="tb_top", seed=seed, plusargs=plusargs, params=params,
                              defines="", random_init="", workdir=str(dump.parent), name=image.stem)
    print(f"top: {command}", flush=True)
    result = subprocess.run(["bash", "-c", command], cwd=ROOT)
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case name in dv/tests/cases")
    parser.add_argument("--target", choices=["model", "top"], required=True)
    parser.add_argument("--watchdog", type=int, default=0, help="cycle watchdog of the testbench")
    parser.add_argument("--build", choices=["uplink", "precoder"], default="uplink", help="build of smo_top")
    args = parser.parse_args()

    case = case_image.load_case(args.case)
    target_dir = args.target if args.build == "uplink" else f"{args.target}_{args.build}"
    out_dir = ROOT / "build" / "gen" / target_dir / case["name"]
    image, reference, clipped = case_image.build(case, out_dir)
    print(f"case {case['name']}: {case['title']}; seed {case['seed']['name']}, {clipped} IQ values clipped",
          flush=True)

    dump = out_dir / f"{case['name']}.sinr.txt"
    llr_dump = out_dir / f"{case['name']}.llr.txt"
    effective = case.get("effective_sinr", False)
    signs = case.get("sign_check", False)
    weights = case.get("weight_sinr", False)
    scaling = case.get("scaling_signs", False)
    limit_db = case.get("sinr_limit_db", 0.25)
    for stale in (dump, llr_dump):
        if stale.exists():
            stale.unlink()
    lib = load_model(out_dir)
    if args.target == "model":
        ran, handle = run_model(lib, image, dump)
    else:
        ran = run_top(image, dump, case["seed"]["value"], args.watchdog,
                      llr_dump if effective or signs or scaling else None, args.build)

    if not dump.exists():
        print(f"TEST FAILED: no SINR dump from the {args.target} run")
        return 1
    checked = subprocess.run([sys.executable, str(Path(__file__).with_name("sinr_check.py")), "--ref",
                              str(reference), "--dump", str(dump), "--limit-db", str(limit_db), "--erasure",
                              "ssor" if case.get("ssor") else "ldl"]).returncode == 0

    # Effective SINR from the LLRs, with beta and erasures from the model
    effective_ok = True
    if effective and ran:
        layout = case_image.Layout(case)
        if args.target == "model":
            buffers = effective_sinr.llrs_from_model(lib, case, layout)
        elif llr_dump.exists():
            _, handle = run_model(lib, image, out_dir / f"{case['name']}.model.sinr.txt")
            buffers = effective_sinr.llrs_from_dump(llr_dump, case, layout)
        else:
            print("TEST FAILED: no LLR dump from the top run")
            return 1
        beta, erased = effective_sinr.model_layer_values(lib, handle, layout)
        sent = np.load(out_dir / f"{case['name']}.sent.npy")
        effective_ok = effective_sinr.check(case, layout, sent, effective_sinr.read_reference(reference), beta,
                                            erased, buffers)

    # Weight SINR and confident LLR signs, with weights, beta and erasures from the model
    weights_ok = True
    signs_ok = True
    if (weights or signs) and ran:
        layout = case_image.Layout(case)
        if args.target == "top":
            _, handle = run_model(lib, image, out_dir / f"{case['name']}.model.sinr.txt")
        _, erased = effective_sinr.model_layer_values(lib, handle, layout)
        if weights:
            weights_ok = weight_checks.check_weight_sinr(lib, handle, case, layout, out_dir,
                                                         effective_sinr.read_reference(reference), erased, limit_db,
                                                         model_sinr(lib, handle, layout))
        if signs:
            if args.target == "model":
                buffers = effective_sinr.llrs_from_model(lib, case, layout)
            elif llr_dump.exists():
                buffers = effective_sinr.llrs_from_dump(llr_dump, case, layout)
            else:
                print("TEST FAILED: no LLR dump from the top run")
                return 1
            bits = np.load(out_dir / f"{case['name']}.bits.npy")
            signs_ok = weight_checks.check_confident_signs(case, layout, bits, buffers, erased)

    # LLR signs against max-log LLRs of the model's unrounded x and beta
    scaling_ok = True
    if scaling and ran:
        layout = case_image.Layout(case)
        if args.target == "top":
            _, handle = run_model(lib, image, out_dir / f"{case['name']}.model.sinr.txt")
            if not llr_dump.exists():
                print("TEST FAILED: no LLR dump from the top run")
                return 1
            buffers = effective_sinr.llrs_from_dump(llr_dump, case, layout)
        else:
            buffers = effective_sinr.llrs_from_model(lib, case, layout)
        scaling_ok = scaling_signs.check(lib, handle, case, layout, buffers, model_sinr(lib, handle, layout))

    if not ran:
        print(f"TEST FAILED: the {args.target} run did not complete the job as expected")
        return 1
    if not checked:
        print("TEST FAILED: SINR statistics outside the reference")
        return 1
    if not effective_ok:
        print("TEST FAILED: effective SINR of the LLRs outside the reference")
        return 1
    if not weights_ok:
        print("TEST FAILED: SINR of the weights outside the reference")
        return 1
    if not signs_ok:
        print("TEST FAILED: LLRs at full confidence with the wrong sign")
        return 1
    if not scaling_ok:
        print("TEST FAILED: LLRs with the sign opposite to the double-precision max-log LLR")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
