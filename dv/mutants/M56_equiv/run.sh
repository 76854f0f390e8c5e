#!/bin/sh
# Proves mutant row M56 unobservable, run from the repository root
set -e
out=${1:-build/M56_equiv}
here=dv/mutants/M56_equiv
mkdir -p "$out"
python3 - "$out" <<'PY'
import sys
row = [r.split("\t") for r in open("dv/mutants/mutants.tsv") if r.startswith("M56\t")][0]
text = open("rtl/bhn_tx_abort.v").read()
assert text.count(row[6] + "\n") == 1, "M56 line not found exactly once"
open(sys.argv[1] + "/gold.v", "w").write(text)
open(sys.argv[1] + "/mutant.v", "w").write(text.replace(row[6] + "\n", row[7] + "\n"))
PY
cp rtl/bhn_tracker_arb.v rtl/include/bhn_defs.vh "$out/"

# The large and small core counts, each a sequential equivalence proof
for cores in 64 16; do
  sed "s/@CORES@/$cores/" $here/equiv.ys > "$out/equiv_$cores.ys"
  (cd "$out" && yosys -q -l "equiv_$cores.log" "equiv_$cores.ys")
done
