#!/bin/sh
# Proves mutant row M42 unobservable, run from the repository root with an
# output folder and the work copy that holds the fault
set -e
out=$1
mutated=$2
mkdir -p "$out"
cp rtl/bhn_scrubber.v "$out/gold.v"
cp "$mutated/rtl/bhn_scrubber.v" "$out/mutant.v"
if cmp -s "$out/gold.v" "$out/mutant.v"; then
  echo "the work copy holds no fault" >&2
  exit 1
fi
cp dv/mutants/M42_sby/miter.sv dv/mutants/M42_sby/M42.sby "$out/"
cd "$out" && sby -f M42.sby
