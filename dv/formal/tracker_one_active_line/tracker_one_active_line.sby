# ============================================================================
# tracker_one_active_line.sby : one active holder per line, unbounded
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top tracker_one_active_line_formal -f files.f
prep -top tracker_one_active_line_formal
memory_map
opt -fast

[files]
rtl ../../../rtl
common ../common
files.f
tracker_one_active_line.sv
