# ============================================================================
# abort_cause.sby : causes of the D2 decision, proof build sizes, k-induction
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_verilog -I. bhn_dir_vectors.v bhn_popcount.v bhn_conflict_arb.v bhn_dir_victim.v bhn_dir_decide.v
read_verilog -I. -formal -sv abort_cause_formal.sv
prep -top abort_cause_formal

[files]
../../../rtl/include/bhn_defs.vh
../../../rtl/include/bhn_dir_entry.vh
../../../rtl/bhn_dir_vectors.v
../../../rtl/bhn_popcount.v
../../../rtl/bhn_conflict_arb.v
../../../rtl/bhn_dir_victim.v
../../../rtl/bhn_dir_decide.v
abort_cause_formal.sv
