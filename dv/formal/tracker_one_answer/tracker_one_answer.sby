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
setundef -undriven -anyconst
memory_map
opt -fast

[files]
rtl ../../../rtl
files.f
tracker_one_answer.sv
