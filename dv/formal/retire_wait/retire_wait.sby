# ============================================================================
# retire_wait.sby : retire arbiter wait bounds, proof build sizes, pdr
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. bhn_tracker_arb.v bhn_tracker_arb2.v bhn_ack_table.v bhn_tracker_retire.v
read_verilog -I. -formal -sv retire_wait_formal.sv
prep -top retire_wait_formal
flatten
memory_map
splitcells
opt -full
opt_clean -purge

[files]
../../../rtl/include/bhn_defs.vh
../../../rtl/bhn_tracker_arb.v
../../../rtl/bhn_tracker_arb2.v
../../../rtl/bhn_ack_table.v
../../../rtl/bhn_tracker_retire.v
retire_wait_formal.sv
