#!/usr/bin/env python3
# ============================================================================
# gatesim_list.py : Poppy file lists of a netlist and its models
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

TOP = "bhn_top"
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
            "parameter", "localparam", "supply0", "supply1", "tri", "initial", "always"}
INSTANCE = re.compile(r"^[ \t]*([A-Za-z_][\w$]*)[ \t]+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\)\s*;",
                      re.M | re.S)
MODULE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*)\s*(#\s*\(.*?\)\s*)?(\((.*?)\))?\s*;", re.M | re.S)
REGISTER_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
REGISTER_OUTPUT = re.compile(r"\.QN?\s*\(\s*(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\)")
PROBE = Path(__file__).with_name("gatesim_probe.sv")

RESET_TB = """// Reset of the netlist with every other input unknown
`timescale 1ns / 1ps
module bhn_gate_reset;
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  {top} dut (
      {connections}
  );

  initial begin
    repeat ({cycles}) @(posedge clk);
    #0.5;
{checks}
    $display("GATESIM registers checked {count}");
    $finish;
  end
endmodule
"""


def fail(message):
    sys.exit(f"{args.netlist}: {message}")


parser = argparse.ArgumentParser()
parser.add_argument("--netlist", required=True)
parser.add_argument("--build-list", required=True)
parser.add_argument("--cells", nargs="+", required=True)
parser.add_argument("--macros", nargs="+", required=True)
parser.add_argument("--reset-cycles", type=int, required=True)
parser.add_argument("--out", required=True)
args = parser.parse_args()
out = Path(args.out)
out.mkdir(parents=True, exist_ok=True)
models = args.macros + args.cells
text = Path(args.netlist).read_text()
instances = [match for match in INSTANCE.finditer(text) if match.group(1) not in KEYWORDS]

# Models of every cell
ports = {}
for path in models:
    for match in MODULE.finditer(Path(path).read_text(errors="replace")):
        ports[match.group(1)] = len(re.findall(r"\w+", match.group(4) or ""))
defined = set(re.findall(r"^\s*module\s+([A-Za-z_][\w$]*)", text, re.M))
missing = sorted({match.group(1) for match in instances} - defined - set(ports))
if missing:
    fail(f"no model for the cells {' '.join(missing)}")

# Netlist with the build's parameters, checked at time 0
parameters = re.findall(r"^\s*-G([A-Za-z_]\w*)=(\S+)", Path(args.build_list).read_text(), re.M)
if not parameters:
    sys.exit(f"{args.build_list}: no -G parameter")
header = re.search(r"^module\s+" + TOP + r"\s*\((?:[^;])*?\);\n", text, re.M | re.S)
end = re.compile(r"^endmodule\b", re.M).search(text, header.end()) if header else None
if not end:
    fail(f"no module {TOP} with an end")
additions = [f"  parameter integer {name} = {value};" for name, value in parameters]
additions += ["  initial begin"]
additions += [f"    if ({name} != {value}) $fatal(1, \"netlist built with {name}={value}\");"
              for name, value in parameters]
additions += ["  end"]
netlist = out / "netlist_top.v"
netlist.write_text(text[:end.start()] + "\n".join(additions) + "\n" + text[end.start():])
(out / "gate.f").write_text("\n".join(["-nospecify", "+define+BHN_NETLIST", str(netlist), str(PROBE)]
                                        + models) + "\n")

# Netlist without the physical cells (no ports) for the reset check
physical = {name for name, count in ports.items() if count == 0}
removed = sum(1 for match in instances if match.group(1) in physical)
(out / "netlist_logic.v").write_text(INSTANCE.sub(
    lambda match: "" if match.group(1) in physical else match.group(0), text))

# Reset testbench: rst_n low for some rising edges with every other input
# unknown, then each register whose output is still unknown is printed.
header = re.search(r"^module\s+" + TOP + r"\s*\((.*?)\);", text, re.M | re.S)
declared = {name: (direction, abs(int(high) - int(low)) + 1 if high else 1)
            for direction, high, low, name in re.findall(
                r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*([A-Za-z_]\w*)\s*;",
                text[header.end():], re.M)}
connections = []
for name in re.findall(r"[A-Za-z_]\w*", header.group(1)):
    if name not in declared:
        fail(f"port {name} has no plain declaration")
    direction, width = declared[name]
    if name in ("clk", "rst_n"):
        connections.append(f".{name:<5}({name})")
    elif direction == "input":
        connections.append(f".{name}({{{width}{{1'bx}}}})")
    else:
        connections.append(f".{name}()")
# An escaped net name keeps one space behind it.
registers = [(match.group(2).lstrip("\\"), re.sub(r"\s$", " ", output.group(1)))
             for match in instances if REGISTER_CELL.match(match.group(1))
             and (output := REGISTER_OUTPUT.search(match.group(3)))]
if not registers:
    fail("no register found")
checks = [f"    if (dut.{net} === 1'bx) $display(\"GATESIM unknown {name}\");"
          for name, net in registers]
reset = out / "reset_tb.sv"
reset.write_text(RESET_TB.format(top=TOP, connections=",\n      ".join(connections),
                                 cycles=args.reset_cycles, checks="\n".join(checks),
                                 count=len(registers)))
(out / "reset.f").write_text("\n".join(["-nospecify", args.netlist, str(reset)] + models) + "\n")
print(f"gatesim: {args.netlist}: {removed} physical cells left out of the reset check")
