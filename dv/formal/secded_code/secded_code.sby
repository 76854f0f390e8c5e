# ============================================================================
# secded_code.sby : SECDED code at 64 and 73 data bits, pdr
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -sv bhn_secded.v secded_code_formal.sv
prep -top secded_code_formal
flatten
opt -full

[files]
../../../rtl/bhn_secded.v
secded_code_formal.sv
