#!/usr/bin/env bash
# Build tb_smo_prec in Verilator and run it with the seeds and modes of the simulator tests
set -euo pipefail

build=build/prec/verilator
rm -rf "$build"
mkdir -p "$build"
verilator --binary --timing --assert --top-module tb_smo_prec -Mdir "$build" -f dv/units/prec/prec.f -j 2 \
  -Wno-fatal > "$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; exit 1; }

run() {
  local seed=$1
  shift
  echo "seed $seed $*"
  "$build/Vtb_smo_prec" "+verilator+seed+$seed" "$@"
}

run 31 +jobs=30
run 32 +mode=full_rate +jobs=8 +max_runs=16
run 33 +mode=pages +jobs=2
run 34 +jobs=20 +stall=85 +gap=50 +srv_stall=80 +scale_stall=70
run 35 +jobs=20 +reset_at=5000
run 36 +jobs=2 +norms=10 +unequal=60
