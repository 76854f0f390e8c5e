# ============================================================================
# grant_queue_wait.sby : grant queue order, proof build sizes, k-induction
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -G COUNT_W=2 --top grant_queue_wait_formal bhn_grant_queue.v grant_queue_wait_formal.sv
prep -top grant_queue_wait_formal
flatten
memory_map
splitcells
opt -full
opt_clean -purge

[files]
../../../rtl/bhn_grant_queue.v
grant_queue_wait_formal.sv
