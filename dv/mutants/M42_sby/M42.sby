[tasks]
small SETS=1024
large SETS=2048

[options]
mode prove
depth 2

[engines]
smtbmc

[script]
read_verilog gold.v
rename bhn_scrubber gold_scrubber
read_verilog mutant.v
rename bhn_scrubber mutant_scrubber
small: chparam -set SETS 1024 gold_scrubber mutant_scrubber
large: chparam -set SETS 2048 gold_scrubber mutant_scrubber
expose gold_scrubber/w:*_reg mutant_scrubber/w:*_reg
read_verilog -formal miter.sv
small: chparam -set SETS 1024 miter
large: chparam -set SETS 2048 miter
prep -top miter

[files]
gold.v
mutant.v
miter.sv
