#!/usr/bin/env bash
# Build tb_smo_seq in Verilator for both builds and run it with the seeds and plusargs of every sequencer test
set -euo pipefail

build=build/seq/verilator
rm -rf "$build"
mkdir -p "$build"

# The model's largest file kept the C++ compiler busy for over 45 minutes at its default optimization, so
# the model is compiled without it. Each case still runs in a few seconds. The two builds take most of this
# test's time and are the longest step of make test, so they run side by side.
builds=()
for precoder in 0 1; do
  verilator --binary --timing --assert --top-module tb_smo_seq "-GPRECODER=$precoder" -Mdir "$build/p$precoder" \
    -f dv/units/seq/seq.f -j 2 -Wno-fatal -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    > "$build/build_p$precoder.log" 2>&1 &
  builds+=($!)
done
for precoder in 0 1; do
  wait "${builds[$precoder]}" || { tail -n 40 "$build/build_p$precoder.log"; exit 1; }
done

# One line a test: name, build, seed, known-fail or expected to pass, plusargs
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
    expect = "known-fail" if fields.get("expect") == "known-fail" else "pass"
    print(name, precoder, fields.get("seed", "1"), expect, " ".join(shlex.split(fields.get("plusargs", ""))))
PY

# A known-fail case runs into a log of its own, so that its listed failure does not fail this test, and
# only its outcome is printed here
count=0
while read -r name precoder seed expect plusargs; do
  echo "case $name precoder $precoder seed $seed"
  if [[ $expect == known-fail ]]; then
    # shellcheck disable=SC2086
    if "$build/p$precoder/Vtb_smo_seq" "+verilator+seed+$seed" $plusargs > "$build/$name.log" 2>&1 &&
      grep -qx "TEST PASSED" "$build/$name.log" &&
      ! grep -qE 'TEST FAILED|%Error|%Fatal|\bERROR\b|Error:|[Aa]ssertion' "$build/$name.log"; then
      echo "known-fail case $name passes now (log $build/$name.log)"
    else
      echo "known-fail case $name fails as listed in doc/known_issues.rst (log $build/$name.log)"
    fi
  else
    # shellcheck disable=SC2086
    "$build/p$precoder/Vtb_smo_seq" "+verilator+seed+$seed" $plusargs
  fi
  count=$((count + 1))
done < "$build/cases.txt"
if [[ $count -eq 0 ]]; then
  echo "TEST FAILED: no sequencer case found in dv/units/seq/tests.list"
  exit 1
fi
echo "$count cases run"
