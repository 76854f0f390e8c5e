#!/usr/bin/env python3
# ============================================================================
# gatesim_list.py : Poppy file list of a netlist and its models
# ============================================================================
"""Write the files that run the top-level testbench on a netlist.

The testbench sets the build's parameters on bhn_top and reads the bound
top-level checker. The netlist copy gets the parameters of its build, checked
at time 0, and a stand-in for the checker whose value stays unknown. Every
cell of the netlist must have a model. A second testbench holds the reset
with every other input unknown and prints each register bit that is still
unknown, and a copy of the netlist without the physical cells (fill, tap and
decap cells, which have no ports) serves the reset check.
"""
import argparse
import re
import sys
from pathlib import Path

TOP = "bhn_top"


# ----------------------------------------------------------------------------
# Cells and models
# ----------------------------------------------------------------------------
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
            "parameter", "localparam", "supply0", "supply1", "tri", "initial", "always"}
INSTANCE = re.compile(r"^[ \t]*([A-Za-z_][\w$]*)[ \t]+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\)\s*;",
                      re.M | re.S)
REGISTER_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")


def model_ports(paths):
    """Name and port count of every module in the model files."""
    ports = {}
    for path in paths:
        text = Path(path).read_text(errors="replace")
        for match in re.finditer(r"^\s*module\s+([A-Za-z_][\w$]*)\s*(#\s*\(.*?\)\s*)?(\((.*?)\))?\s*;",
                                 text, re.M | re.S):
            ports[match.group(1)] = len(re.findall(r"\w+", match.group(4) or ""))
    return ports


def instances(text):
    for match in INSTANCE.finditer(text):
        if match.group(1) not in KEYWORDS:
            yield match


def check_models(netlist, text, ports):
    defined = set(re.findall(r"^\s*module\s+([A-Za-z_][\w$]*)", text, re.M))
    missing = sorted({match.group(1) for match in instances(text)} - defined - set(ports))
    if missing:
        sys.exit(f"{netlist}: no model for the cells {' '.join(missing)}")


def without_physical(text, ports):
    """The netlist without instances of cells that have no ports."""
    physical = {name for name, count in ports.items() if count == 0}
    kept = []
    last = 0
    removed = 0
    for match in instances(text):
        if match.group(1) in physical:
            kept.append(text[last:match.start()])
            last = match.end()
            removed += 1
    kept.append(text[last:])
    return "".join(kept), removed


def top_ports(netlist, text):
    header = re.search(r"^module\s+" + TOP + r"\s*\((.*?)\);", text, re.M | re.S)
    if not header:
        sys.exit(f"{netlist}: no module {TOP}")
    names = re.findall(r"[A-Za-z_]\w*", header.group(1))
    body = text[header.end():]
    declared = {}
    for match in re.finditer(r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*([A-Za-z_]\w*)\s*;",
                             body, re.M):
        direction, high, low, name = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        declared[name] = (direction, width)
    undeclared = [name for name in names if name not in declared]
    if undeclared:
        sys.exit(f"{netlist}: ports without a plain declaration: {' '.join(undeclared)}")
    return [(name, *declared[name]) for name in names]


def register_outputs(text):
    """Register instance names and the nets on their outputs."""
    outputs = []
    for match in instances(text):
        if not REGISTER_CELL.match(match.group(1)):
            continue
        pin = re.search(r"\.QN?\s*\(\s*(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\)", match.group(3))
        if pin:
            outputs.append((match.group(2).lstrip("\\"), pin.group(1).strip()))
    return outputs


# The reset testbench holds rst_n low for a number of rising clock edges with
# every other input unknown, as the reset check does, and then prints each
# register whose output is still unknown.
def reset_testbench(netlist, text, cycles):
    connections = []
    for name, direction, width in top_ports(netlist, text):
        if name == "clk":
            connections.append(".clk  (clk)")
        elif name == "rst_n":
            connections.append(".rst_n(rst_n)")
        elif direction == "input":
            connections.append(f".{name}({{{width}{{1'bx}}}})")
        else:
            connections.append(f".{name}()")
    outputs = register_outputs(text)
    if not outputs:
        sys.exit(f"{netlist}: no register found")
    lines = [
        "// Reset of the netlist with every other input unknown",
        "`timescale 1ns / 1ps",
        "module bhn_gate_reset;",
        "  reg clk = 1'b0;",
        "  reg rst_n = 1'b0;",
        "",
        "  always #1 clk = ~clk;",
        "",
        f"  {TOP} dut (",
        "      " + ",\n      ".join(connections),
        "  );",
        "",
        "  initial begin",
        f"    repeat ({cycles}) @(posedge clk);",
        "    #0.5;",
    ]
    for name, net in outputs:
        reference = f"dut.{net} " if net.startswith("\\") else f"dut.{net}"
        lines.append(f"    if ({reference} === 1'bx) $display(\"GATESIM unknown {name}\");")
    lines += [
        f"    $display(\"GATESIM registers checked {len(outputs)}\");",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def build_parameters(build_list):
    parameters = []
    for line in Path(build_list).read_text().splitlines():
        match = re.match(r"\s*-G([A-Za-z_]\w*)=(\S+)", line)
        if match:
            parameters.append(match.groups())
    if not parameters:
        sys.exit(f"{build_list}: no -G parameter")
    return parameters


def with_additions(netlist, text, parameters):
    header = re.search(r"^module\s+" + TOP + r"\s*\((?:[^;])*?\);\n", text, re.M | re.S)
    if not header:
        sys.exit(f"{netlist}: no module {TOP}")
    lines = [f"  parameter integer {name} = {value};" for name, value in parameters]
    lines.append("  initial begin")
    for name, value in parameters:
        lines.append(f"    if ({name} != {value}) $fatal(1, \"netlist built with {name}={value}\");")
    lines.append("  end")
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
    parser.add_argument("--reset-cycles", type=int, required=True,
                        help="rising clock edges of the reset testbench")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    for path in args.cells + args.macros + [args.netlist]:
        if not Path(path).is_file():
            sys.exit(f"{path}: missing")
    ports = model_ports(args.cells + args.macros)
    text = Path(args.netlist).read_text()
    check_models(args.netlist, text, ports)

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    netlist = out / "netlist_top.v"
    netlist.write_text(with_additions(args.netlist, text, build_parameters(args.build_list)))
    probe = out / "probe.sv"
    probe.write_text(PROBE.format(msb=len(CONTROLS) - 1, controls=", ".join(CONTROLS)))
    models = args.macros + args.cells
    (out / "gate.f").write_text("\n".join(["-nospecify", str(netlist), str(probe)] + models) + "\n")

    logic, removed = without_physical(text, ports)
    (out / "netlist_logic.v").write_text(logic)
    reset = out / "reset_tb.sv"
    reset.write_text(reset_testbench(args.netlist, text, args.reset_cycles))
    (out / "reset.f").write_text("\n".join(["-nospecify", args.netlist, str(reset)] + models) + "\n")
    print(f"gatesim: {args.netlist}: {removed} physical cells left out of the reset check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
