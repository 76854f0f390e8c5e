# ============================================================================
# conflict_arb.sby : conflict arbiter, every input, k-induction
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_verilog -I. bhn_conflict_arb.v
read_verilog -I. -formal -sv conflict_arb_formal.sv
prep -top conflict_arb_formal

[files]
../../../rtl/include/bhn_defs.vh
../../../rtl/bhn_conflict_arb.v
conflict_arb_formal.sv
