#!/bin/sh
# Proves mutant row M47 unobservable, run from the repository root with an
# output folder and the work copy that holds the fault
set -e
out=$1
mutated=$2
here=dv/mutants/M47_sby

# Gold and mutant copies of the decode
mkdir -p "$out/gold" "$out/mutant"
cp rtl/*.v rtl/include/*.vh rtl/macros/*.v "$out/"
cp rtl/bhn_dir_vectors.v "$out/gold/"
cp $here/build.ys $here/M47.sby $here/dir_ecc_clean.v "$out/"
cp "$mutated/rtl/bhn_dir_vectors.v" "$out/mutant/"
if cmp -s "$out/gold/bhn_dir_vectors.v" "$out/mutant/bhn_dir_vectors.v"; then
  echo "the work copy holds no fault" >&2
  exit 1
fi

# Flattened pipelines, then a miter over every port and register
cd "$out"
yosys -q -l build.log build.ys
python3 - <<'PY'
import json
ports = json.load(open("ports.json"))["modules"]["mutant_pipe"]["ports"]
every = json.load(open("pipes.json"))["modules"]["gold_pipe"]["ports"]
state = [n for n in every if n not in ports]
inputs = [n for n in ports if ports[n]["direction"] == "input"]
outputs = [n for n in ports if ports[n]["direction"] == "output"]
assert "d3_victim_tgt_reg" in state and "evb_ins_tgt" in outputs
# The eviction buffer reads the victim holders only with an insert, and the
# pipeline is compared from the end of a two-cycle reset.
guard = {"evb_ins_tgt": "gold_evb_ins_valid", "d3_victim_tgt_reg": "gold_state_d3_insert_reg"}

def width(name):
    return "[%d:0] " % (len(every[name]["bits"]) - 1)

def local(name):
    return "".join(c if c.isalnum() else "_" for c in name)

lines = ["module miter ("]
lines += ["    input wire %s%s," % (width(n), n) for n in inputs]
lines[-1] = lines[-1].rstrip(",")
lines += [");"]
for side in ("gold", "mutant"):
    lines += ["  wire %s%s_%s;" % (width(n), side, n) for n in outputs]
    lines += ["  wire %s%s_state_%s;" % (width(n), side, local(n)) for n in state]
for side in ("gold", "mutant"):
    conn = ["      .%s(%s)" % (n, n) for n in inputs]
    conn += ["      .%s(%s_%s)" % (n, side, n) for n in outputs]
    conn += ["      .\\%s (%s_state_%s)" % (n, side, local(n)) for n in state]
    lines += ["  %s_pipe %s (" % (side, side), ",\n".join(conn), "  );"]
lines += ["  reg [1:0] cycles = 2'd0;", "  always @(posedge clk) begin",
          "    if (cycles != 2'd3) cycles <= cycles + 2'd1;", "  end"]
lines += ["  initial begin"]
lines += ["    assume (gold_state_%s == mutant_state_%s);" % (local(n), local(n)) for n in state]
lines += ["  end", "  always @(*) begin", "    if (cycles < 2'd2) assume (!rst_n);", "  end"]
lines += ["  always @(*) begin", "    if (cycles >= 2'd2) begin"]
for n in outputs:
    lines += ["    assert (!%s || gold_%s == mutant_%s);" % (guard[n], n, n) if n in guard
              else "    assert (gold_%s == mutant_%s);" % (n, n)]
for n in state:
    test = "gold_state_%s == mutant_state_%s" % (local(n), local(n))
    lines += ["    assert (!%s || %s);" % (guard[n], test) if n in guard else "    assert (%s);" % test]
lines += ["    end", "  end", "endmodule"]
open("miter.sv", "w").write("\n".join(lines) + "\n")
print("miter: %d inputs, %d outputs, %d state registers" % (len(inputs), len(outputs), len(state)))
PY

sby -f M47.sby
