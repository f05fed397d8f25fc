#!/usr/bin/env bash
# Build tb_ssor in Verilator and run it on the random cases of the seed names given as arguments. A name written
# tp:NAME draws cases with transform-precoded rows.
set -euo pipefail

build=build/ssor/verilator
rm -rf "$build"
mkdir -p "$build"
verilator --binary --timing --assert --top-module tb_ssor -Mdir "$build" -f dv/units/ssor/ssor.f -j 4 \
  -Wno-fatal > "$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; exit 1; }

seed=1
for arg in "$@"; do
  name=${arg#tp:}
  extra=()
  [[ "$arg" == tp:* ]] && extra=(--tp)
  cases="build/ssor/$name/cases.txt"
  python3 dv/units/ssor/gen_ssor_cases.py --out "$cases" --seed-name "$name" --prbs 24 --reset "${extra[@]}"
  echo "cases $name"
  "$build/Vtb_ssor" "+seed=$seed" "+cases=$cases" "+verilator+seed+$seed"
  seed=$((seed + 1))
done
