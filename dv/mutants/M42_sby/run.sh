#!/bin/sh
# Proves mutant row M42 unobservable, run from the repository root
set -e
out=${1:-build/M42_sby}
mkdir -p "$out"
cp rtl/bhn_scrubber.v "$out/gold.v"
python3 - "$out" <<'PY'
import sys
row = [r.split("\t") for r in open("dv/mutants/mutants.tsv") if r.startswith("M42\t")][0]
text = open("rtl/bhn_scrubber.v").read()
assert text.count(row[6] + "\n") == 1, "M42 line not found exactly once"
open(sys.argv[1] + "/mutant.v", "w").write(text.replace(row[6] + "\n", row[7] + "\n"))
PY
cp dv/mutants/M42_sby/miter.sv dv/mutants/M42_sby/M42.sby "$out/"
cd "$out" && sby -f M42.sby
