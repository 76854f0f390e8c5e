#!/usr/bin/env python3
# ============================================================================
# gatesim_unknown.py : registers left unknown by the reset, by unit
# ============================================================================
"""Group the register bits that the reset testbench printed as unknown.

A register is the instance name without the cell suffix of synthesis and
without its last bit index. The list and the totals of each top-level unit
are written to a file, and the totals are printed.
"""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

UNKNOWN = re.compile(r"^GATESIM unknown (\S+)\s*$")
CHECKED = re.compile(r"^GATESIM registers checked (\d+)\s*$")


def register_of(instance):
    name = re.sub(r"\$_\w+_$", "", instance)
    return re.sub(r"\[\d+\]$", "", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--log", required=True, help="log of the reset testbench")
    parser.add_argument("--out", required=True, help="list by unit")
    args = parser.parse_args()

    bits = defaultdict(int)
    checked = None
    for line in Path(args.log).read_text(errors="replace").splitlines():
        match = UNKNOWN.match(line)
        if match:
            bits[register_of(match.group(1))] += 1
            continue
        match = CHECKED.match(line)
        if match:
            checked = int(match.group(1))
    if checked is None:
        sys.exit(f"{args.log}: the reset testbench did not finish")

    units = defaultdict(lambda: [0, 0])
    for register, count in bits.items():
        unit = units[register.split(".")[0]]
        unit[0] += 1
        unit[1] += count

    total = sum(bits.values())
    lines = [f"{'unit':<16} {'registers':>9} {'bits':>7}"]
    for unit, (registers, count) in sorted(units.items()):
        lines.append(f"{unit:<16} {registers:>9} {count:>7}")
    lines.append(f"{'all':<16} {len(bits):>9} {total:>7}")
    lines.append("")
    lines.append(f"{'register':<72} {'bits':>5}")
    for register in sorted(bits):
        lines.append(f"{register:<72} {bits[register]:>5}")
    Path(args.out).write_text("\n".join(lines) + "\n")

    print(f"gatesim: reset testbench, {total} of {checked} register bits in {len(bits)}"
          f" registers stay unknown, list by unit in {args.out}")
    for unit, (registers, count) in sorted(units.items()):
        print(f"  {unit:<16} {registers:>5} registers {count:>6} bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
