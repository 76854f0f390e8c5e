// ============================================================================
// snoop_done.f : snoop completion testbench sources
// ============================================================================
+incdir+rtl/include
+incdir+dv/unit/data
rtl/bhn_fifo.v
rtl/bhn_tracker_arb.v
rtl/bhn_evict_buffer.v
rtl/bhn_popcount.v
rtl/bhn_snoop.v
rtl/checkers/bhn_snoop_chk.sv
dv/unit/data/tb_snoop_done.sv
