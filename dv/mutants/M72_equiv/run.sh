#!/bin/sh
# Proves mutant row M72 unobservable, run from the repository root with an
# output folder and the work copy that holds the fault
set -e
out=$1
mutated=$2
here=dv/mutants/M72_equiv
mkdir -p "$out"
cp rtl/bhn_secded.v "$out/gold.v"
cp "$mutated/rtl/bhn_secded.v" "$out/mutant.v"
if cmp -s "$out/gold.v" "$out/mutant.v"; then
  echo "the work copy holds no fault" >&2
  exit 1
fi

# The shipped slot, the proof build's format 0 slot and the widest slot, each
# a combinational equivalence proof
for width in 64 73 120; do
  sed "s/@WIDTH@/$width/" $here/equiv.ys > "$out/equiv_$width.ys"
  (cd "$out" && yosys -q -l "equiv_$width.log" "equiv_$width.ys")
done
