#!/usr/bin/env bash
# Build tb_ldl in Verilator and run it on the seeds given as arguments
set -euo pipefail

build=build/ldl/verilator
rm -rf "$build"
mkdir -p "$build"
verilator --binary --timing --assert --top-module tb_ldl -Mdir "$build" -f dv/units/ldl/ldl.f -j 4

for seed in "$@"; do
  echo "seed $seed"
  "$build/Vtb_ldl" "+seed=$seed" "+verilator+seed+$seed"
done
