#!/usr/bin/env python3
"""SSOR mode on the unit-directions channel with one exponent for P or one per row of P, by squaring count."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ssor_fixed  # noqa: E402
import test_ssor_fixed  # noqa: E402

LAYERS = 8


def unit_directions(squarings, p_rows):
    """Reached and MMSE SINR in dB of the three layers of doc/ssor.rst's rank-deficient example."""
    h = np.array([[0.0, 1.0, 0.954], [1.0, 0.0, 0.3]]) * np.sqrt(2.0 ** 15)
    a = h.conj().T @ h + np.eye(3)
    gram = np.zeros((LAYERS, LAYERS), complex)
    gram[:3, :3] = a - np.eye(3)
    out = ssor_fixed.ssor_batch(np.round(gram.real)[None].astype(np.int64), np.round(gram.imag)[None].astype(np.int64),
                                [0], [3], np.full((1, LAYERS), 8), 128, 2, 256, np.zeros((1, LAYERS), np.int64),
                                squarings=squarings, p_rows=p_rows)
    out = {key: value[0] for key, value in out.items()}
    reached = test_ssor_fixed.filter_sinr(test_ssor_fixed.m_matrix(out, 3), gram[:3, :3])
    mmse = 1 / np.real(np.diag(np.linalg.inv(a))) - 1
    return test_ssor_fixed.db(reached), test_ssor_fixed.db(mmse), out["erased"][:3]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--squarings", default="6,7,8,10,12")
    args = parser.parse_args()
    print("# P exponent, squarings, SINR reached by layers 0 to 2 in dB (MMSE in the first line)")
    _, mmse, _ = unit_directions(ssor_fixed.SQUARINGS, False)
    print("mmse", " ".join(f"{v:7.2f}" for v in mmse))
    for p_rows in (False, True):
        for squarings in (int(v) for v in args.squarings.split(",")):
            reached, _, erased = unit_directions(squarings, p_rows)
            label = "rows " if p_rows else "whole"
            print(f"{label} {squarings:2d}", " ".join(f"{v:7.2f}" for v in reached),
                  " erased", erased.astype(int).tolist())


if __name__ == "__main__":
    main()
