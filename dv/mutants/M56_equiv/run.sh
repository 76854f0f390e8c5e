#!/bin/sh
# Proves mutant row M56 unobservable, run from the repository root with an
# output folder and the work copy that holds the fault
set -e
out=$1
mutated=$2
here=dv/mutants/M56_equiv
mkdir -p "$out"
cp rtl/bhn_tx_abort.v "$out/gold.v"
cp "$mutated/rtl/bhn_tx_abort.v" "$out/mutant.v"
if cmp -s "$out/gold.v" "$out/mutant.v"; then
  echo "the work copy holds no fault" >&2
  exit 1
fi
cp rtl/bhn_tracker_arb.v rtl/include/bhn_defs.vh "$out/"

# The large and small core counts, each a sequential equivalence proof
for cores in 64 16; do
  sed "s/@CORES@/$cores/" $here/equiv.ys > "$out/equiv_$cores.ys"
  (cd "$out" && yosys -q -l "equiv_$cores.log" "equiv_$cores.ys")
done
