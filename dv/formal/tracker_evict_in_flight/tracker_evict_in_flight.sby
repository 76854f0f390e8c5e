# ============================================================================
# tracker_evict_in_flight.sby : eviction against lookups in flight, unbounded
# ============================================================================
[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang --top bhn_tracker -f files.f
prep -top bhn_tracker
memory_map
opt -fast

[files]
rtl ../../../rtl
common ../common
files.f
tracker_evict_in_flight.sv
