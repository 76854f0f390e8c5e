[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_rtlil pipes.il
read_verilog -formal miter.sv
prep -top miter

[files]
pipes.il
miter.sv
