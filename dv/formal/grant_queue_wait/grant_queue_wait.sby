# ============================================================================
# grant_queue_wait.sby : grant queue order, proof build sizes, pdr
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog bhn_grant_queue.v
read_verilog -formal -sv grant_queue_wait_formal.sv
chparam -set COUNT_W 2 grant_queue_wait_formal
prep -top grant_queue_wait_formal
flatten
memory_map
splitcells
opt -full
opt_clean -purge

[files]
../../../rtl/bhn_grant_queue.v
grant_queue_wait_formal.sv
