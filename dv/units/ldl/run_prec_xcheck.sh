#!/usr/bin/env bash
# Build the cross-check of the two precoding models and run it with the given arguments
set -euo pipefail

build=build/ldl/prec_xcheck
mkdir -p "$build"
gcc -O1 -std=gnu11 -Idv/model -o "$build/xcheck" dv/units/ldl/ldl_prec_xcheck.c dv/units/ldl/ldl_model.c \
  dv/model/smo_arith.c dv/model/smo_mem.c -lm
"$build/xcheck" "$@"
