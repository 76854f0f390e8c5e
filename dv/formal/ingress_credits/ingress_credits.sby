# ============================================================================
# ingress_credits.sby : receive credits, unbounded
# ============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top bhn_ingress -f files.f
prep -top bhn_ingress

[files]
rtl ../../../rtl
common ../common
files.f
ingress_credits.sv
