read_verilog -I. gold.v
rename bhn_tx_abort gold
read_verilog -I. mutant.v
rename bhn_tx_abort gate
chparam -set NUM_CORES @CORES@ gold gate
read_verilog bhn_tracker_arb.v
hierarchy -check
proc
opt_clean
flatten
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
