# ============================================================================
# egress_credits.sby : transmit credits, unbounded
# ============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top bhn_egress -f files.f
prep -top bhn_egress

[files]
rtl ../../../rtl
common ../common
files.f
egress_credits.sv
