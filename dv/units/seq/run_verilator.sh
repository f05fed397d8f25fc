#!/usr/bin/env bash
# Build tb_smo_seq in Verilator for both builds and run it with the seeds and plusargs of every sequencer test
set -euo pipefail

build=build/seq/verilator
rm -rf "$build"
mkdir -p "$build"

# The model's largest file kept the C++ compiler busy for over 45 minutes at its default optimization, so
# the model is compiled without it. Each case still runs in a few seconds.
for precoder in 0 1; do
  verilator --binary --timing --assert --top-module tb_smo_seq "-GPRECODER=$precoder" -Mdir "$build/p$precoder" \
    -f dv/units/seq/seq.f -j 2 -Wno-fatal -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    > "$build/build_p$precoder.log" 2>&1 || { tail -n 40 "$build/build_p$precoder.log"; exit 1; }
done

# One line a test: name, build, seed, plusargs
python3 - > "$build/cases.txt" <<'PY'
import re
import shlex
for line in open("dv/units/seq/tests.list"):
    if line.startswith("#") or not line.strip():
        continue
    name, kind, rest = line.split(None, 2)
    fields = dict(re.findall(r'(\w+)=("[^"]*"|\S+)', rest))
    if kind != "sim" or fields.get("top") != "tb_smo_seq":
        continue
    precoder = "1" if "PRECODER=1" in fields.get("params", "") else "0"
    print(name, precoder, fields.get("seed", "1"), " ".join(shlex.split(fields.get("plusargs", ""))))
PY

count=0
while read -r name precoder seed plusargs; do
  echo "case $name precoder $precoder seed $seed"
  # shellcheck disable=SC2086
  "$build/p$precoder/Vtb_smo_seq" "+verilator+seed+$seed" $plusargs
  count=$((count + 1))
done < "$build/cases.txt"
if [[ $count -eq 0 ]]; then
  echo "TEST FAILED: no sequencer case found in dv/units/seq/tests.list"
  exit 1
fi
echo "$count cases run"
