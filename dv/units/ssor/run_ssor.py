#!/usr/bin/env python3
"""Generates the cases of one smo_ssor test under build/ and runs tb_ssor on them in the simulator."""
import argparse
import os
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name")
    parser.add_argument("--seed", type=int, default=1)
    args, generator_args = parser.parse_known_args()

    template = os.environ.get("SIM_CMD")
    if not template:
        print("TEST FAILED: SIM_CMD is not set (run the tests through make)")
        return 1
    cases = ROOT / "build" / "ssor" / args.name / "cases.txt"
    generate = [sys.executable, str(ROOT / "dv/units/ssor/gen_ssor_cases.py"), "--out", str(cases),
                "--seed-name", args.name] + generator_args
    if subprocess.run(generate, cwd=ROOT).returncode != 0:
        print("TEST FAILED: the case generator failed")
        return 1
    command = template.format(files="dv/units/ssor/ssor.f", top="tb_ssor", seed=args.seed, params="", defines="",
                              random_init="", plusargs=f"+seed={args.seed} +cases={shlex.quote(str(cases))}")
    return subprocess.run(["bash", "-c", command], cwd=ROOT).returncode


if __name__ == "__main__":
    sys.exit(main())
