// ============================================================================
// tb_conflict_arb.f : conflict arbiter testbench sources
// ============================================================================
+incdir+rtl/include
rtl/bhn_conflict_arb.v
dv/unit/dir_pipe/tb_conflict_arb.sv
