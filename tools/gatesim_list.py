#!/usr/bin/env python3
# ============================================================================
# gatesim_list.py : Poppy file list of a netlist and its models
# ============================================================================
"""Write the files that run the top-level testbench on a netlist.

The testbench sets the build's parameters on bhn_top, reads a few internal
nets by name and reads the bound top-level checker. The netlist copy gets the
parameters of its build, checked at time 0, a vector for each internal bus
that the netlist keeps as single bits, and a stand-in for the checker whose
value stays unknown.
"""
import argparse
import re
import sys
from pathlib import Path

TOP = "bhn_top"


def build_parameters(build_list):
    parameters = []
    for line in Path(build_list).read_text().splitlines():
        match = re.match(r"\s*-G([A-Za-z_]\w*)=(\S+)", line)
        if match:
            parameters.append(match.groups())
    if not parameters:
        sys.exit(f"{build_list}: no -G parameter")
    return parameters


def bus_lines(text, netlist, name):
    indexes = {int(index) for index in re.findall(
        r"^\s*wire\s+\\" + name + r"\[(\d+)\]\s*;", text, re.M)}
    if not indexes:
        sys.exit(f"{netlist}: no bit of {name} is kept")
    width = max(indexes) + 1
    missing = sorted(set(range(width)) - indexes)
    if missing:
        sys.exit(f"{netlist}: bits {missing} of {name} are not kept")
    bits = ", ".join(f"\\{name}[{index}] " for index in reversed(range(width)))
    return [f"  wire [{width - 1}:0] {name};", f"  assign {name} = {{{bits}}};"]


def with_additions(netlist, parameters, buses):
    text = Path(netlist).read_text()
    header = re.search(r"^module\s+" + TOP + r"\s*\((?:[^;])*?\);\n", text, re.M | re.S)
    if not header:
        sys.exit(f"{netlist}: no module {TOP}")
    lines = [f"  parameter integer {name} = {value};" for name, value in parameters]
    lines.append("  initial begin")
    for name, value in parameters:
        lines.append(f"    if ({name} != {value}) $fatal(1, \"netlist built with {name}={value}\");")
    lines.append("  end")
    for name in buses:
        lines += bus_lines(text, netlist, name)
    end = re.compile(r"^endmodule\b", re.M).search(text, header.end())
    if not end:
        sys.exit(f"{netlist}: module {TOP} has no end")
    return text[:end.start()] + "\n".join(lines) + "\n" + text[end.start():]


CONTROLS = (
    "m_snp_valid", "m_rsp_valid", "m_dat_valid",
    "s_req_credit", "s_rsp_credit", "s_dat_credit",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready",
    "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
    "s_apb_pready", "irq",
)

# The stand-in also prints the control outputs before the first clock edge
# and at the first edge after reset, which shows the netlist starting unknown
# and reset making it known.
PROBE = """// Stand-in for the top-level checker, which a netlist has no place for
module bhn_gate_probe (
    input wire        clk,
    input wire        rst_n,
    input wire [{msb}:0] controls
);
  integer abort_latency_worst;
  integer abort_ignored_count;
  reg     reset_shown;

  initial begin
    #1;
    $display("GATESIM controls at start %b", controls);
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && reset_shown !== 1'b1) begin
      reset_shown <= 1'b1;
      $display("GATESIM controls after reset %b", controls);
    end
  end
endmodule

bind bhn_top bhn_gate_probe u_top_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .controls({{{controls}}})
);
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build-list", required=True)
    parser.add_argument("--cells", nargs="+", required=True, help="cell models")
    parser.add_argument("--macros", nargs="+", required=True, help="macro models")
    parser.add_argument("--bus", nargs="*", default=[], help="internal buses kept as bits")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    netlist = out / "netlist_top.v"
    netlist.write_text(with_additions(args.netlist, build_parameters(args.build_list), args.bus))
    probe = out / "probe.sv"
    probe.write_text(PROBE.format(msb=len(CONTROLS) - 1, controls=", ".join(CONTROLS)))

    for path in args.cells + args.macros:
        if not Path(path).is_file():
            sys.exit(f"{path}: missing")
    words = ["-nospecify", str(netlist), str(probe)] + args.macros + args.cells
    (out / "gate.f").write_text("\n".join(words) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
