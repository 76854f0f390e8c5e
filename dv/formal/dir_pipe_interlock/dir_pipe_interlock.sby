# ============================================================================
# dir_pipe_interlock.sby : same-set interlock, unbounded, proof build
# ============================================================================
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top dir_pipe_interlock -f files.f
prep -top dir_pipe_interlock

[files]
rtl ../../../rtl
common ../common
files.f
dir_pipe_interlock.sv
