#!/usr/bin/env bash
# Build tb_ldl in Verilator and run it on the seeds given as arguments (--precoder first for the precoder build).
# A seed written tp:N runs the transform-precoded cases on seed N.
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

for arg in "$@"; do
  seed=${arg#tp:}
  extra=()
  [[ "$arg" == tp:* ]] && extra=(+tp)
  echo "seed $seed ${extra[*]}"
  "$build/Vtb_ldl" "+seed=$seed" "+verilator+seed+$seed" "${extra[@]}"
done
