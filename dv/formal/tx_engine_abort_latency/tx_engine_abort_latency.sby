# ============================================================================
# tx_engine_abort_latency.sby : Abort on SNP in time, unbounded
# ============================================================================
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang --top tx_engine_abort_latency -f files.f
prep -top tx_engine_abort_latency
flatten
cutpoint c:*u_record.ts_reg
memory_map
opt -fast

[files]
rtl ../../../rtl
common ../common
files.f
tx_engine_abort_latency.sv
