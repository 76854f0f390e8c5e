# ============================================================================
# tracker_one_answer.sby : one answer per taken request, unbounded
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top bhn_tracker -f files.f
prep -top bhn_tracker
# The watched source and tag are left undriven and become constants here.
# The only undefined values besides them are out-of-range selects and idle
# memory write data, which no reachable state reads.
setundef -undriven -anyconst
memory_map
opt -fast

[files]
rtl ../../../rtl
common ../common
files.f
tracker_one_answer.sv
