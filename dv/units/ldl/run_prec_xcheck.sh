#!/usr/bin/env bash
# Build the cross-check of the two precoding models and run it with the given arguments.
# Each argument set builds in a folder of its own: the runner starts these tests side by side, and a build
# into one shared path let one test overwrite the program that another was starting ("Text file busy").
set -euo pipefail

name=default
if [[ $# -gt 0 ]]; then
  name=$(printf '%s' "$*" | tr -c 'A-Za-z0-9' '_')
fi
build=build/ldl/prec_xcheck/$name
mkdir -p "$build"
gcc -O1 -std=gnu11 -Idv/model -o "$build/xcheck" dv/units/ldl/ldl_prec_xcheck.c dv/units/ldl/ldl_model.c \
  dv/model/smo_arith.c dv/model/smo_mem.c -lm
"$build/xcheck" "$@"
