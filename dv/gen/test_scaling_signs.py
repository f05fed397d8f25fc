#!/usr/bin/env python3
"""Feeds the LLR sign check of scaling_signs.py right and wrong LLRs, and runs it on a copy of the model without the
cap on lambda, where it must fail."""

import argparse
import ctypes
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import case_image  # noqa: E402
import effective_sinr  # noqa: E402
import run_case  # noqa: E402
import scaling_signs  # noqa: E402

ROOT = case_image.ROOT
UNCAPPED_CASES = ["llr_signs_30to80db_scale256", "llr_signs_30to80db_scale65535",
                  "ssor_llr_signs_30to80db_scale256", "ssor_llr_signs_30to80db_scale65535"]
CAP_LINE = "return lambda > limit ? limit : lambda;"

failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message)
    if not condition:
        failures.append(message)


def synthetic():
    rng = np.random.default_rng(sum(b"scaling-signs-goldcrest"))
    x = rng.uniform(-40, 40, 50) + 1j * rng.uniform(-40, 40, 50)
    check(np.allclose(scaling_signs.reference_llrs(2, 10.0, x), np.stack([x.real, x.imag], axis=-1)),
          "QPSK: the reference LLRs are the I and Q parts of x")
    sign_bit = scaling_signs.reference_llrs(4, 10.0, np.array([4.0, 14.0, -25.0]))[:, 0]
    check(np.allclose(sign_bit, [4.0, 18.0, -40.0]), f"16-QAM sign bit x inside beta, 2x - beta beyond: {sign_bit}")

    for qm in (4, 6, 8):
        reference = scaling_signs.reference_llrs(qm, 6.0, x)
        llrs = np.clip(np.round(reference), -127, 127).astype(np.int64)
        confident, opposite = scaling_signs.compare(llrs, reference)
        check(confident > 0 and not opposite.any(), f"{1 << qm}-QAM: rounded reference LLRs pass ({confident} checked)")
        small = np.argwhere((np.abs(reference) < 1.0) & (np.abs(reference) > 0.0))
        flipped = llrs.copy()
        for index in small[:3]:
            flipped[tuple(index)] = -np.sign(reference[tuple(index)])
        check(not scaling_signs.compare(flipped, reference)[1].any(),
              f"{1 << qm}-QAM: opposite signs where the reference is below 1 pass ({min(3, len(small))} flipped)")
        large = np.argwhere(np.abs(reference) >= 1.0)[0]
        flipped = llrs.copy()
        flipped[tuple(large)] = -flipped[tuple(large)]
        check(int(np.sum(scaling_signs.compare(flipped, reference)[1])) == 1,
              f"{1 << qm}-QAM: one opposite sign where the reference is {reference[tuple(large)]:.2f} fails")
        zeroed = llrs.copy()
        zeroed[tuple(large)] = 0
        check(not scaling_signs.compare(zeroed, reference)[1].any(), f"{1 << qm}-QAM: an LLR of 0 is not opposite")


def uncapped_model(out_dir):
    """A copy of the model sources with the cap on lambda taken out, built as a library."""
    source = out_dir / "src"
    if source.exists():
        shutil.rmtree(source)
    shutil.copytree(ROOT / "dv" / "model", source, ignore=shutil.ignore_patterns("test", "*.sv", "*.rst"))
    arith = source / "smo_arith.c"
    text = arith.read_text()
    if text.count(CAP_LINE) != 1:
        return None
    arith.write_text(text.replace(CAP_LINE, "return (void)limit, lambda;"))
    library = out_dir / "libsmo_model_uncapped.so"
    sources = [str(source / name) for name in run_case.MODEL_SOURCES]
    subprocess.run(["gcc", "-std=c99", "-O2", "-ffp-contract=off", "-fPIC", "-shared", "-o", str(library), *sources,
                    "-lm"], check=True)
    return library


def old_rule(names):
    out_dir = ROOT / "build" / "gen" / "uncapped"
    out_dir.mkdir(parents=True, exist_ok=True)
    library = uncapped_model(out_dir)
    if library is None:
        check(False, f"the line {CAP_LINE!r} appears once in dv/model/smo_arith.c")
        return
    for name in names:
        case = case_image.load_case(name)
        image, _, _ = case_image.build(case, out_dir / name)
        lib = run_case.configure(ctypes.CDLL(str(library)))
        layout = case_image.Layout(case)
        ran, handle = run_case.run_model(lib, image, out_dir / name / f"{name}.sinr.txt")
        buffers = effective_sinr.llrs_from_model(lib, case, layout)
        print(f"{name} on the model without the cap:")
        passed = scaling_signs.check(lib, handle, case, layout, buffers, run_case.model_sinr(lib, handle, layout))
        lib.smo_model_retire(handle)
        check(ran and not passed, f"{name}: the check fails on the model without the cap on lambda")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=UNCAPPED_CASES, help="cases to run without the cap")
    args = parser.parse_args()
    synthetic()
    old_rule(args.cases)
    if failures:
        print(f"TEST FAILED: {len(failures)} check(s) failed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
