#!/usr/bin/env python3
# ============================================================================
# gatesim_unknown.py : registers left unknown by the reset, by unit
# ============================================================================
import re
import sys
from collections import Counter
from pathlib import Path

log, out = sys.argv[1:3]
text = Path(log).read_text(errors="replace")
checked = re.search(r"^GATESIM registers checked (\d+)\s*$", text, re.M)
if not checked:
    sys.exit(f"{log}: the reset testbench did not finish")

# A register is the instance name without the cell suffix and the last index.
bits = Counter(re.sub(r"(\[\d+\])?(\$_\w+_)?$", "", name, count=1)
               for name in re.findall(r"^GATESIM unknown (\S+)\s*$", text, re.M))
registers = Counter(register.split(".")[0] for register in bits)
unit_bits = Counter()
for register, count in bits.items():
    unit_bits[register.split(".")[0]] += count

total = sum(bits.values())
lines = [f"{'unit':<16} {'registers':>9} {'bits':>7}"]
lines += [f"{unit:<16} {registers[unit]:>9} {unit_bits[unit]:>7}" for unit in sorted(registers)]
lines += [f"{'all':<16} {len(bits):>9} {total:>7}", "", f"{'register':<72} {'bits':>5}"]
lines += [f"{register:<72} {bits[register]:>5}" for register in sorted(bits)]
Path(out).write_text("\n".join(lines) + "\n")

print(f"gatesim: reset testbench, {total} of {checked.group(1)} register bits in {len(bits)}"
      f" registers stay unknown, list by unit in {out}")
for unit in sorted(registers):
    print(f"  {unit:<16} {registers[unit]:>5} registers {unit_bits[unit]:>6} bits")
