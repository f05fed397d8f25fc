#!/usr/bin/env bash
# Build tb_ldl in Verilator and run it on the seeds given as arguments (--precoder first for the precoder build)
set -euo pipefail

build=build/ldl/verilator
params=()
if [[ "${1:-}" == "--precoder" ]]; then
  shift
  build=build/ldl/verilator_precoder
  params=(-GPRECODER=1)
fi
rm -rf "$build"
mkdir -p "$build"
verilator --binary --timing --assert --top-module tb_ldl "${params[@]}" -Mdir "$build" -f dv/units/ldl/ldl.f -j 4

for seed in "$@"; do
  echo "seed $seed"
  "$build/Vtb_ldl" "+seed=$seed" "+verilator+seed+$seed"
done
