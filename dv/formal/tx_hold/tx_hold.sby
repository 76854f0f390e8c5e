# ============================================================================
# tx_hold.sby : held TxBegin release, proof build sizes, pdr
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. bhn_tx_record.v bhn_scrubber.v
read_verilog -I. -formal -sv tx_hold_formal.sv
prep -top tx_hold_formal
flatten
memory_map
splitcells
opt -full
opt_clean -purge

[files]
../../../rtl/include/bhn_defs.vh
../../../rtl/bhn_tx_record.v
../../../rtl/bhn_scrubber.v
tx_hold_formal.sv
