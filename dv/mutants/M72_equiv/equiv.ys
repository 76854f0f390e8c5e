read_verilog gold.v
rename bhn_secded gold
read_verilog mutant.v
rename bhn_secded gate
chparam -set DATA_W @WIDTH@ gold gate
hierarchy -check
proc
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
